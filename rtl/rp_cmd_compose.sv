// =============================================================================
// rp_cmd_compose.sv : footprint, job, record and handle update of a descriptor
// =============================================================================

module rp_cmd_compose
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned HIGH_W = RP_ADDR_W - RP_CMD_IMAGE_W
) (
    /* verilator lint_off UNUSEDSIGNAL */  // descriptor, classes and geometries in part
    input  rp_pkg::rp_desc_t             desc_i,
    input  rp_cmd_class_t                kind_i,
    input  logic             [      1:0] count_i,
    input  logic                         scratch_used_i,
    input  logic                         failed_i,
    input  rp_invalid_e                  reason_i,
    input  rp_cmd_geom_t                 geom_a_i,
    input  rp_cmd_geom_t                 geom_b_i,
    input  rp_cmd_geom_t                 geom_d_i,
    input  rp_cmd_geom_t                 geom_load_i,
    input  rp_cmd_geom_t                 geom_create_i,
    input  rp_cmd_geom_t                 geom_convert_i,
    input  rp_cmd_geom_t                 geom_scratch_i,
    input  rp_cmd_geom_t                 geom_ksw_dst_i,
    input  rp_cmd_geom_t                 geom_ksw_scratch_i,
    input  rp_cmd_rows_t                 hoist_region_i,
    input  rp_cmd_rows_t                 hrot_region_i,
    input  logic             [RP_ROW_W-1:0] raised_span_i,
    input  logic             [   HIGH_W:0] addr_high_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_status_e                   status_o,
    output rp_cmd_fp_t                   fp_o,
    output rp_cmd_job_t                  job_o,
    output rp_cmd_open_t                 link_o,
    output logic                         has_job_o,
    output rp_cmd_rec_t                  rec_o,
    output logic                         meta_write_o,
    output rp_cmd_meta_t                 meta_o,
    output logic             [      2:0] check_a_o,
    output logic             [      2:0] check_b_o,
    output logic             [      2:0] check_d_o,
    output logic                         drop_o,
    output rp_cmd_poison_t               invalid_poison_o,
    output logic             [      4:0] bytes_shift_o
);

  localparam int unsigned SW = RP_CMD_SPAN_W;
  localparam int unsigned LOG_WORD = rp_clog2(CFG.word_bits / 8);


  // A job row field holds the low bits of a range that the checks proved to fit.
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
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Composition
  // ---------------------------------------------------------------------------

  rp_status_e           status;
  rp_cmd_fp_t           fp;
  rp_cmd_job_t          job;
  rp_cmd_open_t         link;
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
    logic         [RP_ROW_W-1:0] own_a;
    logic         [RP_ROW_W-1:0] own_b;
    logic         [RP_ROW_W-1:0] own_d;
    logic         [         7:0] drop_count;
    logic         [         7:0] dropped;
    logic         [   1:0] index_a;
    logic         [   1:0] index_b;
    logic         [   1:0] index_d;
    rp_cmd_rows_t          rows_a;
    rp_cmd_rows_t          rows_b;
    rp_cmd_rows_t          rows_d;

    ok = !failed_i;
    status = failed_i ? ST_INVALID : ST_OK;
    // walks take the tile's own limbs, which on one tile are all of them
    span = geom_a_i.own_span;
    drop_count = rp_drop_count(desc_i.byte3.drop);
    index_a = desc_i.sel_a - 2'd1;
    index_b = desc_i.sel_b - 2'd1;
    index_d = desc_i.sel_d - 2'd1;

    // rows of each operand
    rows_a = kind_i.select_a ? rows(ok, geom_a_i.offset[index_a], geom_a_i.offset[desc_i.sel_a]) :
        rows(ok, geom_a_i.offset[0], geom_a_i.offset[geom_a_i.meta.polys]);
    rows_b = kind_i.select_b ? rows(ok, geom_b_i.offset[index_b], geom_b_i.offset[desc_i.sel_b]) :
        rows(ok, geom_b_i.offset[0], geom_b_i.offset[geom_b_i.meta.polys]);
    if (desc_i.create) begin
      rows_d = rows(ok, geom_create_i.offset[0], geom_create_i.offset[count_i]);
    end else if (kind_i.select_d) begin
      rows_d = rows(ok, geom_d_i.offset[index_d], geom_d_i.offset[desc_i.sel_d]);
    end else begin
      rows_d = rows(ok, geom_d_i.offset[0], geom_d_i.offset[count_i]);
    end

    own_a = RP_ROW_W'(kind_i.select_a ? geom_a_i.own_offset[index_a] : geom_a_i.own_offset[0]);
    own_b = RP_ROW_W'(kind_i.select_b ? geom_b_i.own_offset[index_b] : geom_b_i.own_offset[0]);
    if (desc_i.create) begin
      own_d = RP_ROW_W'(geom_create_i.own_offset[0]);
    end else if (kind_i.select_d) begin
      own_d = RP_ROW_W'(geom_d_i.own_offset[index_d]);
    end else begin
      own_d = RP_ROW_W'(geom_d_i.own_offset[0]);
    end
    dropped = '0;

    fp                      = '0;
    link                    = '0;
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

    rec.opcode              = desc_i.opcode;
    rec.dst                 = {2'b00, desc_i.dst[RP_HANDLE_W-1:0]};
    rec.status              = status;
    rec.detail              = reason_i;
    rec.runs                = (status == ST_OK);
    rec.poison_handle       = desc_i.dst[RP_HANDLE_W-1:0];

    job.unit                = UNIT_NONE;
    job.op                  = LOP_ADD;
    job.set                 = geom_a_i.meta.set;
    job.log_n               = geom_a_i.log_n;
    job.addr                = desc_i.addr;
    job.addr_high_inc       = addr_high_i[HIGH_W-1:0];
    job.polys               = geom_a_i.meta.polys;
    job.drop                = RP_CMD_LEVEL_W'(1);
    job.limbs               = RP_CMD_LEVEL_W'(geom_a_i.own_limbs);
    job.level               = geom_a_i.own_q;
    job.first_prime         = geom_a_i.first_prime;
    job.q_count             = RP_CMD_LEVEL_W'(geom_a_i.q_count);
    job.p_count             = RP_CMD_LEVEL_W'(geom_a_i.p_count);
    job.a_count             = RP_CMD_LEVEL_W'(geom_a_i.a_count);
    job.ext_prime           = RP_CMD_LEVEL_W'(geom_a_i.ext_prime);
    job.row_step            = RP_ROW_W'(1) << geom_a_i.log_rows;

    invalid_poison.valid    = kind_i.has_destination && geom_d_i.resident;
    invalid_poison.handle   = desc_i.dst[RP_HANDLE_W-1:0];
    invalid_poison.set_mask = poly_mask(geom_d_i.meta.polys);

    if (kind_i.fence) begin
      fp.fence = 1'b1;
    end

    if (kind_i.basis) begin
      fp.basis            = 1'b1;
      fp.sets[desc_i.set] = 1'b1;
      job.unit            = UNIT_CSR;
      job.set             = desc_i.set;
      job.polys           = 2'd1;
      job.limbs           = RP_CMD_LEVEL_W'(1);
    end

    if (kind_i.load) begin
      fp.sets[desc_i.set] = 1'b1;
      fp.write_d          = href(1'b1, desc_i.dst);
      fp.rows_write       = rows(ok, geom_load_i.offset[0], geom_load_i.offset[desc_i.polys]);
      fp.mem_read         = ok;
      bytes_shift         = 5'(geom_load_i.log_n) + 5'(LOG_WORD);

      job.unit            = UNIT_DMA_CT;
      job.write           = 1'b0;
      job.set             = desc_i.set;
      job.log_n           = geom_load_i.log_n;
      job.polys           = desc_i.polys;
      job.limbs           = RP_CMD_LEVEL_W'(geom_load_i.own_limbs);
      job.row_step        = RP_ROW_W'(1) << geom_load_i.log_rows;
      job.origin[OPD_A]   = desc_i.dst_row;
      job.stride[OPD_A]   = RP_ROW_W'(geom_load_i.own_span);

      rec.poison_mask     = poly_mask(desc_i.polys);
      rec.clear_on_ok     = 1'b1;
      rec.poison_on_error = 1'b1;

      meta_write          = 1'b1;
      meta.set            = desc_i.set;
      meta.level          = desc_i.level;
      meta.ext            = rp_ext_e'({desc_i.ext_high, desc_i.p_present});
      meta.eval           = desc_i.eval;
      meta.polys          = desc_i.polys;
      meta.base           = desc_i.dst_row;
    end

    if (kind_i.store) begin
      fp.sets = fp.sets | set_of(geom_a_i.resident, geom_a_i.meta.set);
      fp.read_a = href(1'b1, desc_i.src_a);
      fp.rows_a = rows(ok, geom_a_i.offset[0], geom_a_i.offset[geom_a_i.meta.polys]);
      fp.mem_write = ok;
      bytes_shift = 5'(geom_a_i.log_n) + 5'(LOG_WORD);

      job.unit = UNIT_DMA_CT;
      job.write = 1'b1;
      job.origin[OPD_A] = geom_a_i.meta.base;
      job.stride[OPD_A] = RP_ROW_W'(span);

      check_a = poly_mask(geom_a_i.meta.polys);
    end

    if (kind_i.transform) begin
      fp.transform = ok;
      fp.sets = fp.sets | set_of(geom_a_i.resident, geom_a_i.meta.set);
      if (!kind_i.in_place && !desc_i.create) begin
        fp.sets = fp.sets | set_of(geom_d_i.resident, geom_d_i.meta.set);
      end
      fp.read_a  = href(1'b1, desc_i.src_a);
      fp.write_d = href(1'b1, desc_i.dst);
      fp.rows_a  = rows(ok, geom_a_i.offset[0], geom_a_i.offset[geom_a_i.meta.polys]);
      if (kind_i.in_place) begin
        fp.rows_write = fp.rows_a;
      end else if (desc_i.create) begin
        fp.rows_write =
            rows(ok, geom_create_i.offset[0], geom_create_i.offset[geom_a_i.meta.polys]);
      end else begin
        fp.rows_write = rows(ok, geom_d_i.offset[0], geom_d_i.offset[geom_d_i.meta.polys]);
      end

      job.unit = UNIT_LANE;
      job.op = kind_i.forward ? LOP_NTT : LOP_INTT;
      job.origin[OPD_A] = geom_a_i.meta.base;
      job.stride[OPD_A] = RP_ROW_W'(span);
      job.origin[OPD_D] = kind_i.in_place ? geom_a_i.meta.base :
                          (desc_i.create ? desc_i.dst_row : geom_d_i.meta.base);
      job.stride[OPD_D] = RP_ROW_W'(span);

      rec.poison_mask = poly_mask(geom_a_i.meta.polys);
      rec.clear_on_ok = 1'b1;
      rec.poison_on_error = 1'b1;

      meta_write = 1'b1;
      if (kind_i.in_place) begin
        meta = geom_a_i.meta;
      end else if (desc_i.create) begin
        meta      = geom_a_i.meta;
        meta.base = desc_i.dst_row;
      end else begin
        meta = geom_d_i.meta;
      end
      meta.eval = kind_i.forward;

      check_a   = poly_mask(geom_a_i.meta.polys);
    end

    if (kind_i.elementwise) begin
      fp.sets = fp.sets | set_of(geom_a_i.resident, geom_a_i.meta.set);
      fp.sets = fp.sets | set_of(geom_b_i.resident, geom_b_i.meta.set);
      if (!desc_i.create) begin
        fp.sets = fp.sets | set_of(geom_d_i.resident, geom_d_i.meta.set);
      end
      fp.read_a           = href(1'b1, desc_i.src_a);
      fp.read_b           = href(1'b1, desc_i.src_b);
      fp.write_d          = href(1'b1, desc_i.dst);
      fp.rows_a           = rows_a;
      fp.rows_b           = rows_b;
      fp.rows_write       = rows_d;

      job.unit            = UNIT_LANE;
      job.op              = rp_lane_op_e'(4'(desc_i.opcode - OP_ADD));
      job.polys           = count_i;
      job.origin[OPD_A]   = own_a;
      job.stride[OPD_A]   = kind_i.select_a ? '0 : RP_ROW_W'(span);
      job.origin[OPD_B]   = own_b;
      job.stride[OPD_B]   = kind_i.select_b ? '0 : RP_ROW_W'(span);
      job.origin[OPD_D]   = own_d;
      job.stride[OPD_D]   = kind_i.select_d ? '0 : RP_ROW_W'(span);
      job.origin[OPD_C]   = own_d;
      job.stride[OPD_C]   = kind_i.select_d ? '0 : RP_ROW_W'(span);
      job.use_b           = 1'b1;
      job.use_c           = kind_i.mac;

      rec.poison_mask     = kind_i.select_d ? poly_bit(desc_i.sel_d) : poly_mask(count_i);
      rec.clear_on_ok     = 1'b1;
      rec.poison_on_error = 1'b1;

      meta_write          = desc_i.create;
      meta                = geom_a_i.meta;
      meta.polys          = count_i;
      meta.base           = desc_i.dst_row;

      check_a             = kind_i.select_a ? poly_bit(desc_i.sel_a) : poly_mask(geom_a_i.meta.polys);
      check_b             = kind_i.select_b ? poly_bit(desc_i.sel_b) : poly_mask(geom_b_i.meta.polys);
      check_d             = kind_i.mac ? rec.poison_mask : '0;
    end

    if (kind_i.keyswitch) begin
      fp.sets = fp.sets | set_of(geom_a_i.resident, geom_a_i.meta.set);
      fp.read_a = href(1'b1, desc_i.src_a);
      fp.write_d = href(1'b1, desc_i.dst);
      fp.write_s = href(1'b1, desc_i.scratch);
      fp.rows_a = rows(ok, geom_a_i.offset[0], geom_a_i.offset[geom_a_i.meta.polys]);
      fp.rows_write = rows(ok, geom_ksw_dst_i.offset[0], geom_ksw_dst_i.offset[2]);
      fp.rows_scratch = rows(ok, geom_ksw_scratch_i.offset[0], geom_ksw_scratch_i.offset[1]);

      job.unit = UNIT_BCONV;
      job.prog = PROG_KSW;
      job.eval = geom_a_i.meta.eval;
      job.log_rows = geom_a_i.log_rows;
      job.origin[OPD_A] = geom_a_i.meta.base;
      job.stride[OPD_A] = RP_ROW_W'(span);
      job.origin[OPD_B] = desc_i.scratch_row;
      job.origin[OPD_D] = desc_i.dst_row;
      job.stride[OPD_D] = RP_ROW_W'(geom_ksw_dst_i.span);
      job.automorphism = desc_i.opcode == OP_AUTO;
      job.auto_k = desc_i.auto_k[16:0];
      job.dnum = desc_i.dnum;
      job.group = desc_i.group;
      job.window = desc_i.window;
      job.tprimes = desc_i.byte3.tprimes;
    end

    // ksw, auto and hrot: two polynomials of dst at the level of src_a
    if (kind_i.keyswitch || kind_i.hrot) begin
      rec.poison_mask = 3'b011;
      rec.clear_on_ok = 1'b1;
      rec.poison_on_error = 1'b1;

      meta_write = 1'b1;
      meta = geom_a_i.meta;
      meta.polys = 2'd2;
      meta.ext = EXT_NONE;
      meta.base = desc_i.dst_row;

      check_a = poly_mask(geom_a_i.meta.polys);
      drop = 1'b1;
    end

    if (kind_i.convert) begin
      fp.sets = fp.sets | set_of(geom_a_i.resident, geom_a_i.meta.set);
      fp.read_a = href(1'b1, desc_i.src_a);
      fp.write_d = href(1'b1, desc_i.dst);
      fp.write_s = href(scratch_used_i, desc_i.scratch);
      fp.rows_a = rows(ok, geom_a_i.offset[0], geom_a_i.offset[geom_a_i.meta.polys]);
      fp.rows_write =
          rows(ok, geom_convert_i.offset[0], geom_convert_i.offset[geom_a_i.meta.polys]);
      fp.rows_scratch = rows(ok && scratch_used_i, geom_scratch_i.offset[0],
                             geom_scratch_i.offset[geom_a_i.meta.polys]);

      job.unit = UNIT_BCONV;
      if (kind_i.integer_form) begin
        job.prog = kind_i.modup ? PROG_IMODUP : PROG_ITQSCALE;
      end else begin
        job.prog = kind_i.modup ? PROG_MODUP :
            (kind_i.moddown ? PROG_MODDOWN : (kind_i.rescale ? PROG_RESCALE : PROG_TQSCALE));
      end
      // programs take the level of the handle, walks its own Q limbs
      job.level = geom_a_i.meta.level;
      job.eval = geom_a_i.meta.eval;
      job.lift_e = (kind_i.modup && kind_i.integer_form) ? desc_i.lift_e[5:0] : '0;
      job.drop = kind_i.rescale ? rp_drop_count(desc_i.byte3.drop) : RP_CMD_LEVEL_W'(1);
      job.log_rows = geom_a_i.log_rows;
      job.origin[OPD_A] = geom_a_i.meta.base;
      job.stride[OPD_A] = RP_ROW_W'(span);
      job.origin[OPD_B] = desc_i.scratch_row;
      job.stride[OPD_B] = RP_ROW_W'(geom_scratch_i.own_span);
      job.origin[OPD_D] = desc_i.dst_row;
      job.stride[OPD_D] = RP_ROW_W'(geom_convert_i.own_span);

      // A partitioned rescale opens a link context with one exchange per
      // dropped prime, and receives those of the primes of other tiles.
      if (kind_i.rescale && geom_a_i.part) begin
        job.part        = 1'b1;
        job.own_first   = geom_a_i.first_prime;
        job.own_count   = geom_a_i.own_count;
        job.share_level = RP_CMD_LEVEL_W'(geom_a_i.limbs);
        job.receive_row = RP_ROW_W'(geom_scratch_i.own_offset[geom_a_i.meta.polys]);
        link.opens      = ok;
        link.xchgs      = (RP_XCHG_W + 1)'(drop_count);
        link.base_row   = job.receive_row;
        link.xchg_rows  = RP_ROW_W'(geom_a_i.meta.polys) << geom_a_i.log_rows;
        for (int exchange = 0; exchange < RP_XCHG; exchange++) begin
          dropped = geom_a_i.meta.level - 8'(exchange + 1);
          link.expect_mask[exchange] = (8'(exchange) < drop_count) &&
                                    !((dropped >= geom_a_i.first_prime) &&
                                      (dropped - geom_a_i.first_prime < geom_a_i.own_count));
        end
      end

      rec.poison_mask = poly_mask(geom_a_i.meta.polys);
      rec.clear_on_ok = 1'b1;
      rec.poison_on_error = 1'b1;

      meta_write = 1'b1;
      meta = geom_a_i.meta;
      meta.level = kind_i.rescale ? geom_a_i.meta.level - rp_drop_count(desc_i.byte3.drop) :
                                    geom_a_i.meta.level;
      meta.ext = !kind_i.modup ? EXT_NONE : (kind_i.integer_form ? EXT_A : EXT_P);
      meta.base = desc_i.dst_row;

      check_a = poly_mask(geom_a_i.meta.polys);
      drop = scratch_used_i;
    end

    // hoist: r is created at issue with one poison bit, and its alpha follows
    // as the context frees
    if (kind_i.hoist) begin
      fp.sets = fp.sets | set_of(geom_a_i.resident, geom_a_i.meta.set);
      fp.read_a = href(1'b1, desc_i.src_a);
      fp.write_d = href(1'b1, desc_i.dst);
      fp.write_s = href(scratch_used_i, desc_i.scratch);
      fp.rows_a = rows(ok, geom_a_i.offset[0], geom_a_i.offset[geom_a_i.meta.polys]);
      fp.rows_write = rows(ok, hoist_region_i.first, hoist_region_i.last);
      fp.rows_scratch = rows(ok && scratch_used_i, geom_ksw_scratch_i.offset[0], geom_ksw_scratch_i.offset[1]);

      job.unit = UNIT_BCONV;
      job.prog = PROG_KSW;
      job.hoist = 1'b1;
      job.eval = geom_a_i.meta.eval;
      job.log_rows = geom_a_i.log_rows;
      job.origin[OPD_A] = geom_a_i.meta.base;
      job.stride[OPD_A] = RP_ROW_W'(span);
      job.origin[OPD_B] = desc_i.scratch_row;
      job.origin[OPD_D] = desc_i.dst_row;
      job.stride[OPD_D] = raised_span_i;
      job.dnum = desc_i.dnum;

      rec.poison_mask = 3'b001;
      rec.clear_on_ok = 1'b1;
      rec.poison_on_error = 1'b1;
      rec.raises = ok;

      meta_write = 1'b1;
      meta.set = geom_a_i.meta.set;
      meta.level = geom_a_i.meta.level;
      meta.ext = EXT_P;
      meta.eval = 1'b1;
      meta.polys = 2'd1;
      meta.base = desc_i.dst_row;
      meta.raised = 1'b1;
      meta.dnum = desc_i.dnum;

      check_a = poly_mask(geom_a_i.meta.polys);
      drop = scratch_used_i;
    end

    // hrot: reads r, whose alpha is taken at issue
    if (kind_i.hrot) begin
      fp.sets = fp.sets | set_of(geom_a_i.resident, geom_a_i.meta.set);
      fp.read_a = href(1'b1, desc_i.src_a);
      fp.read_b = href(1'b1, desc_i.src_b);
      fp.write_d = href(1'b1, desc_i.dst);
      fp.write_s = href(1'b1, desc_i.scratch);
      fp.rows_a = rows(ok, geom_a_i.offset[0], geom_a_i.offset[geom_a_i.meta.polys]);
      fp.rows_b = rows(ok, hrot_region_i.first, hrot_region_i.last);
      fp.rows_write = rows(ok, geom_ksw_dst_i.offset[0], geom_ksw_dst_i.offset[2]);
      fp.rows_scratch = rows(ok, geom_ksw_scratch_i.offset[0], geom_ksw_scratch_i.offset[1]);

      job.unit = UNIT_BCONV;
      job.prog = PROG_KSW;
      job.hrot = 1'b1;
      job.eval = geom_a_i.meta.eval;
      job.log_rows = geom_a_i.log_rows;
      job.origin[OPD_A] = geom_a_i.meta.base;
      job.stride[OPD_A] = RP_ROW_W'(span);
      job.origin[OPD_B] = desc_i.scratch_row;
      job.origin[OPD_C] = geom_b_i.meta.base;
      job.stride[OPD_C] = raised_span_i;
      job.origin[OPD_D] = desc_i.dst_row;
      job.stride[OPD_D] = RP_ROW_W'(geom_ksw_dst_i.span);
      job.auto_k = desc_i.auto_k[16:0];
      job.dnum = geom_b_i.meta.dnum;
      job.group = desc_i.group;
      job.window = desc_i.window;

      check_b = 3'b001;
    end

    // a tile that holds no limb of the handle walks nothing
    has_job = ok && (job.unit != UNIT_NONE) &&
              !((job.unit inside {UNIT_DMA_CT, UNIT_LANE}) && (job.limbs == '0));
  end

  assign status_o = status;
  assign fp_o = fp;
  assign job_o = job;
  assign link_o = link;
  assign has_job_o = has_job;
  assign rec_o = rec;
  assign meta_write_o = meta_write;
  assign meta_o = meta;
  assign check_a_o = check_a;
  assign check_b_o = check_b;
  assign check_d_o = check_d;
  assign drop_o = drop;
  assign invalid_poison_o = invalid_poison;
  assign bytes_shift_o = bytes_shift;

endmodule
