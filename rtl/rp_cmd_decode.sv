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
    input  logic                 [    RP_PSEQ_W-1:0]                  desc_seq_i,
    input  logic                 [             15:0]                  desc_tag_i,
    output logic                                                      desc_ready_o,
    input  rp_pkg::rp_set_info_t [     CFG.sets-1:0]                  set_info_i,
    output logic                                                      read_o,
    output logic                 [              2:0][RP_HANDLE_W-1:0] read_handle_o,
    input  rp_cmd_meta_t         [              2:0]                  read_meta_i,
    input  logic                 [   RP_HANDLES-1:0]                  valid_i,
    input  logic                 [   RP_HANDLES-1:0][            2:0] poison_i,
    input  logic                 [   RP_HANDLES-1:0][RP_CMD_LEVEL_W-1:0] alpha_i,
    output logic                                                      cand_valid_o,
    output rp_cmd_issue_t                                             cand_o,
    input  logic                                                      src_pending_i,
    input  logic                                                      issue_i
);

  localparam int unsigned LOG_WORD = rp_clog2(CFG.word_bits / 8);
  localparam int unsigned BYTES_W = RP_CMD_COUNT_W + CFG.log_n_max + LOG_WORD;
  localparam int unsigned HIGH_W = RP_ADDR_W - RP_CMD_IMAGE_W;

  // operand slots of the handle reads
  localparam int unsigned SLOT_A = 0;
  localparam int unsigned SLOT_B = 1;
  localparam int unsigned SLOT_D = 2;

  // ---------------------------------------------------------------------------
  // Candidate and handle reads
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */  // descriptor words in part
  rp_desc_t       desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           held_q;
  logic     [2:0] age_q;
  logic     [RP_PSEQ_W-1:0] seq_q;
  logic     [15:0] tag_q;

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
      seq_q  <= desc_seq_i;
      tag_q  <= desc_tag_i;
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
    kind.integer_form <= desc_q.int_form;
    kind.fence <= desc_q.opcode == OP_FENCE;
    kind.hoist <= desc_q.opcode == OP_HOIST;
    kind.hrot <= desc_q.opcode == OP_HROT;
    kind.defined <= ((desc_q.opcode >= OP_BASIS) && (desc_q.opcode <= OP_FENCE)) ||
                    (desc_q.opcode inside {OP_HOIST, OP_HROT});
    kind.has_destination <= desc_q.opcode inside {OP_LOAD, OP_NTT, OP_INTT, OP_ADD, OP_SUB, OP_MUL,
                                             OP_MAC, OP_KSW, OP_AUTO, OP_RESCALE, OP_TQSCALE,
                                             OP_MODUP, OP_MODDOWN, OP_HOIST, OP_HROT};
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
  rp_cmd_rows_t                       hoist_region_q;
  rp_cmd_rows_t                       hrot_region_q;
  logic         [        RP_ROW_W-1:0] raised_span_q;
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
      .hoist_region_o    (hoist_region_q),
      .hrot_region_o     (hrot_region_q),
      .raised_span_o     (raised_span_q),
      .set_valid_o       (set_valid_q),
      .t_o               (t_a_q),
      .mem_bytes_o       (mem_bytes_q),
      .addr_high_o       (addr_high)
  );


  assign count = !kind.select_a ? geom_a_q.meta.polys : (!kind.select_b ? geom_b_q.meta.polys : 2'd1);

  // Modup and hoist in the coefficient domain take no scratch rows. One whose
  // source is not resident claims no scratch, because it retires INVALID and
  // its source's domain is unknown.
  logic scratch_used;

  assign scratch_used = !((kind.modup || kind.hoist) && !(geom_a_q.resident && geom_a_q.meta.eval));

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
      .hoist_region_i(hoist_region_q),
      .hrot_region_i (hrot_region_q),
      .failed_o      (failed),
      .reason_o      (reason)
  );


  // Footprint, job, record and table update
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


  rp_cmd_compose #(
      .CFG(CFG)
  ) u_compose (
      .desc_i            (desc_q),
      .kind_i            (kind),
      .count_i           (count),
      .scratch_used_i    (scratch_used),
      .failed_i          (failed),
      .reason_i          (reason),
      .geom_a_i          (geom_a_q),
      .geom_b_i          (geom_b_q),
      .geom_d_i          (geom_d_q),
      .geom_load_i       (geom_load_q),
      .geom_create_i     (geom_create_q),
      .geom_convert_i    (geom_convert_q),
      .geom_scratch_i    (geom_scratch_q),
      .geom_ksw_dst_i    (geom_ksw_dst_q),
      .geom_ksw_scratch_i(geom_ksw_scratch_q),
      .hoist_region_i    (hoist_region_q),
      .hrot_region_i     (hrot_region_q),
      .raised_span_i     (raised_span_q),
      .addr_high_i       (addr_high),
      .status_o          (status),
      .fp_o              (fp),
      .job_o             (job),
      .link_o            (link),
      .has_job_o         (has_job),
      .rec_o             (rec),
      .meta_write_o      (meta_write),
      .meta_o            (meta),
      .check_a_o         (check_a),
      .check_b_o         (check_b),
      .check_d_o         (check_d),
      .drop_o            (drop),
      .invalid_poison_o  (invalid_poison),
      .bytes_shift_o     (bytes_shift)
  );

  // ---------------------------------------------------------------------------
  // Stage B registers
  // ---------------------------------------------------------------------------

  rp_status_e                   status_q;
  rp_cmd_fp_t                   fp_q;
  rp_cmd_job_t                  job_q;
  rp_cmd_open_t                 link_q;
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
    link_q           <= link;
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
    if (job_q.hrot) begin
      cand_o.job.raised_alpha = alpha_i[desc_q.src_b[RP_HANDLE_W-1:0]];
    end
    // A command that exchanges runs skipped when it reads a poisoned
    // polynomial, so that its exchanges still end on every tile.
    cand_o.link         = link_q;
    cand_o.link.failed  = poisoned;
    cand_o.link.seq     = seq_q;
    cand_o.link.tag     = tag_q;
    cand_o.has_job      = has_job_q && (!poisoned || link_q.opens);
    cand_o.rec          = rec_q;
    cand_o.meta_handle  = desc_q.dst[RP_HANDLE_W-1:0];
    cand_o.meta         = meta_q;
    cand_o.meta_write   = meta_write_q && (status_q == ST_OK);
    cand_o.drop         = drop_q && (status_q == ST_OK);
    cand_o.drop_handle  = desc_q.scratch[RP_HANDLE_W-1:0];

    if (poisoned && !link_q.opens) begin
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
  // r's region at full width, so that a wrapped sum at N = 2^16 cannot pass
  valid_hoist_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_i && kind.hoist && status_q == ST_OK) |->
      (64'(desc_q.dst_row) + ((64'(desc_q.dnum) * (64'(meta_q.level) + 64'(job_q.p_count))) << job_q.log_rows)
       <= 64'(CFG.rows)));
  opens_only_when_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cand_valid_o && cand_o.link.opens) |-> (status_q == ST_OK && cand_o.has_job && kind.rescale));
  raised_only_by_hoist :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_i && cand_o.meta_write && cand_o.meta.raised) |-> kind.hoist);
`endif

endmodule
