// =============================================================================
// rp_cmd_ksw.sv : key-switching, hoist and hrot program sequencer
// =============================================================================

module rp_cmd_ksw
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  rp_cmd_job_t                   job_i,
    output logic                          busy_o,
    output rp_mrd_req_t                   rec_rd_req_o,
    input  rp_mrd_rsp_t                   rec_rd_rsp_i,
    input  logic           [RP_UNITS-1:0] push_ready_i,
    output logic                          fire_o,
    output logic                          last_o,
    output rp_unit_e                      unit_o,
    output rp_uop_hdr_t                   hdr_o,
    output logic           [RP_EVT_W-1:0] events_o,
    output rp_lane_uop_t                  lane_o,
    output rp_bconv_uop_t                 bconv_o,
    output rp_csr_uop_t                   csr_o,
    output rp_stream_uop_t                stream_o,
    output rp_auto_uop_t                  auto_o,
    output logic                          close_o,
    output rp_err_t                       fail_o,
    output rp_invalid_e                   fail_detail_o,
    output rp_cmd_raised_t                raised_o
);

  localparam int unsigned LW = RP_CMD_LEVEL_W;
  localparam int unsigned EW = RP_EVT_W;

  // ---------------------------------------------------------------------------
  // Set-up: record and program values
  // ---------------------------------------------------------------------------

  rp_cmd_ksw_step_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the walker fields
  rp_cmd_job_t      job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  rp_cmd_ksw_par_t  par;
  logic             setup_busy;
  logic             setup_ready;
  logic             setup_fail;
  rp_err_code_e     setup_code;

  rp_cmd_ksw_setup #(
      .CFG(CFG)
  ) u_setup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .job_i        (job_i),
      .rec_rd_req_o (rec_rd_req_o),
      .rec_rd_rsp_i (rec_rd_rsp_i),
      .busy_o       (setup_busy),
      .ready_o      (setup_ready),
      .fail_o       (setup_fail),
      .fail_code_o  (setup_code),
      .fail_detail_o(fail_detail_o),
      .par_o        (par)
  );

  assign close_o      = setup_fail;
  assign fail_o.valid = setup_fail;
  assign fail_o.ctx   = job_q.ctx;
  assign fail_o.code  = setup_code;

  // hoist: alpha for the raised handle once the record has passed
  assign raised_o.valid = setup_ready && job_q.hoist;
  assign raised_o.ctx   = job_q.ctx;
  assign raised_o.alpha = par.alpha;

  // ---------------------------------------------------------------------------
  // Loop registers
  // ---------------------------------------------------------------------------

  rp_cmd_ksw_loop_t  loop;
  logic              loop_last;
  logic              member_last;
  logic              copy_last;
  logic              raise_last;
  logic              position_last;
  logic              positions_done;
  logic              group_last;
  logic              moddown_here;
  logic              own_copied;
  logic     [LW-1:0] group_size;
  logic     [EW-1:0] key_count;
  rp_unit_e          unit;
  logic              emitting;
  logic              fire;
  logic              advance;
  logic              done;

  rp_cmd_ksw_loop u_loop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .step_i          (state_q),
      .fire_i          (fire),
      .advance_i       (advance),
      .unit_i          (unit),
      .job_i           (job_q),
      .par_i           (par),
      .loop_o          (loop),
      .loop_last_o     (loop_last),
      .member_last_o   (member_last),
      .copy_last_o     (copy_last),
      .raise_last_o    (raise_last),
      .position_last_o (position_last),
      .positions_done_o(positions_done),
      .group_last_o    (group_last),
      .moddown_here_o  (moddown_here),
      .own_copied_o    (own_copied),
      .group_size_o    (group_size),
      .key_count_o     (key_count)
  );

  // key groups of a decomposed key
  rp_cmd_klss_loop_t klss;
  logic              rntt_last;
  logic              t_last;
  logic              group_zero;
  logic              klss_positions_done;
  logic              block_last_p;
  logic              block_final;

  rp_cmd_ksw_klss u_klss (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .step_i          (state_q),
      .fire_i          (fire),
      .job_i           (job_q),
      .par_i           (par),
      .loop_i          (loop),
      .klss_o          (klss),
      .rntt_last_o     (rntt_last),
      .t_last_o        (t_last),
      .group_zero_o    (group_zero),
      .positions_done_o(klss_positions_done),
      .block_last_p_o  (block_last_p),
      .block_final_o   (block_final)
  );

  // ---------------------------------------------------------------------------
  // Unit of the step
  // ---------------------------------------------------------------------------

  always_comb begin
    unique case (state_q)
      KSW_KEY: unit = UNIT_DMA_KEY;
      KSW_PRNG: unit = UNIT_PRNG;
      KSW_AUTO, KSW_RING: unit = UNIT_AUTO;
      KSW_CSR, KSW_GCSR: unit = UNIT_CSR;
      KSW_DNOP, KSW_DIGIT, KSW_KNOP, KSW_PNOP, KSW_IP, KSW_EXT, KSW_PAIR, KSW_GNOP, KSW_GEXT: unit = UNIT_BCONV;
      KSW_AUTO_NTT, KSW_INTT, KSW_COPY, KSW_LIMB, KSW_RAISE, KSW_ZINTT, KSW_FIX, KSW_FUSED, KSW_OUT,
      KSW_RNTT, KSW_TINTT, KSW_ENTT:
      unit = UNIT_LANE;
      default: unit = UNIT_NONE;
    endcase
    // the own limbs of an evaluation input were copied with the digits
    if (own_copied) unit = UNIT_NONE;
    emitting = (unit != UNIT_NONE);
  end

  // Unit values past UNIT_NONE read a ready of 0, so the index stays in range.
  logic [RP_CMD_UNIT_SLOTS-1:0] ready_slots;

  assign ready_slots = RP_CMD_UNIT_SLOTS'(push_ready_i);

  assign fire    = emitting && ready_slots[unit];
  assign advance = fire || own_copied;
  assign done = (fire && state_q == KSW_RAISE && raise_last && member_last) ||
                (fire && loop_last && (((state_q == KSW_FUSED) && !par.out) || (state_q == KSW_OUT)));

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  // first step of a limb position: ksw the transforms of its raised limbs,
  // hrot the permutations into the ring, or with k = 1 the key waits
  rp_cmd_ksw_step_e position_step;
  rp_cmd_ksw_step_e stream_next;  // after the key streams
  rp_cmd_ksw_step_e sums_step;  // decomposed key: after the last block
  rp_cmd_ksw_step_e block_next;  // decomposed key: after a block that is not the last

  always_comb begin
    if (!job_q.hrot) begin
      position_step = KSW_LIMB;
    end else begin
      position_step = par.ring ? KSW_RING : KSW_KNOP;
    end
    if (job_q.automorphism || par.others) begin
      stream_next = job_q.eval ? KSW_AUTO : KSW_AUTO_NTT;
    end else begin
      stream_next = (job_q.eval && !job_q.hrot) ? KSW_INTT : KSW_GROUP;
    end
    sums_step  = par.eval_flow ? KSW_ENTT : KSW_FUSED;
    block_next = klss_positions_done ? KSW_TINTT : KSW_KNOP;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= KSW_IDLE;
    end else begin
      unique case (state_q)
        KSW_IDLE: begin
          if (start_i) state_q <= KSW_SETUP;
        end
        KSW_SETUP: begin
          if (setup_ready) begin
            state_q <= job_q.hoist ? KSW_GROUP : KSW_KEY;
          end else if (!setup_busy) begin
            state_q <= KSW_IDLE;
          end
        end
        // a decomposed key streams both halves in one stream
        KSW_KEY: begin
          if (fire) state_q <= par.klss ? stream_next : KSW_PRNG;
        end
        KSW_PRNG: begin
          if (fire) state_q <= stream_next;
        end
        KSW_AUTO_NTT: begin
          if (fire) state_q <= KSW_AUTO;
        end
        KSW_AUTO: begin
          if (fire) begin
            if (loop_last) begin
              state_q <= job_q.hrot ? KSW_GROUP : KSW_INTT;
            end else begin
              state_q <= job_q.eval ? KSW_AUTO : KSW_AUTO_NTT;
            end
          end
        end
        KSW_INTT: begin
          if (fire && loop_last) state_q <= job_q.hoist ? KSW_CSR : KSW_GROUP;
        end
        KSW_GROUP: begin
          if (job_q.hrot) begin
            state_q <= position_step;
          end else if (job_q.hoist && job_q.eval) begin
            state_q <= KSW_COPY;
          end else begin
            state_q <= KSW_CSR;
          end
        end
        KSW_CSR: begin
          if (fire) state_q <= KSW_DNOP;
        end
        KSW_DNOP: begin
          if (fire) state_q <= KSW_DIGIT;
        end
        KSW_DIGIT: begin
          if (fire) begin
            if (!member_last) begin
              state_q <= KSW_CSR;
            end else if (job_q.hoist) begin
              state_q <= KSW_RAISE;
            end else if (par.klss) begin
              state_q <= KSW_RNTT;
            end else begin
              state_q <= par.eval_flow ? KSW_COPY : KSW_LIMB;
            end
          end
        end
        KSW_COPY: begin
          if (fire && copy_last) state_q <= job_q.hoist ? KSW_INTT : KSW_LIMB;
        end
        KSW_LIMB: begin
          if (advance && member_last) state_q <= KSW_KNOP;
        end
        KSW_RAISE: begin
          if (done) state_q <= start_i ? KSW_SETUP : KSW_IDLE;
        end
        KSW_RING: begin
          if (fire && member_last) state_q <= KSW_KNOP;
        end
        KSW_KNOP: begin
          if (fire) state_q <= par.klss ? KSW_PAIR : KSW_PNOP;
        end
        KSW_PNOP: begin
          if (fire) state_q <= KSW_IP;
        end
        KSW_IP: begin
          if (fire) begin
            if (moddown_here) begin
              state_q <= KSW_ZINTT;
            end else if (!position_last) begin
              state_q <= position_step;
            end else begin
              state_q <= group_last ? KSW_FIX : KSW_GROUP;
            end
          end
        end
        KSW_ZINTT: begin
          if (fire && loop_last) state_q <= KSW_EXT;
        end
        KSW_EXT: begin
          if (fire && loop_last) begin
            if (par.klss) begin
              state_q <= block_next;
            end else begin
              state_q <= !positions_done ? position_step : KSW_FIX;
            end
          end
        end

        // Decomposed key: the positions of key group i, then the conversion
        // block of group i - 1; the last group's block follows the one before.
        KSW_RNTT: begin
          if (fire && rntt_last) state_q <= KSW_KNOP;
        end
        KSW_PAIR: begin
          if (fire) begin
            if (!t_last) begin
              state_q <= group_zero ? KSW_RNTT : KSW_KNOP;
            end else begin
              state_q <= group_zero ? KSW_KNOP : KSW_TINTT;
            end
          end
        end
        KSW_TINTT: begin
          if (fire && loop_last) state_q <= KSW_GCSR;
        end
        KSW_GCSR: begin
          if (fire) state_q <= KSW_GNOP;
        end
        KSW_GNOP: begin
          if (fire) state_q <= KSW_GEXT;
        end
        KSW_GEXT: begin
          if (fire && loop_last) begin
            if (block_last_p) begin
              state_q <= KSW_EXT;
            end else if (block_final) begin
              state_q <= sums_step;
            end else begin
              state_q <= block_next;
            end
          end
        end
        KSW_ENTT: begin
          if (fire && loop_last) state_q <= KSW_FIX;
        end
        KSW_FIX: begin
          if (fire && loop_last) state_q <= KSW_FUSED;
        end
        KSW_FUSED: begin
          // the next key switch may start with the last micro-operation
          if (done) begin
            state_q <= start_i ? KSW_SETUP : KSW_IDLE;
          end else if (fire && loop_last) begin
            state_q <= KSW_OUT;
          end
        end
        KSW_OUT: begin
          if (done) state_q <= start_i ? KSW_SETUP : KSW_IDLE;
        end
        default: state_q <= KSW_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q <= job_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-operation
  // ---------------------------------------------------------------------------

  rp_cmd_ksw_uop u_uop (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .unit_i  (unit),
      .fire_i  (fire),
      .job_i   (job_q),
      .par_i   (par),
      .loop_i  (loop),
      .klss_i  (klss),
      .hdr_o   (hdr_o),
      .lane_o  (lane_o),
      .bconv_o (bconv_o),
      .csr_o   (csr_o),
      .stream_o(stream_o),
      .auto_o  (auto_o)
  );

  assign busy_o   = (state_q != KSW_IDLE);
  assign fire_o   = fire;
  assign last_o   = done;
  assign unit_o   = unit;
  assign events_o = (unit == UNIT_DMA_KEY || unit == UNIT_PRNG) ? par.events : EW'(1);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (state_q == KSW_IDLE || done));
  ksw_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (job_i.prog == PROG_KSW && job_i.level != '0 && job_i.p_count != '0 &&
                 job_i.polys != '0));
  group_fits_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == KSW_IP) |-> (group_size != '0 && 9'(group_size) <= 9'(job_q.window) &&
                             9'(loop.slot) < 9'(job_q.window)));
  digits_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == KSW_DIGIT) |-> (!job_q.hrot && loop.digit_size != '0));
  setup_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(setup_ready && setup_fail));
  ready_in_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_ready |-> (state_q == KSW_SETUP));
  stream_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && (unit == UNIT_DMA_KEY || unit == UNIT_PRNG)) |->
      (par.events != '0 && hdr_o.wait_unit == UNIT_NONE));
  all_events_waited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done |-> (key_count == (job_q.hoist ? '0 : par.events)));
  hoist_raises_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && job_q.hoist) |->
      (unit inside {UNIT_LANE, UNIT_CSR, UNIT_BCONV} &&
       (unit != UNIT_BCONV || bconv_o.op inside {BOP_NOP, BOP_DIGIT}) &&
       (unit != UNIT_LANE || lane_o.op inside {LOP_NTT, LOP_INTT, LOP_COPY})));
  hrot_reads_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && job_q.hrot) |->
      (unit != UNIT_CSR && (unit != UNIT_BCONV || bconv_o.op inside {BOP_NOP, BOP_IP, BOP_EXT_PQ}) &&
       (unit != UNIT_AUTO || par.ring) && (unit != UNIT_LANE || lane_o.op != LOP_COPY)));
  raised_after_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    raised_o.valid |-> (state_q == KSW_SETUP && par.alpha != '0));
  ring_waits_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == KSW_RING) |->
      (loop.ring_reused ? (hdr_o.wait_unit == UNIT_BCONV && hdr_o.wait_count == loop.ring_reader) :
                          hdr_o.wait_unit == UNIT_NONE));
  // decomposed key
  klss_one_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && par.klss) |->
      (unit != UNIT_PRNG && !(unit == UNIT_BCONV && bconv_o.op == BOP_DIGIT) &&
       !(unit == UNIT_LANE && lane_o.op == LOP_COPY)));
  klss_pairs_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && unit == UNIT_BCONV && bconv_o.op == BOP_IP) |->
      (par.klss ? (bconv_o.pair && !bconv_o.partial && 8'(bconv_o.count) == 8'(par.digits) &&
                   bconv_o.window == 8'(job_q.window << 1) && bconv_o.aux_row == bconv_o.aux2_row) :
                  !bconv_o.pair));
  hybrid_no_extension :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && !par.klss) |-> !(unit == UNIT_BCONV && bconv_o.op == BOP_EXT));
  klss_stream_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && par.klss && unit == UNIT_DMA_KEY) |->
      (stream_o.digits == 7'(par.digits << 1) && stream_o.group == stream_o.digits &&
       stream_o.window == 8'(job_q.window << 1) && stream_o.level == 7'(par.stream_level) &&
       stream_o.p_count == 7'(par.stream_p) && stream_o.window_row == par.row_w));
  klss_sums_after_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (par.klss && state_q inside {KSW_ENTT, KSW_FIX, KSW_FUSED, KSW_OUT}) |-> klss_positions_done);
  ip_reads_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == KSW_IP && par.ring) |->
      (hdr_o.wait_unit == UNIT_AUTO && hdr_o.wait_count == loop.auto_count &&
       bconv_o.src_step == par.limb_rows));
`endif

endmodule
