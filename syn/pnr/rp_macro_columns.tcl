# =============================================================================
# rp_macro_columns.tcl : RAM macros in back-to-back columns with channels
# =============================================================================
# Every macro pin sits on one side edge. The macros are stacked in columns of
# one master, the columns are paired back to back with their pins facing out,
# and the pairs are spread evenly over the core, so each channel between two
# pairs takes the pins of two columns and holds the cells that drive them.
# The rows of a column are spread over the full core height, and the gaps
# between them carry the lower horizontal layers across the column.

set rp_block [ord::get_db_block]
set rp_dbu   [$rp_block getDbUnitsPerMicron]
set rp_core  [$rp_block getCoreArea]

set rp_core_x0 [expr {double([$rp_core xMin]) / $rp_dbu}]
set rp_core_y0 [expr {double([$rp_core yMin]) / $rp_dbu}]
set rp_core_x1 [expr {double([$rp_core xMax]) / $rp_dbu}]
set rp_core_y1 [expr {double([$rp_core yMax]) / $rp_dbu}]
set rp_core_w  [expr {$rp_core_x1 - $rp_core_x0}]
set rp_core_h  [expr {$rp_core_y1 - $rp_core_y0}]

# least gap between two macros of a column, in microns
set rp_row_gap 3.0

# Back-to-back columns stand this far apart. Snapped to the site grid, a
# column 8.36 um wide left 10 nm to the next one, which the router flagged as
# spacing faults between the blockages of the two macros.
set rp_back_gap 0.5

# site width and horizontal pin pitch the corners are snapped to
set rp_grid_x 0.054
set rp_grid_y 0.048

# -----------------------------------------------------------------------------
# Macros by master
# -----------------------------------------------------------------------------

set rp_by_master [dict create]
foreach rp_inst [$rp_block getInsts] {
  set rp_master [$rp_inst getMaster]
  if {![$rp_master isBlock]} {
    continue
  }
  dict lappend rp_by_master [$rp_master getName] [$rp_inst getName]
}

if {[dict size $rp_by_master] == 0} {
  puts "rp_macro_columns: no macros"
  return
}

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------
# Each column holds macros of one master in name order, so the rows and
# columns of one array stay next to each other. Columns are balanced in height.

set rp_columns {}
set rp_macro_width 0.0
foreach rp_name [lsort [dict keys $rp_by_master]] {
  set rp_master [[ord::get_db] findMaster $rp_name]
  set rp_w [expr {double([$rp_master getWidth]) / $rp_dbu}]
  set rp_h [expr {double([$rp_master getHeight]) / $rp_dbu}]
  set rp_names [lsort -dictionary [dict get $rp_by_master $rp_name]]
  set rp_count [llength $rp_names]
  set rp_fit [expr {int(floor(($rp_core_h + $rp_row_gap) / ($rp_h + $rp_row_gap)))}]
  if {$rp_fit < 1} {
    error "rp_macro_columns: $rp_name is taller than the core"
  }
  set rp_ncol [expr {($rp_count + $rp_fit - 1) / $rp_fit}]
  for {set rp_c 0} {$rp_c < $rp_ncol} {incr rp_c} {
    set rp_first [expr {$rp_c * $rp_count / $rp_ncol}]
    set rp_last  [expr {($rp_c + 1) * $rp_count / $rp_ncol - 1}]
    lappend rp_columns [list $rp_w $rp_h [lrange $rp_names $rp_first $rp_last]]
    set rp_macro_width [expr {$rp_macro_width + $rp_w}]
  }
}

# -----------------------------------------------------------------------------
# Pairs and channels
# -----------------------------------------------------------------------------

set rp_ncols    [llength $rp_columns]
set rp_pairs    [expr {($rp_ncols + 1) / 2}]
set rp_channel  [expr {($rp_core_w - $rp_macro_width - $rp_ncols / 2 * ($rp_back_gap + $rp_grid_x)) / ($rp_pairs + 1)}]

if {$rp_channel < 10.0} {
  error "rp_macro_columns: channels of [format %.1f $rp_channel] um are too narrow"
}

puts [format "rp_macro_columns: %d macros in %d columns, %d pairs, channels of %.1f um" \
  [llength [join [dict values $rp_by_master]]] $rp_ncols $rp_pairs $rp_channel]

# pins on the left edge in R0 and on the right edge in MY
set rp_x $rp_core_x0
for {set rp_c 0} {$rp_c < $rp_ncols} {incr rp_c} {
  lassign [lindex $rp_columns $rp_c] rp_w rp_h rp_names
  if {$rp_c % 2 == 0} {
    set rp_x [expr {$rp_x + $rp_channel}]
    set rp_orient R0
  } else {
    set rp_x [expr {$rp_x + $rp_back_gap}]
    set rp_orient MY
  }
  set rp_left [expr {$rp_core_x0 + ceil(($rp_x - $rp_core_x0) / $rp_grid_x - 1e-6) * $rp_grid_x}]

  set rp_n [llength $rp_names]
  set rp_pitch [expr {$rp_core_h / $rp_n}]
  for {set rp_r 0} {$rp_r < $rp_n} {incr rp_r} {
    set rp_y [expr {$rp_core_y0 + $rp_r * $rp_pitch + ($rp_pitch - $rp_h) / 2.0}]
    set rp_y [expr {ceil($rp_y / $rp_grid_y) * $rp_grid_y}]
    set rp_name [lindex $rp_names $rp_r]
    place_macro -macro_name $rp_name -location [list $rp_left $rp_y] -orientation $rp_orient
    [$rp_block findInst $rp_name] setPlacementStatus FIRM
  }
  set rp_x [expr {$rp_left + $rp_w}]
}
