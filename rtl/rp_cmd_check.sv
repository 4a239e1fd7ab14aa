// =============================================================================
// rp_cmd_check.sv : validity checks of the held descriptor
// =============================================================================

module rp_cmd_check
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // descriptor, classes and geometries in part
    input  rp_pkg::rp_desc_t        desc_i,
    input  rp_cmd_class_t           kind_i,
    input  logic             [ 1:0] count_i,
    input  logic                    scratch_used_i,
    input  logic                    set_valid_i,
    input  logic             [63:0] t_i,
    input  rp_cmd_geom_t            geom_a_i,
    input  rp_cmd_geom_t            geom_b_i,
    input  rp_cmd_geom_t            geom_d_i,
    input  rp_cmd_geom_t            geom_load_i,
    input  rp_cmd_geom_t            geom_create_i,
    input  rp_cmd_geom_t            geom_convert_i,
    input  rp_cmd_geom_t            geom_scratch_i,
    input  rp_cmd_geom_t            geom_ksw_dst_i,
    input  rp_cmd_geom_t            geom_ksw_scratch_i,
    input  rp_cmd_rows_t            hoist_region_i,
    input  rp_cmd_rows_t            hrot_region_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    failed_o,
    output rp_invalid_e             reason_o
);

  localparam int unsigned SW = RP_CMD_SPAN_W;

  function automatic rp_cmd_rows_t rows(logic [SW-1:0] first, logic [SW-1:0] last);
    rp_cmd_rows_t range;
    range.valid = 1'b1;
    range.first = first;
    range.last  = last;
    return range;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the valid bits are set
  function automatic logic overlap(rp_cmd_rows_t left, rp_cmd_rows_t right);
    return (left.first < right.last) && (right.first < left.last);
  endfunction

  // overlapping and not the same rows
  function automatic logic clash(rp_cmd_rows_t left, rp_cmd_rows_t right);
    return overlap(left, right) && !((left.first == right.first) && (left.last == right.last));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Row stage
  // ---------------------------------------------------------------------------

  // The row comparisons of the REGION and OVERLAP checks take a stage of their
  // own after the offsets, so that stage B keeps its depth. A candidate is
  // therefore offered a cycle later (age 4).
  localparam logic [SW-1:0] ROWS_MAX = SW'(CFG.rows);

  logic clash_elementwise_q;
  logic clash_transform_q;
  logic clash_convert_q;
  logic beyond_load_q;
  logic beyond_transform_q;
  logic beyond_elementwise_q;
  logic beyond_convert_q;
  logic beyond_scratch_q;
  logic beyond_ksw_q;
  logic clash_ksw_q;
  logic beyond_hoist_q;
  logic clash_hoist_q;
  logic clash_hrot_q;

  always_ff @(posedge clk_i) begin
    logic         [1:0] index_a;
    logic         [1:0] index_b;
    logic         [1:0] index_d;
    rp_cmd_rows_t       rows_a;
    rp_cmd_rows_t       rows_b;
    rp_cmd_rows_t       rows_d;
    rp_cmd_rows_t       rows_source;
    rp_cmd_rows_t       rows_target;
    rp_cmd_rows_t       rows_convert;
    rp_cmd_rows_t       rows_scratch;
    rp_cmd_rows_t       rows_ksw_dst;
    rp_cmd_rows_t       rows_ksw_scratch;
    logic               same_scratch;
    logic               names_raised;

    index_a = desc_i.sel_a - 2'd1;
    index_b = desc_i.sel_b - 2'd1;
    index_d = desc_i.sel_d - 2'd1;

    // operand rows of an element-wise command
    rows_a = kind_i.select_a ? rows(geom_a_i.offset[index_a], geom_a_i.offset[desc_i.sel_a]) :
        rows(geom_a_i.offset[0], geom_a_i.offset[geom_a_i.meta.polys]);
    rows_b = kind_i.select_b ? rows(geom_b_i.offset[index_b], geom_b_i.offset[desc_i.sel_b]) :
        rows(geom_b_i.offset[0], geom_b_i.offset[geom_b_i.meta.polys]);
    if (desc_i.create) begin
      rows_d = rows(geom_create_i.offset[0], geom_create_i.offset[count_i]);
    end else if (kind_i.select_d) begin
      rows_d = rows(geom_d_i.offset[index_d], geom_d_i.offset[desc_i.sel_d]);
    end else begin
      rows_d = rows(geom_d_i.offset[0], geom_d_i.offset[count_i]);
    end

    // whole handles of a transform or a conversion
    rows_source = rows(geom_a_i.offset[0], geom_a_i.offset[geom_a_i.meta.polys]);
    rows_target = desc_i.create ?
        rows(geom_create_i.offset[0], geom_create_i.offset[geom_a_i.meta.polys]) :
        rows(geom_d_i.offset[0], geom_d_i.offset[geom_d_i.meta.polys]);
    rows_convert = rows(geom_convert_i.offset[0], geom_convert_i.offset[geom_a_i.meta.polys]);
    rows_scratch = rows(geom_scratch_i.offset[0], geom_scratch_i.offset[geom_a_i.meta.polys]);
    rows_ksw_dst = rows(geom_ksw_dst_i.offset[0], geom_ksw_dst_i.offset[2]);
    rows_ksw_scratch = rows(geom_ksw_scratch_i.offset[0], geom_ksw_scratch_i.offset[1]);
    same_scratch = (desc_i.scratch[RP_HANDLE_W-1:0] == desc_i.src_a[RP_HANDLE_W-1:0]) ||
                   (desc_i.scratch[RP_HANDLE_W-1:0] == desc_i.dst[RP_HANDLE_W-1:0]);
    names_raised = (desc_i.scratch[RP_HANDLE_W-1:0] == desc_i.src_b[RP_HANDLE_W-1:0]) ||
                   (desc_i.dst[RP_HANDLE_W-1:0] == desc_i.src_b[RP_HANDLE_W-1:0]);

    beyond_load_q <= geom_load_i.offset[desc_i.polys] > ROWS_MAX;
    beyond_transform_q <= geom_create_i.offset[geom_a_i.meta.polys] > ROWS_MAX;
    beyond_elementwise_q <= geom_create_i.offset[count_i] > ROWS_MAX;
    beyond_convert_q <= geom_convert_i.offset[geom_a_i.meta.polys] > ROWS_MAX;
    beyond_scratch_q <= scratch_used_i && (geom_scratch_i.offset[geom_a_i.meta.polys] > ROWS_MAX);

    beyond_ksw_q <= (geom_ksw_dst_i.offset[2] > ROWS_MAX) || (geom_ksw_scratch_i.offset[1] > ROWS_MAX);
    clash_ksw_q <= overlap(rows_ksw_dst, rows_source) || overlap(rows_ksw_scratch, rows_source) ||
                   overlap(rows_ksw_scratch, rows_ksw_dst) || same_scratch;

    // hoist: r and a scratch region that only an evaluation-domain input has
    beyond_hoist_q <= (hoist_region_i.last > ROWS_MAX) ||
                      (scratch_used_i && (geom_ksw_scratch_i.offset[1] > ROWS_MAX));
    clash_hoist_q <= overlap(hoist_region_i, rows_source) ||
                     (scratch_used_i && (overlap(rows_ksw_scratch, rows_source) ||
                                         overlap(rows_ksw_scratch, hoist_region_i) || same_scratch));

    // hrot: every row of r counts, also past its last digit
    clash_hrot_q <= overlap(rows_ksw_dst, rows_source) || overlap(rows_ksw_dst, hrot_region_i) ||
                    overlap(rows_ksw_dst, rows_ksw_scratch) || overlap(rows_ksw_scratch, rows_source) ||
                    overlap(rows_ksw_scratch, hrot_region_i) || same_scratch || names_raised;

    clash_elementwise_q <= clash(rows_d, rows_a) || clash(rows_d, rows_b);
    clash_transform_q <= !kind_i.in_place && clash(rows_target, rows_source);
    clash_convert_q <= overlap(
        rows_convert, rows_source
    ) || (scratch_used_i && (overlap(
        rows_scratch, rows_source
    ) || overlap(
        rows_scratch, rows_convert
    ) || same_scratch));
  end

  // ---------------------------------------------------------------------------
  // Stage B: checks, in the order of the command descriptions
  // ---------------------------------------------------------------------------

  logic        failed;
  rp_invalid_e reason;

  // opcode classes with checks of their own
  localparam int unsigned CLASS_BASIS = 0;
  localparam int unsigned CLASS_LOAD = 1;
  localparam int unsigned CLASS_STORE = 2;
  localparam int unsigned CLASS_TRANSFORM = 3;
  localparam int unsigned CLASS_ELEMENTWISE = 4;
  localparam int unsigned CLASS_KEYSWITCH = 5;
  localparam int unsigned CLASS_CONVERT = 6;
  localparam int unsigned CLASS_HOIST = 7;
  localparam int unsigned CLASS_HROT = 8;
  localparam int unsigned CLASSES = 9;

  logic        [CLASSES-1:0] class_of;
  logic        [CLASSES-1:0] class_failed;
  rp_invalid_e [CLASSES-1:0] class_reason;

  assign class_of = {
    kind_i.hrot,
    kind_i.hoist,
    kind_i.convert,
    kind_i.keyswitch,
    kind_i.elementwise,
    kind_i.transform,
    kind_i.store,
    kind_i.load,
    kind_i.basis
  };

  `define RP_CHECK(COND, CODE) \
    if (!failed && (COND)) begin \
      failed = 1'b1; \
      reason = CODE; \
    end

  always_comb begin
    logic        same_ab;
    logic        same_ad;
    logic [32:0] two_n;
    logic        no_extension;
    logic        opcode_failed;

    two_n = 33'd2 << geom_a_i.log_n;
    no_extension = geom_a_i.meta.ext == EXT_NONE;
    same_ab  = (geom_a_i.meta.set == geom_b_i.meta.set) &&
               (geom_a_i.meta.level == geom_b_i.meta.level) &&
               (geom_a_i.meta.ext == geom_b_i.meta.ext);
    same_ad  = (geom_a_i.meta.set == geom_d_i.meta.set) &&
               (geom_a_i.meta.level == geom_d_i.meta.level) &&
               (geom_a_i.meta.ext == geom_d_i.meta.ext);

    // basis
    failed = 1'b0;
    reason = INV_NONE;
    `RP_CHECK(desc_i.addr[5:0] != '0, INV_ALIGN)
    class_failed[CLASS_BASIS] = failed;
    class_reason[CLASS_BASIS] = reason;

    // load
    failed = 1'b0;
    reason = INV_NONE;
    `RP_CHECK(!set_valid_i, INV_SET)
    `RP_CHECK(
        (desc_i.level == '0) || (desc_i.level > geom_load_i.q_count) || (desc_i.polys == '0) || (32'(geom_load_i.limbs) > CFG.limbs_max),
        INV_LEVEL)
    `RP_CHECK((2'(geom_load_i.meta.ext) == 2'd3) ||
              ((geom_load_i.meta.ext == EXT_A) && ((geom_load_i.a_count == '0) || geom_load_i.part)),
              INV_SHAPE)
    `RP_CHECK(desc_i.addr[5:0] != '0, INV_ALIGN)
    `RP_CHECK(beyond_load_q, INV_REGION)
    class_failed[CLASS_LOAD] = failed;
    class_reason[CLASS_LOAD] = reason;

    // store
    failed = 1'b0;
    reason = INV_NONE;
    `RP_CHECK(!geom_a_i.resident, INV_HANDLE)
    `RP_CHECK(geom_a_i.meta.raised, INV_SHAPE)
    `RP_CHECK(desc_i.addr[5:0] != '0, INV_ALIGN)
    class_failed[CLASS_STORE] = failed;
    class_reason[CLASS_STORE] = reason;

    // transforms
    failed = 1'b0;
    reason = INV_NONE;
    `RP_CHECK(!geom_a_i.resident, INV_HANDLE)
    `RP_CHECK(geom_a_i.meta.raised, INV_SHAPE)
    `RP_CHECK(geom_a_i.meta.eval == kind_i.forward, INV_DOMAIN)
    if (!kind_i.in_place && desc_i.create) begin
      `RP_CHECK(beyond_transform_q, INV_REGION)
    end
    if (!kind_i.in_place && !desc_i.create) begin
      `RP_CHECK(!geom_d_i.resident, INV_HANDLE)
      `RP_CHECK(geom_d_i.meta.raised, INV_SHAPE)
      `RP_CHECK(!same_ad || (geom_d_i.meta.polys != geom_a_i.meta.polys), INV_SHAPE)
    end
    `RP_CHECK(clash_transform_q, INV_OVERLAP)
    class_failed[CLASS_TRANSFORM] = failed;
    class_reason[CLASS_TRANSFORM] = reason;

    // element-wise commands
    failed = 1'b0;
    reason = INV_NONE;
    `RP_CHECK(!geom_a_i.resident, INV_HANDLE)
    `RP_CHECK(geom_a_i.meta.raised, INV_SHAPE)
    `RP_CHECK(!geom_b_i.resident, INV_HANDLE)
    `RP_CHECK(geom_b_i.meta.raised, INV_SHAPE)
    `RP_CHECK(!same_ab, INV_SHAPE)
    `RP_CHECK(
        (geom_a_i.meta.eval != geom_b_i.meta.eval) || (kind_i.multiply && !geom_a_i.meta.eval),
        INV_DOMAIN)
    `RP_CHECK(
        (!kind_i.select_a && !kind_i.select_b && (geom_a_i.meta.polys != geom_b_i.meta.polys)) || (kind_i.select_a && (desc_i.sel_a > geom_a_i.meta.polys)) || (kind_i.select_b && (desc_i.sel_b > geom_b_i.meta.polys)),
        INV_SHAPE)
    if (desc_i.create) begin
      `RP_CHECK(kind_i.mac || kind_i.select_d, INV_SHAPE)
      `RP_CHECK(beyond_elementwise_q, INV_REGION)
    end else begin
      `RP_CHECK(!geom_d_i.resident, INV_HANDLE)
      `RP_CHECK(geom_d_i.meta.raised, INV_SHAPE)
      `RP_CHECK(!same_ad, INV_SHAPE)
      `RP_CHECK(geom_d_i.meta.eval != geom_a_i.meta.eval, INV_DOMAIN)
      `RP_CHECK(
          kind_i.select_d ? ((count_i != 2'd1) || (desc_i.sel_d > geom_d_i.meta.polys)) :
                           (geom_d_i.meta.polys != count_i),
          INV_SHAPE)
    end
    `RP_CHECK(clash_elementwise_q, INV_OVERLAP)
    class_failed[CLASS_ELEMENTWISE] = failed;
    class_reason[CLASS_ELEMENTWISE] = reason;

    // key switching
    failed = 1'b0;
    reason = INV_NONE;
    `RP_CHECK(!geom_a_i.resident, INV_HANDLE)
    `RP_CHECK(geom_a_i.meta.raised, INV_SHAPE)
    `RP_CHECK((desc_i.opcode == OP_AUTO) && (!desc_i.auto_k[0] || (33'(desc_i.auto_k) >= two_n)),
              INV_AUTO_K)
    `RP_CHECK(!no_extension || (geom_a_i.p_count == '0) || geom_a_i.part, INV_SHAPE)
    `RP_CHECK(desc_i.byte3.tprimes > geom_a_i.a_count, INV_SHAPE)
    `RP_CHECK((desc_i.group == '0) || (32'(desc_i.group) > rp_group_max(CFG)) || (desc_i.window == '0),
              INV_WINDOW)
    `RP_CHECK((desc_i.byte3.tprimes != '0) && (desc_i.window > 8'd127), INV_WINDOW)
    `RP_CHECK(desc_i.addr[5:0] != '0, INV_ALIGN)
    `RP_CHECK(beyond_ksw_q, INV_REGION)
    `RP_CHECK(clash_ksw_q, INV_OVERLAP)
    class_failed[CLASS_KEYSWITCH] = failed;
    class_reason[CLASS_KEYSWITCH] = reason;

    // basis conversions
    failed = 1'b0;
    reason = INV_NONE;
    `RP_CHECK(!geom_a_i.resident, INV_HANDLE)
    `RP_CHECK(geom_a_i.meta.raised, INV_SHAPE)
    `RP_CHECK(kind_i.rescale && !CFG.has_rescale, INV_BUILD)
    if (kind_i.modup && !kind_i.integer_form) begin
      `RP_CHECK(!no_extension || (geom_a_i.p_count == '0) || geom_a_i.part, INV_SHAPE)
      `RP_CHECK(desc_i.addr[5:0] != '0, INV_ALIGN)
    end
    if (kind_i.modup && kind_i.integer_form) begin
      `RP_CHECK(!no_extension || (geom_a_i.a_count == '0) || geom_a_i.part, INV_SHAPE)
      `RP_CHECK((32'(desc_i.lift_e) < RP_LIFT_E_MIN) || (32'(desc_i.lift_e) > RP_LIFT_E_MAX), INV_EXP)
      `RP_CHECK(desc_i.addr[5:0] != '0, INV_ALIGN)
    end
    if (kind_i.moddown) begin
      `RP_CHECK((geom_a_i.meta.ext != EXT_P) || (geom_a_i.p_count == '0) || geom_a_i.part, INV_SHAPE)
    end
    if (kind_i.rescale) begin
      `RP_CHECK(!no_extension, INV_SHAPE)
      `RP_CHECK(geom_a_i.meta.level <= rp_drop_count(desc_i.byte3.drop), INV_LEVEL)
    end
    if (kind_i.tqscale && !kind_i.integer_form) begin
      `RP_CHECK(desc_i.t != t_i, INV_T)
      `RP_CHECK((geom_a_i.meta.ext != EXT_P) || (geom_a_i.p_count == '0) || geom_a_i.part, INV_SHAPE)
      `RP_CHECK(geom_a_i.meta.level != geom_a_i.q_count, INV_LEVEL)
    end
    if (kind_i.tqscale && kind_i.integer_form) begin
      `RP_CHECK(desc_i.t != t_i, INV_T)
      `RP_CHECK((geom_a_i.meta.ext != EXT_A) || (geom_a_i.a_count == '0) || geom_a_i.part, INV_SHAPE)
      `RP_CHECK(geom_a_i.meta.level != geom_a_i.q_count, INV_LEVEL)
      `RP_CHECK(desc_i.addr[5:0] != '0, INV_ALIGN)
    end
    `RP_CHECK(beyond_convert_q, INV_REGION)
    `RP_CHECK(beyond_scratch_q, INV_REGION)
    `RP_CHECK(clash_convert_q, INV_OVERLAP)
    class_failed[CLASS_CONVERT] = failed;
    class_reason[CLASS_CONVERT] = reason;

    // hoist
    failed = 1'b0;
    reason = INV_NONE;
    `RP_CHECK(!geom_a_i.resident, INV_HANDLE)
    `RP_CHECK(geom_a_i.meta.raised, INV_SHAPE)
    `RP_CHECK(!no_extension || (geom_a_i.p_count == '0) || geom_a_i.part, INV_SHAPE)
    `RP_CHECK(desc_i.addr[5:0] != '0, INV_ALIGN)
    `RP_CHECK(beyond_hoist_q, INV_REGION)
    `RP_CHECK(clash_hoist_q, INV_OVERLAP)
    class_failed[CLASS_HOIST] = failed;
    class_reason[CLASS_HOIST] = reason;

    // hrot
    failed = 1'b0;
    reason = INV_NONE;
    `RP_CHECK(!geom_a_i.resident, INV_HANDLE)
    `RP_CHECK(geom_a_i.meta.raised, INV_SHAPE)
    `RP_CHECK(!desc_i.auto_k[0] || (33'(desc_i.auto_k) >= two_n), INV_AUTO_K)
    `RP_CHECK(!no_extension || (geom_a_i.p_count == '0) || geom_a_i.part, INV_SHAPE)
    `RP_CHECK(!geom_b_i.resident || !geom_b_i.meta.raised || (geom_b_i.meta.set != geom_a_i.meta.set),
              INV_SHAPE)
    `RP_CHECK(geom_b_i.meta.level != geom_a_i.meta.level, INV_LEVEL)
    `RP_CHECK((desc_i.group == '0) || (32'(desc_i.group) > rp_group_max(CFG)) || (desc_i.window == '0),
              INV_WINDOW)
    `RP_CHECK(desc_i.addr[5:0] != '0, INV_ALIGN)
    `RP_CHECK(beyond_ksw_q, INV_REGION)
    `RP_CHECK(clash_hrot_q, INV_OVERLAP)
    class_failed[CLASS_HROT] = failed;
    class_reason[CLASS_HROT] = reason;

    // The opcode classes are exclusive, so each runs its own chain of
    // checks and only the chain of the command's class is taken.
    // The int flag is an opcode of its own, so it fails ahead of every class.
    opcode_failed = !kind_i.defined || (kind_i.integer_form && !kind_i.modup && !kind_i.tqscale);
    failed = opcode_failed;
    reason = failed ? INV_OPCODE : INV_NONE;
    for (int index = 0; index < CLASSES; index++) begin
      if (!opcode_failed && class_of[index]) begin
        failed = failed | class_failed[index];
        reason = rp_invalid_e'(reason | class_reason[index]);
      end
    end
  end

  `undef RP_CHECK

  assign failed_o = failed;
  assign reason_o = reason;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // the held descriptor is unknown until the first one is taken
  classes_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      class_of
  ) |-> $onehot0(
      class_of
  ));
  exp_of_modup_int :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!$isunknown(kind_i) && reason_o == INV_EXP) |-> (kind_i.modup && kind_i.integer_form));
  // a passing decomposed key has its T primes among the set's auxiliary
  // primes and a window of 2 w that fits a byte
  klss_passed_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!$isunknown({kind_i, desc_i, geom_a_i, failed_o}) && kind_i.keyswitch && !failed_o) |->
      (desc_i.byte3.tprimes <= geom_a_i.a_count && (desc_i.byte3.tprimes == '0 || desc_i.window <= 8'd127)));
  reason_when_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      kind_i
  ) |-> (failed_o == (reason_o != INV_NONE)));
`endif

endmodule
