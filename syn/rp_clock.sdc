# =============================================================================
# rp_clock.sdc : one 360 MHz clock, port budgets of every unit
# =============================================================================

set clk_period 2778
set clk_port   clk_i

create_clock -name core_clk -period $clk_period [get_ports $clk_port]

# Synthesis times the ports on a virtual clock. The router times them against
# the clock at one register's clock pin, which follows the tree in each corner.
# On core_clk alone they would count from the clock port, and each input would
# miss hold by the tree's insertion delay. A virtual clock that follows the
# tree takes its soonest arrival over both corners as early and the slow
# corner's as late, so every port would pay the difference between the
# corners' trees.
create_clock -name io_clk -period $clk_period
set port_clock [list -clock io_clk]
if {[info commands ord::get_db_block] ne ""} {
  set port_clock [list -clock core_clk -reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]]
}

# -----------------------------------------------------------------------------
# Budgets
# -----------------------------------------------------------------------------
# A connection between two units is given as the share of the period after
# which its driver has the signal at its port (out) and the share at which
# its receiver takes it as arriving (in). The receiver's share is the
# driver's plus the wire between the units, so the two sides and the wire
# add up to one period whatever logic either side puts on its part. Unless a
# row below says otherwise, each side gets 0.475 T.
set wire_share 0.05
set side_share [expr {(1.0 - $wire_share) / 2.0}]

# Rows: driver run, driver port, out share, receiver run, receiver port, in
# share. They are the connections with logic from port to port, where one
# side must be done early, and those whose one side is a bare register.
set budgets {
  {rp_ntt_syn          busy_o          0.15  rp_lane_ctrl_syn    ntt_busy_i      0.20}
  {rp_ew_syn           busy_o          0.15  rp_lane_ctrl_syn    ew_busy_i       0.20}
  {rp_dma_syn          ct_uop_ready_o  0.64  rp_cmd_syn          ct_uop_ready_i  0.69}
  {rp_csr_syn          set_info_o      0.30  rp_cmd_syn          set_info_i      0.35}
  {rp_spad_syn         rsp_o           0.48  rp_dma_syn          ct_spad_rsp_i   0.53}
  {rp_spad_syn         rsp_o           0.48  rp_dma_syn          key_spad_rsp_i  0.53}
  {rp_spad_syn         rsp_o           0.48  rp_ntt_syn          spad_rsp_i      0.53}
  {rp_spad_syn         rsp_o           0.48  rp_ew_syn           spad_rsp_i      0.53}
  {rp_spad_syn         rsp_o           0.48  rp_bconv_ctrl_syn   spad_rsp_i      0.53}
  {rp_spad_syn         rsp_o           0.48  rp_auto_syn         spad_rsp_i      0.53}
  {rp_spad_syn         rsp_o           0.48  rp_prng_writer_syn  spad_rsp_i      0.53}
  {rp_spad_syn         rsp_o           0.48  rp_prng_one_syn     spad_rsp_i      0.53}
  {rp_spad_syn         rsp_o           0.48  rp_link_syn         spad_rsp_i      0.53}
  {rp_dma_syn          ct_spad_req_o   0.28  rp_spad_syn         req_i           0.33}
  {rp_dma_syn          key_spad_req_o  0.28  rp_spad_syn         req_i           0.33}
  {rp_ntt_syn          spad_req_o      0.28  rp_spad_syn         req_i           0.33}
  {rp_ew_syn           spad_req_o      0.28  rp_spad_syn         req_i           0.33}
  {rp_bconv_ctrl_syn   spad_req_o      0.28  rp_spad_syn         req_i           0.33}
  {rp_auto_syn         spad_req_o      0.28  rp_spad_syn         req_i           0.33}
  {rp_prng_writer_syn  spad_req_o      0.28  rp_spad_syn         req_i           0.33}
  {rp_prng_one_syn     spad_req_o      0.28  rp_spad_syn         req_i           0.33}
  {rp_link_syn         spad_req_o      0.28  rp_spad_syn         req_i           0.33}
  {rp_spad_syn         inject_done_o   0.55  rp_csr_syn          ecc_inject_done_i 0.60}
  {rp_csr_syn          ecc_inject_o    0.30  rp_spad_syn         inject_i        0.35}
  {rp_ntt_syn          lane_req_o      0.25  rp_lane_ctrl_syn    ntt_lane_req_i  0.30}
  {rp_ew_syn           lane_req_o      0.25  rp_lane_ctrl_syn    ew_lane_req_i   0.30}
  {rp_ntt_syn          done_o          0.20  rp_lane_ctrl_syn    ntt_done_i      0.25}
  {rp_ew_syn           done_o          0.20  rp_lane_ctrl_syn    ew_done_i       0.25}
  {rp_ntt_syn          err_o           0.20  rp_lane_ctrl_syn    ntt_err_i       0.25}
  {rp_ew_syn           err_o           0.20  rp_lane_ctrl_syn    ew_err_i        0.25}
  {rp_lane_ctrl_syn    lane_req_o      0.44  rp_lane_one_syn     req_i           0.49}
  {rp_bconv_ctrl_syn   front_o         0.40  rp_bconv_col_syn    front_i         0.45}
  {rp_bconv_ctrl_syn   back_o          0.40  rp_bconv_col_syn    back_i          0.45}
  {rp_bconv_ctrl_syn   row_data_o      0.40  rp_bconv_col_syn    x_low_i         0.45}
  {rp_bconv_ctrl_syn   row_data_o      0.40  rp_bconv_col_syn    x_high_i        0.45}
  {rp_bconv_ctrl_syn   y_rdata_o       0.40  rp_bconv_col_syn    y_i             0.45}
  {rp_bconv_ctrl_syn   key_rdata_o     0.40  rp_bconv_col_syn    key_i           0.45}
  {rp_bconv_ctrl_syn   const_o         0.42  rp_bconv_col_syn    const_i         0.47}
  {rp_bconv_ctrl_syn   const_neg_o     0.40  rp_bconv_col_syn    const_neg_i     0.45}
  {rp_bconv_ctrl_syn   const_side_o    0.44  rp_bconv_col_syn    const_side_i    0.49}
  {rp_bconv_ctrl_syn   const_extra_o   0.42  rp_bconv_col_syn    const_extra_i   0.47}
  {rp_bconv_col_syn    y_o             0.58  rp_bconv_ctrl_syn   y_wdata_i       0.63}
  {rp_scale_syn        mac_const_o     0.30  rp_bconv_ctrl_syn   mac_const_i     0.35}
  {rp_scale_syn        dst_const_o     0.30  rp_bconv_ctrl_syn   dst_const_i     0.35}
  {rp_prng_sampler_syn seq_o           0.20  rp_prng_writer_syn  seq_i           0.25}
  {rp_prng_writer_syn  release_o       0.60  rp_prng_sampler_syn release_i       0.65}
  {rp_prng_writer_syn  done_o          0.60  rp_prng_seq_syn     written_i       0.65}
}

