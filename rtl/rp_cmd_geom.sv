// =============================================================================
// rp_cmd_geom.sv : operand and region geometry of the held descriptor
// =============================================================================

module rp_cmd_geom
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned LOG_WORD = rp_clog2(CFG.word_bits / 8),
    localparam int unsigned BYTES_W = RP_CMD_COUNT_W + CFG.log_n_max + LOG_WORD,
    localparam int unsigned HIGH_W = RP_ADDR_W - RP_CMD_IMAGE_W
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // descriptor words and set information in part
    input  rp_desc_t                            desc_i,
    input  rp_pkg::rp_set_info_t [CFG.sets-1:0] set_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                load_i,
    input  rp_cmd_meta_t         [         2:0] read_meta_i,
    input  logic                 [         2:0] read_valid_i,
    output rp_cmd_geom_t                        geom_a_o,
    output rp_cmd_geom_t                        geom_b_o,
    output rp_cmd_geom_t                        geom_d_o,
    output rp_cmd_geom_t                        geom_load_o,
    output rp_cmd_geom_t                        geom_create_o,
    output rp_cmd_geom_t                        geom_convert_o,
    output rp_cmd_geom_t                        geom_scratch_o,
    output rp_cmd_geom_t                        geom_ksw_dst_o,
    output rp_cmd_geom_t                        geom_ksw_scratch_o,
    output rp_cmd_rows_t                        hoist_region_o,
    output rp_cmd_rows_t                        hrot_region_o,
    output logic                 [     RP_ROW_W-1:0] raised_span_o,
    output logic                                set_valid_o,
    output logic                 [        63:0] t_o,
    output logic                 [ BYTES_W-1:0] mem_bytes_o,
    output logic                 [    HIGH_W:0] addr_high_o
);

  localparam int unsigned SW = RP_CMD_SPAN_W;
  localparam int unsigned LOG_ROW = rp_clog2(rp_row_coefs(CFG));
  localparam int unsigned HIGH_LOW_W = HIGH_W / 2;
  localparam int unsigned MAX_SHIFT = SW - RP_CMD_LIMB_W;
  localparam int unsigned PRODUCT_W = 8 + RP_CMD_LIMB_W;  // dnum (l + k)

  // operand slots of the handle reads
  localparam int unsigned SLOT_A = 0;
  localparam int unsigned SLOT_B = 1;
  localparam int unsigned SLOT_D = 2;

  // ---------------------------------------------------------------------------
  // Geometry of one operand
  // ---------------------------------------------------------------------------

  // geometries are used in part
  /* verilator lint_off UNUSEDSIGNAL */


  function automatic logic [3:0] rows_shift(logic [RP_LOG_N_W-1:0] log_n);
    if (32'(log_n) <= LOG_ROW) return '0;
    if (32'(log_n) - LOG_ROW >= MAX_SHIFT) return 4'(MAX_SHIFT);
    return 4'(32'(log_n) - LOG_ROW);
  endfunction

  // limbs after the Q limbs; code 3 counts none and fails the load check
  function automatic logic [RP_CMD_LIMB_W-1:0] extension_limbs(rp_ext_e ext, rp_set_info_t info);
    unique case (ext)
      EXT_P:   return RP_CMD_LIMB_W'(info.p_count);
      EXT_A:   return RP_CMD_LIMB_W'(info.a_count);
      default: return '0;
    endcase
  endfunction

  // own primes of a share below a bound
  function automatic logic [7:0] own_below(logic [7:0] bound, logic [6:0] first, logic [6:0] count);
    if (bound <= 8'(first)) return '0;
    if (bound - 8'(first) >= 8'(count)) return 8'(count);
    return bound - 8'(first);
  endfunction

  // Q limbs of a handle of the level as every tile counts them: the level, or
  // on a partitioned set no more than the largest Q share
  function automatic logic [7:0] share_level(logic [7:0] level, rp_set_info_t info);
    return ((info.tiles > 7'd1) && (level > 8'(info.q_share_max))) ? 8'(info.q_share_max) : level;
  endfunction

  // first step: limbs and the rows of one polynomial. The checks and the
  // footprint take the largest shares and the walks the tile's own limbs.
  function automatic rp_cmd_geom_t geometry(logic resident, rp_cmd_meta_t meta, logic [SW-1:0] base,
                                            rp_set_info_t info);
    rp_cmd_geom_t             geom;
    logic [RP_CMD_LIMB_W-1:0] own_extension;
    geom.resident = resident;
    geom.meta = meta;
    geom.part = info.tiles > 7'd1;
    geom.q_count = info.q_count;
    geom.p_count = info.p_count;
    geom.a_count = info.a_count;
    geom.ext_prime = (meta.ext == EXT_A) ? info.q_count + info.p_count :
                     info.q_count + (geom.part ? 8'(info.own_p_first) : '0);
    geom.log_n = info.log_n;
    geom.limbs = RP_CMD_LIMB_W'(share_level(meta.level, info)) +
                 ((geom.part && meta.ext == EXT_P) ? RP_CMD_LIMB_W'(info.p_share_max) :
                                                     extension_limbs(meta.ext, info));
    geom.log_rows = rows_shift(info.log_n);
    geom.span = SW'(geom.limbs) << geom.log_rows;
    geom.offset = '0;
    geom.offset[0] = base;
    geom.count = RP_CMD_COUNT_W'(geom.limbs) * RP_CMD_COUNT_W'(meta.polys);
    geom.bytes = '0;
    own_extension = (geom.part && meta.ext == EXT_P) ? RP_CMD_LIMB_W'(info.own_p_count) :
                                                       extension_limbs(meta.ext, info);
    geom.own_q = geom.part ? own_below(meta.level, info.own_q_first, info.own_q_count) : meta.level;
    geom.own_limbs = RP_CMD_LIMB_W'(geom.own_q) + own_extension;
    geom.first_prime = geom.part ? 8'(info.own_q_first) : '0;
    geom.own_count = geom.part ? 8'(info.own_q_count) : info.q_count;
    geom.own_span = SW'(geom.own_limbs) << geom.log_rows;
    geom.own_offset = '0;
    geom.own_offset[0] = base;
    return geom;
  endfunction

  // first step of a region of the given limbs per polynomial, as checked and
  // as this tile uses it
  function automatic rp_cmd_geom_t part_sized(rp_cmd_meta_t meta, logic [SW-1:0] base, rp_set_info_t info,
                                              logic [RP_CMD_LIMB_W-1:0] limbs,
                                              logic [RP_CMD_LIMB_W-1:0] own_limbs);
    rp_cmd_geom_t geom;
    geom = geometry(1'b1, meta, base, info);
    geom.limbs = limbs;
    geom.span = SW'(limbs) << geom.log_rows;
    geom.count = RP_CMD_COUNT_W'(limbs) * RP_CMD_COUNT_W'(meta.polys);
    geom.own_limbs = own_limbs;
    geom.own_span = SW'(own_limbs) << geom.log_rows;
    return geom;
  endfunction

  function automatic rp_cmd_geom_t sized(rp_cmd_meta_t meta, logic [SW-1:0] base,
                                         rp_set_info_t info, logic [RP_CMD_LIMB_W-1:0] limbs);
    return part_sized(meta, base, info, limbs, limbs);
  endfunction

  // Limbs per polynomial of the result (scratch = 0) or of the scratch region
  // of a basis conversion. A rescale by d primes takes l - d for the result and
  // l + d - 2 (coefficient) or l + d - 1 (evaluation) for the scratch, and
  // never P limbs. The int forms pass k_a as p_count and have the shapes of
  // their HPS forms.
  function automatic logic [RP_CMD_LIMB_W-1:0] convert_limbs(
      logic [7:0] opcode, logic scratch, logic eval, logic [7:0] level, logic [7:0] p_count,
      logic [7:0] drop);
    logic                     use_level;
    logic [RP_CMD_LIMB_W-1:0] p_term;
    logic [RP_CMD_LIMB_W-1:0] p_one;
    logic [RP_CMD_LIMB_W-1:0] d_count;
    p_one = RP_CMD_LIMB_W'(p_count);
    d_count = RP_CMD_LIMB_W'(rp_drop_count(drop));
    use_level = !((opcode == OP_TQSCALE) && scratch && !eval) &&
                !((opcode == OP_MODUP) && scratch && !eval);
    p_term = '0;
    if (opcode == OP_MODUP && !scratch) p_term = p_one;
    if (opcode == OP_MODDOWN && scratch && eval) p_term = p_one;
    if (opcode == OP_TQSCALE && scratch) p_term = eval ? (p_one << 1) : p_one;
    if (opcode == OP_RESCALE) begin
      if (!scratch) p_term = -d_count;
      else p_term = d_count - RP_CMD_LIMB_W'(eval ? 1 : 2);
    end
    return (use_level ? RP_CMD_LIMB_W'(level) : '0) + p_term;
  endfunction

  // Second step of a raised region: the end row. It can pass 2^SW at N = 2^16,
  // so it is formed at full width and saturated, which keeps it above the last row.
  function automatic rp_cmd_rows_t region(logic [RP_ROW_W-1:0] base, logic [PRODUCT_W-1:0] product,
                                          logic [3:0] shift);
    rp_cmd_rows_t               range;
    logic [RP_CMD_REGION_W-1:0] last;
    last        = RP_CMD_REGION_W'(base) + (RP_CMD_REGION_W'(product) << shift);
    range.valid = 1'b1;
    range.first = SW'(base);
    range.last  = (last >> SW) != '0 ? '1 : SW'(last);
    return range;
  endfunction

  // second step: the first row of each polynomial
  function automatic rp_cmd_geom_t offsets(rp_cmd_geom_t geom);
    rp_cmd_geom_t result;
    result = geom;
    result.offset[1] = geom.offset[0] + geom.span;
    result.offset[2] = geom.offset[0] + (geom.span << 1);
    result.offset[3] = geom.offset[0] + geom.span + (geom.span << 1);
    result.own_offset[1] = geom.own_offset[0] + geom.own_span;
    result.own_offset[2] = geom.own_offset[0] + (geom.own_span << 1);
    result.own_offset[3] = geom.own_offset[0] + geom.own_span + (geom.own_span << 1);
    // a log_n above the build's largest comes only with a failed check
    result.bytes = RP_CMD_IMAGE_W'(BYTES_W'(geom.count) << (((32'(geom.log_n) > CFG.log_n_max) ?
                                             CFG.log_n_max : 32'(geom.log_n)) + LOG_WORD));
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Stage A: geometry
  // ---------------------------------------------------------------------------

  // Recomputed every cycle while the command waits, so a basis that retires in
  // the meantime is seen. Spans are registered before the row offsets to keep
  // each step to one adder.
  rp_cmd_geom_t                       span_a_q;
  rp_cmd_geom_t                       span_b_q;
  rp_cmd_geom_t                       span_d_q;
  rp_cmd_geom_t                       span_load_q;
  rp_cmd_geom_t                       span_create_q;
  rp_cmd_geom_t                       span_convert_q;
  rp_cmd_geom_t                       span_scratch_q;
  rp_cmd_geom_t                       span_ksw_dst_q;
  rp_cmd_geom_t                       span_ksw_scratch_q;
  logic         [               15:0] ksw_limbs_q;
  logic                               set_valid_a_q;
  logic         [       HIGH_LOW_W:0] high_low_inc_q;  // upper address bits plus one, in halves
  logic         [HIGH_W-HIGH_LOW_W:0] high_high_inc_q;
  logic         [               63:0] t_a_a_q;
  logic         [       PRODUCT_W-1:0] hoist_product_q;
  logic         [       PRODUCT_W-1:0] hrot_product_q;
  logic         [                 3:0] hoist_shift_q;
  logic         [                 3:0] hrot_shift_q;
  logic         [        RP_ROW_W-1:0] hoist_base_q;
  logic         [        RP_ROW_W-1:0] hrot_base_q;
  logic         [        RP_ROW_W-1:0] raised_span_q;  // l + k limbs of the source

  always_ff @(posedge clk_i) begin
    rp_cmd_meta_t load_meta;
    rp_cmd_meta_t create_meta;
    rp_cmd_meta_t scratch_meta;
    rp_set_info_t info_a;
    rp_set_info_t info_load;

    info_a              = set_info_i[read_meta_i[SLOT_A].set];
    info_load           = set_info_i[desc_i.set];

    load_meta           = '0;
    load_meta.set       = desc_i.set;
    load_meta.level     = desc_i.level;
    load_meta.ext       = rp_ext_e'({desc_i.ext_high, desc_i.p_present});
    load_meta.eval      = desc_i.eval;
    load_meta.polys     = desc_i.polys;
    load_meta.base      = desc_i.dst_row;

    create_meta         = read_meta_i[SLOT_A];
    create_meta.base    = desc_i.dst_row;
    scratch_meta        = read_meta_i[SLOT_A];
    scratch_meta.base   = desc_i.scratch_row;

    span_a_q <= geometry(
        read_valid_i[SLOT_A], read_meta_i[SLOT_A], SW'(read_meta_i[SLOT_A].base), info_a
    );
    span_b_q <= geometry(
        read_valid_i[SLOT_B],
        read_meta_i[SLOT_B],
        SW'(read_meta_i[SLOT_B].base),
        set_info_i[read_meta_i[SLOT_B].set]
    );
    span_d_q <= geometry(
        read_valid_i[SLOT_D],
        read_meta_i[SLOT_D],
        SW'(read_meta_i[SLOT_D].base),
        set_info_i[read_meta_i[SLOT_D].set]
    );
    span_create_q <= geometry(1'b1, create_meta, SW'(desc_i.dst_row), info_a);

    // A partitioned rescale sizes dst at min(l - d, largest Q share) limbs and
    // its scratch at s' = l' + d - 1 (coefficient) or l' + d (evaluation) per
    // polynomial with l' = min(l, largest Q share), followed by the receive
    // region of d limbs per polynomial.
    if ((info_a.tiles > 7'd1) && (desc_i.opcode == OP_RESCALE)) begin
      logic [7:0] result;
      logic [RP_CMD_LIMB_W-1:0] span_limbs;
      result = read_meta_i[SLOT_A].level - 8'(rp_drop_count(desc_i.byte3.drop));
      span_limbs = RP_CMD_LIMB_W'(share_level(read_meta_i[SLOT_A].level, info_a)) +
                   RP_CMD_LIMB_W'(rp_drop_count(desc_i.byte3.drop)) - RP_CMD_LIMB_W'(1) +
                   RP_CMD_LIMB_W'(read_meta_i[SLOT_A].eval);
      span_convert_q <= part_sized(
          create_meta,
          SW'(desc_i.dst_row),
          info_a,
          RP_CMD_LIMB_W'(share_level(result, info_a)),
          RP_CMD_LIMB_W'(own_below(result, info_a.own_q_first, info_a.own_q_count)));
      span_scratch_q <= part_sized(
          scratch_meta,
          SW'(desc_i.scratch_row),
          info_a,
          span_limbs + RP_CMD_LIMB_W'(rp_drop_count(desc_i.byte3.drop)),
          span_limbs);
    end else begin
      span_convert_q <= sized(
          create_meta,
          SW'(desc_i.dst_row),
          info_a,
          convert_limbs(
              desc_i.opcode,
              1'b0,
              read_meta_i[SLOT_A].eval,
              read_meta_i[SLOT_A].level,
              desc_i.int_form ? info_a.a_count : info_a.p_count,
              desc_i.byte3.drop)
      );
      span_scratch_q <= sized(
          scratch_meta,
          SW'(desc_i.scratch_row),
          info_a,
          convert_limbs(
              desc_i.opcode,
              1'b1,
              read_meta_i[SLOT_A].eval,
              read_meta_i[SLOT_A].level,
              desc_i.int_form ? info_a.a_count : info_a.p_count,
              desc_i.byte3.drop)
      );
    end

    // Key switching: dst of two polynomials at level l, and one scratch
    // region. ksw takes l + g (l + k) + 2 (l + k) + 2 w + 2 k limbs and auto
    // c l more. hrot takes 2 g + 2 (l + k) + 2 w + 2 k + (c - 1) l, and l more
    // for a coefficient-domain input. hoist takes l for an evaluation-domain
    // input and none otherwise. With a decomposed key (tprimes r' of ksw or
    // auto) ksw takes l + g r' + 4 r' + 2 w + 2 (l + k) and auto c l more.
    begin
      rp_cmd_meta_t  ksw_meta;
      logic [4:0]    group;
      logic [15:0]   level;
      logic [15:0]   raised;
      logic [15:0]   product;
      logic [15:0]   common;
      logic [15:0]   others;
      logic [15:0]   tprimes;
      logic [15:0]   t_product;
      logic [15:0]   klss_common;
      logic          eval;
      logic          klss;
      ksw_meta       = create_meta;
      ksw_meta.polys = 2'd2;
      group          = (desc_i.group > 8'd31) ? 5'd31 : desc_i.group[4:0];
      level          = 16'(read_meta_i[SLOT_A].level);
      eval           = read_meta_i[SLOT_A].eval;
      raised         = level + 16'(info_a.p_count);
      product        = '0;
      for (int bit_ = 0; bit_ < 5; bit_++) begin
        if (group[bit_]) product = product + (raised << bit_);
      end
      common = (raised << 1) + (16'(desc_i.window) << 1) + (16'(info_a.p_count) << 1);
      others = ((read_meta_i[SLOT_A].polys >= 2'd2) ? level : '0) +
               ((read_meta_i[SLOT_A].polys == 2'd3) ? level : '0);
      klss      = (desc_i.opcode == OP_KSW || desc_i.opcode == OP_AUTO) && (desc_i.byte3.tprimes != '0);
      tprimes   = 16'(desc_i.byte3.tprimes);
      t_product = tprimes << 2;
      for (int bit_ = 0; bit_ < 5; bit_++) begin
        if (group[bit_]) t_product = t_product + (tprimes << bit_);
      end
      klss_common = level + t_product + (16'(desc_i.window) << 1) + (raised << 1);
      span_ksw_dst_q <= sized(ksw_meta, SW'(desc_i.dst_row), info_a, RP_CMD_LIMB_W'(level));
      span_ksw_scratch_q <= geometry(1'b1, scratch_meta, SW'(desc_i.scratch_row), info_a);
      unique case (desc_i.opcode)
        OP_HOIST: ksw_limbs_q <= eval ? level : '0;
        OP_HROT:  ksw_limbs_q <= common + (16'(desc_i.group) << 1) + others + (eval ? '0 : level);
        OP_AUTO:  ksw_limbs_q <= klss ? klss_common + level + others : common + level + product + level + others;
        default:  ksw_limbs_q <= klss ? klss_common : common + level + product;
      endcase
    end

    // raised regions: the one a hoist creates at dst_row, and src_b of an hrot
    begin
      logic [RP_CMD_LIMB_W-1:0] limbs_a;
      logic [RP_CMD_LIMB_W-1:0] limbs_b;
      logic [  RP_LOG_N_W-1:0] log_n_b;
      log_n_b = set_info_i[read_meta_i[SLOT_B].set].log_n;
      limbs_a = RP_CMD_LIMB_W'(read_meta_i[SLOT_A].level) + RP_CMD_LIMB_W'(info_a.p_count);
      limbs_b = RP_CMD_LIMB_W'(read_meta_i[SLOT_B].level) +
                RP_CMD_LIMB_W'(set_info_i[read_meta_i[SLOT_B].set].p_count);
      hoist_product_q <= PRODUCT_W'(desc_i.dnum) * PRODUCT_W'(limbs_a);
      hrot_product_q  <= PRODUCT_W'(read_meta_i[SLOT_B].dnum) * PRODUCT_W'(limbs_b);
      hoist_shift_q   <= rows_shift(info_a.log_n);
      hrot_shift_q    <= rows_shift(log_n_b);
      hoist_base_q    <= desc_i.dst_row;
      hrot_base_q     <= read_meta_i[SLOT_B].base;
      raised_span_q   <= RP_ROW_W'(SW'(limbs_a) << rows_shift(info_a.log_n));
    end

    span_load_q <= geometry(1'b1, load_meta, SW'(desc_i.dst_row), info_load);
    set_valid_a_q <= info_load.valid;
    t_a_a_q <= info_a.t;
  end

  always_ff @(posedge clk_i) begin
    rp_cmd_geom_t load;
    rp_cmd_geom_t source;
    load   = offsets(span_load_q);
    source = offsets(span_a_q);
    geom_a_o       <= source;
    geom_b_o       <= offsets(span_b_q);
    geom_d_o       <= offsets(span_d_q);
    geom_create_o  <= offsets(span_create_q);
    geom_convert_o <= offsets(span_convert_q);
    geom_scratch_o <= offsets(span_scratch_q);
    geom_ksw_dst_o <= offsets(span_ksw_dst_q);
    begin
      rp_cmd_geom_t ksw_scratch;
      ksw_scratch      = span_ksw_scratch_q;
      ksw_scratch.span = SW'(ksw_limbs_q) << span_ksw_scratch_q.log_rows;
      geom_ksw_scratch_o <= offsets(ksw_scratch);
    end
    geom_load_o     <= load;
    hoist_region_o  <= region(hoist_base_q, hoist_product_q, hoist_shift_q);
    hrot_region_o   <= region(hrot_base_q, hrot_product_q, hrot_shift_q);
    raised_span_o   <= raised_span_q;
    mem_bytes_o     <= BYTES_W'(load_i ? load.bytes : source.bytes);
    set_valid_o     <= set_valid_a_q;
    high_low_inc_q  <= {1'b0, desc_i.addr[RP_CMD_IMAGE_W+:HIGH_LOW_W]} + 1'b1;
    high_high_inc_q <= {1'b0, desc_i.addr[RP_ADDR_W-1:RP_CMD_IMAGE_W+HIGH_LOW_W]} + 1'b1;
    t_o             <= t_a_a_q;
  end

  assign addr_high_o = {
    high_low_inc_q[HIGH_LOW_W] ?
        high_high_inc_q : {1'b0, desc_i.addr[RP_ADDR_W-1:RP_CMD_IMAGE_W+HIGH_LOW_W]},
    high_low_inc_q[HIGH_LOW_W-1:0]
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The registers are not reset and take the held descriptor, so each check
  // waits for known values.
  offsets_one_span_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(
      {geom_a_o.offset, geom_a_o.span}
  ) |-> (geom_a_o.offset[1] == geom_a_o.offset[0] + geom_a_o.span &&
         geom_a_o.offset[2] == geom_a_o.offset[0] + (geom_a_o.span << 1)));
  span_of_limbs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(
      {geom_convert_o.span, geom_convert_o.limbs, geom_convert_o.log_rows}
  ) |-> (geom_convert_o.span == SW'(geom_convert_o.limbs) << geom_convert_o.log_rows));
  // the raised region of a hoist, recomputed at full width
  hoist_region_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(
      {$past(hoist_base_q), $past(hoist_product_q), $past(hoist_shift_q), hoist_region_o}
  ) |-> ((64'($past(hoist_base_q)) + (64'($past(hoist_product_q)) << $past(hoist_shift_q)) >= 64'(1) << SW) ?
         (hoist_region_o.last == '1) :
         (64'(hoist_region_o.last) ==
          64'($past(hoist_base_q)) + (64'($past(hoist_product_q)) << $past(hoist_shift_q)))));
  // the scratch of a decomposed key, recomputed at full width
  logic [7:0] ref_level_q;
  logic [1:0] ref_polys_q;
  logic [7:0] ref_p_count_q;

  always_ff @(posedge clk_i) begin
    ref_level_q   <= read_meta_i[SLOT_A].level;
    ref_polys_q   <= read_meta_i[SLOT_A].polys;
    ref_p_count_q <= set_info_i[read_meta_i[SLOT_A].set].p_count;
  end

  // A slot that holds no resident handle reads 0 polynomials, and its sum is
  // never used, because the handle check fails first.
  klss_scratch_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!$isunknown({$past(desc_i), ref_level_q, ref_polys_q, ref_p_count_q, ksw_limbs_q}) && ref_polys_q != '0 &&
     $past(desc_i.opcode) inside {OP_KSW, OP_AUTO} && $past(desc_i.byte3.tprimes) != '0 &&
     $past(desc_i.group) <= 8'd31) |->
      (32'(ksw_limbs_q) ==
       (32'(ref_level_q) + 32'($past(desc_i.byte3.tprimes)) * (32'($past(desc_i.group)) + 4) +
        2 * 32'($past(desc_i.window)) + 2 * (32'(ref_level_q) + 32'(ref_p_count_q)) +
        (($past(desc_i.opcode) == OP_AUTO) ? 32'(ref_polys_q) * 32'(ref_level_q) : 0)) % 65536));
  rows_shift_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(
      geom_load_o.log_rows
  ) |-> (32'(geom_load_o.log_rows) <= MAX_SHIFT));
`endif

endmodule
