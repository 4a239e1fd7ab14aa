// =============================================================================
// rp_cmd_decode.sv : descriptor decode and validity checks
// =============================================================================

module rp_cmd_decode
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      desc_valid_i,
    input  logic                 [RP_CMD_DESC_W-1:0]                  desc_i,
    output logic                                                      desc_ready_o,
    input  rp_pkg::rp_set_info_t [     CFG.sets-1:0]                  set_info_i,
    output logic                                                      read_o,
    output logic                 [              2:0][RP_HANDLE_W-1:0] read_handle_o,
    input  rp_cmd_meta_t         [              2:0]                  read_meta_i,
    input  logic                 [   RP_HANDLES-1:0]                  valid_i,
    input  logic                 [   RP_HANDLES-1:0][            2:0] poison_i,
    output logic                                                      cand_valid_o,
    output rp_cmd_issue_t                                             cand_o,
    input  logic                                                      src_pending_i,
    input  logic                                                      issue_i
);

  localparam int unsigned SW = RP_CMD_SPAN_W;
  localparam int unsigned LOG_WORD = rp_clog2(CFG.word_bits / 8);
  localparam int unsigned BYTES_W = RP_CMD_COUNT_W + CFG.log_n_max + LOG_WORD;
  localparam int unsigned HIGH_W = RP_ADDR_W - RP_CMD_IMAGE_W;

  // operand slots of the handle reads
  localparam int unsigned SLOT_A = 0;
  localparam int unsigned SLOT_B = 1;
  localparam int unsigned SLOT_D = 2;

  // ---------------------------------------------------------------------------
  // Footprint helpers
  // ---------------------------------------------------------------------------

  // Descriptor words, set information and geometries are used in part, and a
  // job row field holds the low bits of a range that the checks proved to fit.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [2:0] poly_mask(logic [1:0] polys);
    return 3'((4'd1 << polys) - 4'd1);
  endfunction

  function automatic logic [2:0] poly_bit(logic [1:0] select);
    return (select == 2'd0) ? 3'b000 : 3'(3'b001 << (select - 2'd1));
  endfunction

  function automatic rp_cmd_rows_t rows(logic valid, logic [SW-1:0] first, logic [SW-1:0] last);
    rp_cmd_rows_t range;
    range.valid = valid;
    range.first = first;
    range.last  = last;
    return range;
  endfunction

  // The metadata of a handle that is not resident is never written, so its set
  // number is left out rather than used as an index.
  function automatic logic [RP_CMD_SETS-1:0] set_of(logic resident, logic [RP_SET_W-1:0] set);
    return resident ? (RP_CMD_SETS'(1) << set) : '0;
  endfunction

  function automatic rp_cmd_href_t href(logic valid, logic [7:0] field);
    rp_cmd_href_t ref_;
    ref_.valid  = valid;
    ref_.handle = field[RP_HANDLE_W-1:0];
    return ref_;
  endfunction

  // ---------------------------------------------------------------------------
  // Candidate and handle reads
  // ---------------------------------------------------------------------------

  rp_desc_t       desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           held_q;
  logic     [2:0] age_q;

  assign desc_ready_o = !held_q || issue_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      age_q  <= '0;
    end else begin
      if (desc_ready_o) begin
        held_q <= desc_valid_i;
        age_q  <= '0;
      end else if (age_q != 3'd4) begin
        age_q <= age_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_ready_o && desc_valid_i) begin
      desc_q <= rp_desc_t'({{(512 - RP_CMD_DESC_W) {1'b0}}, desc_i});
    end
  end

  // Reads start the cycle after the load, so they see the table written by the
  // command that issued as this one was taken. They repeat every cycle the
  // descriptor is held, because stage A recomputes from the metadata and RAM
  // read data lasts one cycle only.
  assign read_o = held_q;

  assign read_handle_o[SLOT_A] = desc_q.src_a[RP_HANDLE_W-1:0];
  assign read_handle_o[SLOT_B] = desc_q.src_b[RP_HANDLE_W-1:0];
  assign read_handle_o[SLOT_D] = desc_q.dst[RP_HANDLE_W-1:0];

  // ---------------------------------------------------------------------------
  // Opcode classes
  // ---------------------------------------------------------------------------

  rp_cmd_class_t       kind;
  logic          [1:0] count;

  // Opcode classes are registered from the held descriptor, a cycle before
  // stage B first reads them.
  always_ff @(posedge clk_i) begin
    kind.basis <= desc_q.opcode == OP_BASIS;
    kind.load <= desc_q.opcode == OP_LOAD;
    kind.store <= desc_q.opcode == OP_STORE;
    kind.transform <= desc_q.opcode inside {OP_NTT, OP_INTT};
    kind.forward <= desc_q.opcode == OP_NTT;
    kind.elementwise <= desc_q.opcode inside {OP_ADD, OP_SUB, OP_MUL, OP_MAC};
    kind.multiply <= desc_q.opcode inside {OP_MUL, OP_MAC};
    kind.mac <= desc_q.opcode == OP_MAC;
    kind.keyswitch <= desc_q.opcode inside {OP_KSW, OP_AUTO};
    kind.convert <= desc_q.opcode inside {OP_RESCALE, OP_TQSCALE, OP_MODUP, OP_MODDOWN};
    kind.modup <= desc_q.opcode == OP_MODUP;
    kind.moddown <= desc_q.opcode == OP_MODDOWN;
    kind.rescale <= desc_q.opcode == OP_RESCALE;
    kind.tqscale <= desc_q.opcode == OP_TQSCALE;
    kind.fence <= desc_q.opcode == OP_FENCE;
    kind.defined <= (desc_q.opcode >= OP_BASIS) && (desc_q.opcode <= OP_FENCE);
    kind.has_destination <= desc_q.opcode inside {OP_LOAD, OP_NTT, OP_INTT, OP_ADD, OP_SUB, OP_MUL,
                                             OP_MAC, OP_KSW, OP_AUTO, OP_RESCALE, OP_TQSCALE,
                                             OP_MODUP, OP_MODDOWN};
    kind.in_place <= desc_q.dst[RP_HANDLE_W-1:0] == desc_q.src_a[RP_HANDLE_W-1:0];
    kind.select_a <= desc_q.sel_a != 2'd0;
    kind.select_b <= desc_q.sel_b != 2'd0;
    kind.select_d <= desc_q.sel_d != 2'd0;
  end


  // ---------------------------------------------------------------------------
  // Stages A and A2: geometry
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  rp_cmd_geom_t                       geom_a_q;
  rp_cmd_geom_t                       geom_b_q;
  rp_cmd_geom_t                       geom_d_q;
  rp_cmd_geom_t                       geom_load_q;
  rp_cmd_geom_t                       geom_create_q;
  rp_cmd_geom_t                       geom_convert_q;
  rp_cmd_geom_t                       geom_scratch_q;
  rp_cmd_geom_t                       geom_ksw_dst_q;
  rp_cmd_geom_t                       geom_ksw_scratch_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               set_valid_q;
  logic         [           HIGH_W:0] addr_high;
  logic         [        BYTES_W-1:0] mem_bytes_q;
  logic         [               63:0] t_a_q;
  logic         [                2:0] read_valid;

  always_comb begin
    for (int slot = 0; slot < 3; slot++) begin
      read_valid[slot] = valid_i[read_handle_o[slot]];
    end
  end

  rp_cmd_geom #(
      .CFG(CFG)
  ) u_geom (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc_q),
      .set_info_i        (set_info_i),
      .load_i            (kind.load),
      .read_meta_i       (read_meta_i),
      .read_valid_i      (read_valid),
      .geom_a_o          (geom_a_q),
      .geom_b_o          (geom_b_q),
      .geom_d_o          (geom_d_q),
      .geom_load_o       (geom_load_q),
      .geom_create_o     (geom_create_q),
      .geom_convert_o    (geom_convert_q),
      .geom_scratch_o    (geom_scratch_q),
      .geom_ksw_dst_o    (geom_ksw_dst_q),
      .geom_ksw_scratch_o(geom_ksw_scratch_q),
      .set_valid_o       (set_valid_q),
      .t_o               (t_a_q),
      .mem_bytes_o       (mem_bytes_q),
      .addr_high_o       (addr_high)
  );


  assign count = !kind.select_a ? geom_a_q.meta.polys : (!kind.select_b ? geom_b_q.meta.polys : 2'd1);

  // Modup in the coefficient domain is the one conversion without scratch rows.
  // A modup whose source is not resident claims no scratch, because it retires
  // INVALID and its source's domain is unknown.
  logic scratch_used;

  assign scratch_used = !(kind.modup && !(geom_a_q.resident && geom_a_q.meta.eval));

  // ---------------------------------------------------------------------------
  // Row stage and checks
  // ---------------------------------------------------------------------------

  logic        failed;
  rp_invalid_e reason;

  rp_cmd_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .desc_i        (desc_q),
      .kind_i        (kind),
      .count_i       (count),
      .scratch_used_i(scratch_used),
      .set_valid_i   (set_valid_q),
      .t_i           (t_a_q),
      .geom_a_i      (geom_a_q),
      .geom_b_i      (geom_b_q),
      .geom_d_i      (geom_d_q),
      .geom_load_i   (geom_load_q),
      .geom_create_i (geom_create_q),
      .geom_convert_i(geom_convert_q),
      .geom_scratch_i(geom_scratch_q),
      .geom_ksw_dst_i(geom_ksw_dst_q),
      .geom_ksw_scratch_i(geom_ksw_scratch_q),
      .failed_o      (failed),
      .reason_o      (reason)
  );


  // Footprint, job, record and table update
  rp_status_e           status;
  rp_cmd_fp_t           fp;
  rp_cmd_job_t          job;
  logic                 has_job;
  rp_cmd_rec_t          rec;
  logic                 meta_write;
  rp_cmd_meta_t         meta;
  logic           [2:0] check_a;
  logic           [2:0] check_b;
  logic           [2:0] check_d;
  logic                 drop;
  rp_cmd_poison_t       invalid_poison;
  logic           [4:0] bytes_shift;

  always_comb begin
    logic                  ok;
    /* verilator lint_off UNUSEDSIGNAL */
    logic         [SW-1:0] span;
    /* verilator lint_on UNUSEDSIGNAL */
    logic         [   1:0] index_a;
    logic         [   1:0] index_b;
    logic         [   1:0] index_d;
    rp_cmd_rows_t          rows_a;
    rp_cmd_rows_t          rows_b;
    rp_cmd_rows_t          rows_d;

    ok = !failed;
    status = failed ? ST_INVALID : ST_OK;
    span = geom_a_q.span;
    index_a = desc_q.sel_a - 2'd1;
    index_b = desc_q.sel_b - 2'd1;
    index_d = desc_q.sel_d - 2'd1;

    // rows of each operand
    rows_a = kind.select_a ? rows(ok, geom_a_q.offset[index_a], geom_a_q.offset[desc_q.sel_a]) :
        rows(ok, geom_a_q.offset[0], geom_a_q.offset[geom_a_q.meta.polys]);
    rows_b = kind.select_b ? rows(ok, geom_b_q.offset[index_b], geom_b_q.offset[desc_q.sel_b]) :
        rows(ok, geom_b_q.offset[0], geom_b_q.offset[geom_b_q.meta.polys]);
    if (desc_q.create) begin
      rows_d = rows(ok, geom_create_q.offset[0], geom_create_q.offset[count]);
    end else if (kind.select_d) begin
      rows_d = rows(ok, geom_d_q.offset[index_d], geom_d_q.offset[desc_q.sel_d]);
    end else begin
      rows_d = rows(ok, geom_d_q.offset[0], geom_d_q.offset[count]);
    end

    fp                      = '0;
    job                     = '0;
    rec                     = '0;
    meta                    = '0;
    meta_write              = 1'b0;
    check_a                 = '0;
    check_b                 = '0;
    check_d                 = '0;
    drop                    = 1'b0;
    invalid_poison          = '0;
    bytes_shift             = '0;

    rec.opcode              = desc_q.opcode;
    rec.dst                 = {2'b00, desc_q.dst[RP_HANDLE_W-1:0]};
    rec.status              = status;
    rec.detail              = reason;
    rec.runs                = (status == ST_OK);
    rec.poison_handle       = desc_q.dst[RP_HANDLE_W-1:0];

    job.unit                = UNIT_NONE;
    job.op                  = LOP_ADD;
    job.set                 = geom_a_q.meta.set;
    job.log_n               = geom_a_q.log_n;
    job.addr                = desc_q.addr;
    job.addr_high_inc       = addr_high[HIGH_W-1:0];
    job.polys               = geom_a_q.meta.polys;
    job.limbs               = RP_CMD_LEVEL_W'(geom_a_q.limbs);
    job.level               = geom_a_q.meta.level;
    job.q_count             = RP_CMD_LEVEL_W'(geom_a_q.q_count);
    job.row_step            = RP_ROW_W'(1) << geom_a_q.log_rows;

    invalid_poison.valid    = kind.has_destination && geom_d_q.resident;
    invalid_poison.handle   = desc_q.dst[RP_HANDLE_W-1:0];
    invalid_poison.set_mask = poly_mask(geom_d_q.meta.polys);

    if (kind.fence) begin
      fp.fence = 1'b1;
    end

    if (kind.basis) begin
      fp.basis            = 1'b1;
      fp.sets[desc_q.set] = 1'b1;
      job.unit            = UNIT_CSR;
      job.set             = desc_q.set;
      job.polys           = 2'd1;
      job.limbs           = RP_CMD_LEVEL_W'(1);
    end

    if (kind.load) begin
      fp.sets[desc_q.set] = 1'b1;
      fp.write_d          = href(1'b1, desc_q.dst);
      fp.rows_write       = rows(ok, geom_load_q.offset[0], geom_load_q.offset[desc_q.polys]);
      fp.mem_read         = ok;
      bytes_shift         = 5'(geom_load_q.log_n) + 5'(LOG_WORD);

      job.unit            = UNIT_DMA_CT;
      job.write           = 1'b0;
      job.set             = desc_q.set;
      job.log_n           = geom_load_q.log_n;
      job.polys           = desc_q.polys;
      job.limbs           = RP_CMD_LEVEL_W'(geom_load_q.limbs);
      job.row_step        = RP_ROW_W'(1) << geom_load_q.log_rows;
      job.origin[OPD_A]   = desc_q.dst_row;
      job.stride[OPD_A]   = RP_ROW_W'(geom_load_q.span);

      rec.poison_mask     = poly_mask(desc_q.polys);
      rec.clear_on_ok     = 1'b1;
      rec.poison_on_error = 1'b1;

      meta_write          = 1'b1;
      meta.set            = desc_q.set;
      meta.level          = desc_q.level;
      meta.p_present      = desc_q.p_present;
      meta.eval           = desc_q.eval;
      meta.polys          = desc_q.polys;
      meta.base           = desc_q.dst_row;
    end

    if (kind.store) begin
      fp.sets = fp.sets | set_of(geom_a_q.resident, geom_a_q.meta.set);
      fp.read_a = href(1'b1, desc_q.src_a);
      fp.rows_a = rows(ok, geom_a_q.offset[0], geom_a_q.offset[geom_a_q.meta.polys]);
      fp.mem_write = ok;
      bytes_shift = 5'(geom_a_q.log_n) + 5'(LOG_WORD);

      job.unit = UNIT_DMA_CT;
      job.write = 1'b1;
      job.origin[OPD_A] = geom_a_q.meta.base;
      job.stride[OPD_A] = RP_ROW_W'(span);

      check_a = poly_mask(geom_a_q.meta.polys);
    end

    if (kind.transform) begin
      fp.transform = ok;
      fp.sets = fp.sets | set_of(geom_a_q.resident, geom_a_q.meta.set);
      if (!kind.in_place && !desc_q.create) begin
        fp.sets = fp.sets | set_of(geom_d_q.resident, geom_d_q.meta.set);
      end
      fp.read_a  = href(1'b1, desc_q.src_a);
      fp.write_d = href(1'b1, desc_q.dst);
      fp.rows_a  = rows(ok, geom_a_q.offset[0], geom_a_q.offset[geom_a_q.meta.polys]);
      if (kind.in_place) begin
        fp.rows_write = fp.rows_a;
      end else if (desc_q.create) begin
        fp.rows_write =
            rows(ok, geom_create_q.offset[0], geom_create_q.offset[geom_a_q.meta.polys]);
      end else begin
        fp.rows_write = rows(ok, geom_d_q.offset[0], geom_d_q.offset[geom_d_q.meta.polys]);
      end

      job.unit = UNIT_LANE;
      job.op = kind.forward ? LOP_NTT : LOP_INTT;
      job.origin[OPD_A] = geom_a_q.meta.base;
      job.stride[OPD_A] = RP_ROW_W'(span);
      job.origin[OPD_D] = kind.in_place ? geom_a_q.meta.base :
                          (desc_q.create ? desc_q.dst_row : geom_d_q.meta.base);
      job.stride[OPD_D] = RP_ROW_W'(span);

      rec.poison_mask = poly_mask(geom_a_q.meta.polys);
      rec.clear_on_ok = 1'b1;
      rec.poison_on_error = 1'b1;

      meta_write = 1'b1;
      if (kind.in_place) begin
        meta = geom_a_q.meta;
      end else if (desc_q.create) begin
        meta      = geom_a_q.meta;
        meta.base = desc_q.dst_row;
      end else begin
        meta = geom_d_q.meta;
      end
      meta.eval = kind.forward;

      check_a   = poly_mask(geom_a_q.meta.polys);
    end

    if (kind.elementwise) begin
      fp.sets = fp.sets | set_of(geom_a_q.resident, geom_a_q.meta.set);
      fp.sets = fp.sets | set_of(geom_b_q.resident, geom_b_q.meta.set);
      if (!desc_q.create) begin
        fp.sets = fp.sets | set_of(geom_d_q.resident, geom_d_q.meta.set);
      end
      fp.read_a           = href(1'b1, desc_q.src_a);
      fp.read_b           = href(1'b1, desc_q.src_b);
      fp.write_d          = href(1'b1, desc_q.dst);
      fp.rows_a           = rows_a;
      fp.rows_b           = rows_b;
      fp.rows_write       = rows_d;

      job.unit            = UNIT_LANE;
      job.op              = rp_lane_op_e'(4'(desc_q.opcode - OP_ADD));
      job.polys           = count;
      job.origin[OPD_A]   = RP_ROW_W'(rows_a.first);
      job.stride[OPD_A]   = kind.select_a ? '0 : RP_ROW_W'(span);
      job.origin[OPD_B]   = RP_ROW_W'(rows_b.first);
      job.stride[OPD_B]   = kind.select_b ? '0 : RP_ROW_W'(span);
      job.origin[OPD_D]   = RP_ROW_W'(rows_d.first);
      job.stride[OPD_D]   = kind.select_d ? '0 : RP_ROW_W'(span);
      job.origin[OPD_C]   = RP_ROW_W'(rows_d.first);
      job.stride[OPD_C]   = kind.select_d ? '0 : RP_ROW_W'(span);
      job.use_b           = 1'b1;
      job.use_c           = kind.mac;

      rec.poison_mask     = kind.select_d ? poly_bit(desc_q.sel_d) : poly_mask(count);
      rec.clear_on_ok     = 1'b1;
      rec.poison_on_error = 1'b1;

      meta_write          = desc_q.create;
      meta                = geom_a_q.meta;
      meta.polys          = count;
      meta.base           = desc_q.dst_row;

      check_a             = kind.select_a ? poly_bit(desc_q.sel_a) : poly_mask(geom_a_q.meta.polys);
      check_b             = kind.select_b ? poly_bit(desc_q.sel_b) : poly_mask(geom_b_q.meta.polys);
      check_d             = kind.mac ? rec.poison_mask : '0;
    end

    if (kind.keyswitch) begin
      fp.sets = fp.sets | set_of(geom_a_q.resident, geom_a_q.meta.set);
      fp.read_a = href(1'b1, desc_q.src_a);
      fp.write_d = href(1'b1, desc_q.dst);
      fp.write_s = href(1'b1, desc_q.scratch);
      fp.rows_a = rows(ok, geom_a_q.offset[0], geom_a_q.offset[geom_a_q.meta.polys]);
      fp.rows_write = rows(ok, geom_ksw_dst_q.offset[0], geom_ksw_dst_q.offset[2]);
      fp.rows_scratch = rows(ok, geom_ksw_scratch_q.offset[0], geom_ksw_scratch_q.offset[1]);

      job.unit = UNIT_BCONV;
      job.prog = PROG_KSW;
      job.eval = geom_a_q.meta.eval;
      job.p_count = geom_a_q.p_count;
      job.log_rows = geom_a_q.log_rows;
      job.origin[OPD_A] = geom_a_q.meta.base;
      job.stride[OPD_A] = RP_ROW_W'(span);
      job.origin[OPD_B] = desc_q.scratch_row;
      job.origin[OPD_D] = desc_q.dst_row;
      job.stride[OPD_D] = RP_ROW_W'(geom_ksw_dst_q.span);
      job.automorphism = desc_q.opcode == OP_AUTO;
      job.auto_k = desc_q.auto_k[16:0];
      job.dnum = desc_q.dnum;
      job.group = desc_q.group;
      job.window = desc_q.window;

      rec.poison_mask = 3'b011;
      rec.clear_on_ok = 1'b1;
      rec.poison_on_error = 1'b1;

      meta_write = 1'b1;
      meta = geom_a_q.meta;
      meta.polys = 2'd2;
      meta.p_present = 1'b0;
      meta.base = desc_q.dst_row;

      check_a = poly_mask(geom_a_q.meta.polys);
      drop = 1'b1;
    end

    if (kind.convert) begin
      fp.sets = fp.sets | set_of(geom_a_q.resident, geom_a_q.meta.set);
      fp.read_a = href(1'b1, desc_q.src_a);
      fp.write_d = href(1'b1, desc_q.dst);
      fp.write_s = href(scratch_used, desc_q.scratch);
      fp.rows_a = rows(ok, geom_a_q.offset[0], geom_a_q.offset[geom_a_q.meta.polys]);
      fp.rows_write =
          rows(ok, geom_convert_q.offset[0], geom_convert_q.offset[geom_a_q.meta.polys]);
      fp.rows_scratch = rows(ok && scratch_used, geom_scratch_q.offset[0],
                             geom_scratch_q.offset[geom_a_q.meta.polys]);

      job.unit = UNIT_BCONV;
      job.prog = kind.modup ? PROG_MODUP :
          (kind.moddown ? PROG_MODDOWN : (kind.rescale ? PROG_RESCALE : PROG_TQSCALE));
      job.eval = geom_a_q.meta.eval;
      job.p_count = geom_a_q.p_count;
      job.log_rows = geom_a_q.log_rows;
      job.origin[OPD_A] = geom_a_q.meta.base;
      job.stride[OPD_A] = RP_ROW_W'(span);
      job.origin[OPD_B] = desc_q.scratch_row;
      job.stride[OPD_B] = RP_ROW_W'(geom_scratch_q.span);
      job.origin[OPD_D] = desc_q.dst_row;
      job.stride[OPD_D] = RP_ROW_W'(geom_convert_q.span);

      rec.poison_mask = poly_mask(geom_a_q.meta.polys);
      rec.clear_on_ok = 1'b1;
      rec.poison_on_error = 1'b1;

      meta_write = 1'b1;
      meta = geom_a_q.meta;
      meta.level = kind.rescale ? geom_a_q.meta.level - 8'd1 : geom_a_q.meta.level;
      meta.p_present = kind.modup;
      meta.base = desc_q.dst_row;

      check_a = poly_mask(geom_a_q.meta.polys);
      drop = scratch_used;
    end

    has_job = ok && (job.unit != UNIT_NONE);
  end

  // ---------------------------------------------------------------------------
  // Stage B registers
  // ---------------------------------------------------------------------------

  rp_status_e                   status_q;
  rp_cmd_fp_t                   fp_q;
  rp_cmd_job_t                  job_q;
  logic                         has_job_q;
  rp_cmd_rec_t                  rec_q;
  logic                         meta_write_q;
  rp_cmd_meta_t                 meta_q;
  logic           [        2:0] check_a_q;
  logic           [        2:0] check_b_q;
  logic           [        2:0] check_d_q;
  logic                         drop_q;
  rp_cmd_poison_t               invalid_poison_q;

  // End of the memory range. Images are below 2^RP_CMD_IMAGE_W bytes, so the low bits
  // take one adder and the high bits pick a precomputed increment.
  logic           [RP_ADDR_W:0] mem_last;

  always_comb begin
    logic [RP_CMD_IMAGE_W:0] low;
    low = {1'b0, desc_q.addr[RP_CMD_IMAGE_W-1:0]} + (RP_CMD_IMAGE_W + 1)'(mem_bytes_q);
    mem_last = {
      low[RP_CMD_IMAGE_W] ? addr_high : {1'b0, desc_q.addr[RP_ADDR_W-1:RP_CMD_IMAGE_W]},
      low[RP_CMD_IMAGE_W-1:0]
    };
  end

  always_ff @(posedge clk_i) begin
    status_q         <= status;
    job_q            <= job;
    has_job_q        <= has_job;
    rec_q            <= rec;
    meta_write_q     <= meta_write;
    meta_q           <= meta;
    check_a_q        <= check_a;
    check_b_q        <= check_b;
    check_d_q        <= check_d;
    drop_q           <= drop;
    invalid_poison_q <= invalid_poison;
    job_q.addr_shift <= bytes_shift;

    fp_q             <= fp;
    fp_q.mem_first   <= desc_q.addr;
    fp_q.mem_last    <= mem_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_o <= 1'b0;
    end else begin
      cand_valid_o <= held_q && !issue_i && (age_q >= 3'd4);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: poison check and final status
  // ---------------------------------------------------------------------------

  // When a transform in flight writes src_a of a transform, that writer sets
  // or clears the poison bits as it frees its context. They are not read here, and the
  // context takes over the writer's outcome instead (rp_cmd_ctx).
  logic src_settled;
  logic poisoned;

  assign src_settled = !(src_pending_i && fp_q.transform);
  assign poisoned = (status_q == ST_OK) &&
                    ((src_settled && ((poison_i[desc_q.src_a[RP_HANDLE_W-1:0]] & check_a_q) != '0)) ||
                     ((poison_i[desc_q.src_b[RP_HANDLE_W-1:0]] & check_b_q) != '0) ||
                     ((poison_i[desc_q.dst[RP_HANDLE_W-1:0]] & check_d_q) != '0));

  always_comb begin
    cand_o              = '0;
    cand_o.fp           = fp_q;
    cand_o.fp.transform = fp_q.transform && (status_q == ST_OK) && !poisoned;
    cand_o.job          = job_q;
    cand_o.has_job      = has_job_q && !poisoned;
    cand_o.rec          = rec_q;
    cand_o.meta_handle  = desc_q.dst[RP_HANDLE_W-1:0];
    cand_o.meta         = meta_q;
    cand_o.meta_write   = meta_write_q && (status_q == ST_OK);
    cand_o.drop         = drop_q && (status_q == ST_OK);
    cand_o.drop_handle  = desc_q.scratch[RP_HANDLE_W-1:0];

    if (poisoned) begin
      cand_o.rec.status      = ST_POISONED;
      cand_o.rec.runs        = 1'b0;
      cand_o.poison.valid    = rec_q.poison_on_error;
      cand_o.poison.handle   = rec_q.poison_handle;
      cand_o.poison.set_mask = rec_q.poison_mask;
    end else if (status_q != ST_OK) begin
      cand_o.poison = invalid_poison_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  issue_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> cand_valid_o);
  job_only_when_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cand_valid_o && cand_o.has_job) |-> (cand_o.rec.status == ST_OK));
  // Checked at issue: a set that becomes resident reaches the rows of the
  // footprint a cycle before the status, so a waiting candidate may differ.
  valid_load_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_i && kind.load && status_q == ST_OK) |-> (32'(fp_q.rows_write.last) <= CFG.rows));
`endif

endmodule