# The abort register of rp_prng drives the sequencer's abort input, and the
# load select of rp_prng takes 0.05 T between the sequencer's job valid and
# the loads of the cores and samplers. Neither has a run of its own.
lappend budgets \
  {rp_prng_one_syn     {}              0.15  rp_prng_seq_syn     abort_i         0.20} \
  {rp_prng_seq_syn     job_valid_o     0.35  rp_prng_core_syn    load_i          0.45} \
  {rp_prng_seq_syn     job_valid_o     0.35  rp_prng_sampler_syn load_i          0.45}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# The router gives the design's name, synthesis an object that has it.
set run [current_design]
if {![string match rp_* $run]} {
  set run [get_name $run]
}
set data_in [lsearch -inline -all -not -exact [all_inputs] [get_ports $clk_port]]

set_input_delay  -max [expr {$clk_period * (1.0 - $side_share)}] {*}$port_clock $data_in
set_output_delay -max [expr {$clk_period * (1.0 - $side_share)}] {*}$port_clock [all_outputs]

foreach row $budgets {
  lassign $row driver driver_port out_share receiver receiver_port in_share
  if {$in_share < $out_share + $wire_share - 1e-9} {
    error "rp_clock.sdc: $receiver_port of $receiver takes its input before $driver_port of $driver and the wire deliver it"
  }
  if {$run eq $driver && $driver_port ne {}} {
    set_output_delay -max [expr {$clk_period * (1.0 - $out_share)}] {*}$port_clock [get_ports $driver_port]
  }
  if {$run eq $receiver} {
    set_input_delay -max [expr {$clk_period * $in_share}] {*}$port_clock [get_ports $receiver_port]
  }
}

# Minimum delays: a neighbour's output changes no earlier than 32 ps after
# the clock, the smallest clock-to-output of the kit's flip-flops at the fast
# corner, and each output holds for that long, which covers the largest hold
# time there (31.7 ps). The slow corner's clock-to-output exceeds its hold.
set io_hold 32

set_input_delay  -min $io_hold               {*}$port_clock $data_in
set_output_delay -min [expr {-$io_hold}]     {*}$port_clock [all_outputs]

# ports: driven by a small buffer, loaded by a short wire and a few pins
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_in
set_load 4.0 [all_outputs]

# rst_ni is asynchronous to the registers it clears
set_false_path -from [get_ports rst_ni]
