// =============================================================================
// rp_cmd_retire.sv : in-order retirement and completion records
// =============================================================================

module rp_cmd_retire
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // ring fetch fields, TIME high half
    input  rp_ring_cfg_t                        ring_i,
    input  logic           [              63:0] cycle_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                rec_write_i,
    input  logic           [      RP_CTX_W-1:0] rec_ctx_i,
    input  rp_cmd_rec_t                         rec_i,
    input  logic           [        RP_CTX-1:0] complete_i,
    input  rp_err_code_e   [        RP_CTX-1:0] error_i,
    input  rp_invalid_e    [        RP_CTX-1:0] detail_i,
    input  logic           [        RP_CTX-1:0] tainted_i,
    input  logic           [        RP_CTX-1:0] settled_i,
    output rp_mwr_req_t                         cpl_wr_req_o,
    input  rp_mwr_rsp_t                         cpl_wr_rsp_i,
    output logic                                free_o,
    output logic           [      RP_CTX_W-1:0] free_ctx_o,
    output rp_cmd_poison_t                      poison_o,
    input  rp_cmd_raised_t                      raised_i,
    output rp_cmd_alpha_t                       alpha_o,
    output logic                                empty_o,
    output logic           [              31:0] retired_o,
    input  logic                                fetch_busy_i,
    input  logic                                fetch_error_i,
    input  logic           [              31:0] fetch_err_index_i,
    input  logic           [RP_CTX_COUNT_W-1:0] in_flight_i,
    input  logic                                dma_idle_i,
    output rp_cmd_status_t                      status_o
);

  typedef enum logic [1:0] {
    RETIRE_WAIT,
    RETIRE_COMPOSE,
    RETIRE_WRITE
  } retire_state_e;

  localparam int unsigned REC_W = $bits(rp_cmd_rec_t);
  localparam int unsigned PENDING_W = $clog2(RP_CMD_CPL_MAX);
  localparam int unsigned HALF_W = 16;  // low half of a split counter
  localparam int unsigned SLOTS = 1 << RP_CMD_RETIRE_W;

  // ---------------------------------------------------------------------------
  // Retirement queue
  // ---------------------------------------------------------------------------

  // Every command takes the next slot as it issues and gives it back as its
  // record is taken. The fetch window keeps at most RP_CMD_AHEAD commands
  // between fetch and retirement, so the queue never fills up.
  retire_state_e                         state_q;
  logic            [RP_CMD_RETIRE_W-1:0] head_q;
  logic            [RP_CMD_RETIRE_W-1:0] tail_q;
  logic            [  RP_CMD_RETIRE_W:0] count_q;
  logic            [          SLOTS-1:0] finished_q;
  rp_cmd_outcome_t [          SLOTS-1:0] outcome_q;
  logic            [               31:0] sequence_q;
  logic                                  advance_q;  // a record was taken last cycle
  logic            [          REC_W-1:0] rec_rdata;
  /* verilator lint_off UNUSEDSIGNAL */  // handle update, applied as the context frees
  rp_cmd_rec_t                           rec;
  /* verilator lint_on UNUSEDSIGNAL */
  rp_cmd_outcome_t                       outcome;

  // A record is written as its command issues. Its slot finishes three cycles
  // later at the earliest, and the read below is issued from then on. It is
  // repeated while the record waits in COMPOSE, because RAM read data lasts one
  // cycle only.
  rp_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(REC_W)
  ) u_records (
      .clk_i  (clk_i),
      .we_i   (rec_write_i),
      .waddr_i(tail_q),
      .wdata_i(rec_i),
      .re_i   ((state_q == RETIRE_WAIT) || (state_q == RETIRE_COMPOSE)),
      .raddr_i(head_q),
      .rdata_o(rec_rdata)
  );

  assign rec     = rp_cmd_rec_t'(rec_rdata);
  assign outcome = outcome_q[head_q];

  // ---------------------------------------------------------------------------
  // Contexts that finish
  // ---------------------------------------------------------------------------

  // A complete context whose taint is final frees a cycle after it is picked.
  // Its outcome moves to its slot and its handle update is applied at once, so
  // a command that issues after it sees the poison bits it leaves.
  logic           [RP_CMD_RETIRE_W-1:0] slot_q        [RP_CTX];
  rp_cmd_update_t                       update_q      [RP_CTX];
  logic                                 release_q;
  logic           [       RP_CTX_W-1:0] release_ctx_q;
  logic           [         RP_CTX-1:0] ready;
  logic                                 pick;
  logic           [       RP_CTX_W-1:0] pick_ctx;
  rp_cmd_update_t                       update;
  logic                                 failed;

  always_comb begin
    ready = complete_i & settled_i;
    if (release_q) begin
      ready[release_ctx_q] = 1'b0;
    end
    pick     = (ready != '0);
    pick_ctx = '0;
    for (int ctx = RP_CTX - 1; ctx >= 0; ctx--) begin
      if (ready[ctx]) begin
        pick_ctx = RP_CTX_W'(ctx);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q     <= 1'b0;
      release_ctx_q <= '0;
    end else begin
      release_q     <= pick;
      release_ctx_q <= pick_ctx;
    end
  end

  // read only for a context that issued
  always_ff @(posedge clk_i) begin
    if (rec_write_i) begin
      slot_q[rec_ctx_i]                   <= tail_q;
      update_q[rec_ctx_i].runs            <= rec_i.runs;
      update_q[rec_ctx_i].handle          <= rec_i.poison_handle;
      update_q[rec_ctx_i].mask            <= rec_i.poison_mask;
      update_q[rec_ctx_i].clear_on_ok     <= rec_i.clear_on_ok;
      update_q[rec_ctx_i].poison_on_error <= rec_i.poison_on_error;
      update_q[rec_ctx_i].raises          <= rec_i.raises;
    end
  end

  // alpha of a hoist, reported by its program once the key record has passed
  logic [RP_CMD_LEVEL_W-1:0] alpha_q[RP_CTX];

  always_ff @(posedge clk_i) begin
    for (int ctx = 0; ctx < RP_CTX; ctx++) begin
      if (rec_write_i && 32'(rec_ctx_i) == ctx) begin
        alpha_q[ctx] <= '0;
      end else if (raised_i.valid && 32'(raised_i.ctx) == ctx) begin
        alpha_q[ctx] <= raised_i.alpha;
      end
    end
  end

  always_comb begin
    update = update_q[release_ctx_q];
    failed = tainted_i[release_ctx_q] || (error_i[release_ctx_q] != ERR_NONE);
    poison_o.valid      = release_q && update.runs &&
                          (failed ? update.poison_on_error : update.clear_on_ok);
    poison_o.handle = update.handle;
    poison_o.set_mask = failed ? update.mask : '0;
    poison_o.clear_mask = failed ? '0 : update.mask;

    // on any outcome, because a failed hoist leaves r poisoned
    alpha_o.valid  = release_q && update.raises;
    alpha_o.handle = update.handle;
    alpha_o.alpha  = alpha_q[release_ctx_q];
  end

  assign free_o     = release_q;
  assign free_ctx_o = release_ctx_q;

  // ---------------------------------------------------------------------------
  // Final status and completion record
  // ---------------------------------------------------------------------------

  rp_status_e                   status;
  rp_invalid_e                  detail;
  rp_cpl_t                      cpl;
  logic        [           4:0] log_size;
  logic        [          15:0] base_low_q;
  logic        [          15:0] base_low_q2;
  logic        [RP_ADDR_W-21:0] base_high;
  logic        [RP_ADDR_W-21:0] base_high_inc;
  logic        [          16:0] addr_low;
  /* verilator lint_off UNUSEDSIGNAL */  // records are 16-byte aligned
  logic        [ RP_ADDR_W-1:0] cpl_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    status = rec.status;
    detail = rec.detail;
    if (rec.runs && outcome.tainted) begin
      status = ST_POISONED;
    end else if (rec.runs) begin
      unique case (outcome.error)
        ERR_MEM:    status = ST_MEM_ERROR;
        ERR_ECC:    status = ST_ECC_ERROR;
        ERR_POISON: status = ST_POISONED;
        ERR_LINK:   status = ST_LINK_ERROR;
        ERR_INV: begin
          // a basis table header, or a key record check with its own reason
          status = ST_INVALID;
          detail = (outcome.detail != INV_NONE) ? outcome.detail : INV_SET;
        end
        default: status = ST_OK;
      endcase
    end

    cpl = '0;
    cpl.seq = sequence_q;
    cpl.opcode = rec.opcode;
    cpl.status = status;
    cpl.detail = (status == ST_INVALID) ? detail : INV_NONE;
    cpl.dst = rec.dst;
    cpl.start_cycle = rec.start_cycle;
    cpl.retire_cycle = cycle_i[31:0];

    // the ring offset adds to base bits [19:4], and a carry picks the high increment
    addr_low = {1'b0, base_low_q2} + {1'b0, 16'(sequence_q & 32'((33'd1 << log_size) - 33'd1))};
    cpl_addr = {addr_low[16] ? base_high_inc : base_high, addr_low[15:0], 4'b0};
  end

  rp_cmd_inc #(
      .WIDTH(RP_ADDR_W - 20)
  ) u_base_inc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .value_i   (ring_i.cpl_base[RP_ADDR_W-1:20]),
      .value_o   (base_high),
      .plus_one_o(base_high_inc)
  );

  // Ring registers. The base halves arrive two cycles after a write, which is
  // taken only while ENABLE is 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_low_q  <= '0;
      base_low_q2 <= '0;
      log_size    <= 5'd4;
    end else begin
      base_low_q  <= ring_i.cpl_base[19:4];
      base_low_q2 <= base_low_q;
      if (ring_i.cmd_log_size < 5'd4) begin
        log_size <= 5'd4;
      end else if (ring_i.cmd_log_size > 5'd16) begin
        log_size <= 5'd16;
      end else begin
        log_size <= ring_i.cmd_log_size;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  // Both counters step by one into the low half. A carry out takes the high
  // half plus one, registered the cycle before, which the next carry is far
  // behind.
  logic [       31:0] retired_q;
  logic [31-HALF_W:0] sequence_high_inc_q;
  logic [31-HALF_W:0] retired_high_inc_q;
  logic [   HALF_W:0] sequence_low_inc;
  logic [   HALF_W:0] retired_low_inc;
  logic [       31:0] sequence_next;
  logic [       31:0] retired_next;

  assign sequence_low_inc = {1'b0, sequence_q[HALF_W-1:0]} + 1'b1;
  assign retired_low_inc = {1'b0, retired_q[HALF_W-1:0]} + 1'b1;
  assign sequence_next = {
    sequence_low_inc[HALF_W] ? sequence_high_inc_q : sequence_q[31:HALF_W],
    sequence_low_inc[HALF_W-1:0]
  };
  assign retired_next = {
    retired_low_inc[HALF_W] ? retired_high_inc_q : retired_q[31:HALF_W], retired_low_inc[HALF_W-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_high_inc_q <= (32 - HALF_W)'(1);
      retired_high_inc_q  <= (32 - HALF_W)'(1);
    end else begin
      sequence_high_inc_q <= sequence_q[31:HALF_W] + 1'b1;
      retired_high_inc_q  <= retired_q[31:HALF_W] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement state machine
  // ---------------------------------------------------------------------------

  rp_mwr_req_t               request_q;
  logic                      error_q;
  logic        [PENDING_W:0] pending_q;
  logic                      accept;
  logic        [  SLOTS-1:0] finishing;

  assign accept = (state_q == RETIRE_WRITE) && cpl_wr_rsp_i.ready;

  always_comb begin
    finishing = '0;
    if (release_q) begin
      finishing[slot_q[release_ctx_q]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      finished_q <= '0;
    end else begin
      if (rec_write_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (accept) begin
        head_q <= head_q + 1'b1;
      end
      count_q    <= count_q + (RP_CMD_RETIRE_W + 1)'(rec_write_i) - (RP_CMD_RETIRE_W + 1)'(accept);
      finished_q <= (finished_q | finishing) & ~(accept ? (SLOTS'(1) << head_q) : '0);
    end
  end

  // read only for a finished slot
  always_ff @(posedge clk_i) begin
    if (release_q) begin
      outcome_q[slot_q[release_ctx_q]] <= '{
          error: error_i[release_ctx_q],
          detail: detail_i[release_ctx_q],
          tainted: tainted_i[release_ctx_q]
      };
    end
  end

  assign empty_o = (count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= RETIRE_WAIT;
      sequence_q <= '0;
      advance_q  <= 1'b0;
    end else begin
      // The count steps a cycle after the write is taken, from registers only.
      // The next record is composed two cycles later at the earliest.
      advance_q <= accept;
      if (advance_q) begin
        sequence_q <= sequence_next;
      end

      unique case (state_q)
        RETIRE_WAIT: begin
          if (finished_q[head_q]) begin
            state_q <= RETIRE_COMPOSE;
          end
        end
        RETIRE_COMPOSE: begin
          if (32'(pending_q) < RP_CMD_CPL_MAX) begin
            state_q <= RETIRE_WRITE;
          end
        end
        RETIRE_WRITE: begin
          if (accept) begin
            state_q <= RETIRE_WAIT;
          end
        end
        default: state_q <= RETIRE_WAIT;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RETIRE_COMPOSE) begin
      request_q       <= '0;
      request_q.valid <= 1'b1;
      request_q.addr  <= {cpl_addr[RP_ADDR_W-1:6], 6'b0};
      request_q.data  <= RP_AXI_DATA_W'(cpl) << {cpl_addr[5:4], 7'b0};
      request_q.strb  <= RP_AXI_STRB_W'(16'hffff) << {cpl_addr[5:4], 4'b0};
      error_q         <= (status != ST_OK);
    end
  end

  always_comb begin
    cpl_wr_req_o       = request_q;
    cpl_wr_req_o.valid = (state_q == RETIRE_WRITE);
  end

  // ---------------------------------------------------------------------------
  // Records awaiting their write response
  // ---------------------------------------------------------------------------

  logic [RP_CMD_CPL_MAX-1:0] pending_error_q;
  logic [     PENDING_W-1:0] push_ptr_q;
  logic [     PENDING_W-1:0] pop_ptr_q;
  logic                      retire_pulse_q;
  logic                      response_done_q;  // write responses, registered
  logic                      response_err_q;
  logic                      retire_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_error_q <= '0;
      push_ptr_q      <= '0;
      pop_ptr_q       <= '0;
      pending_q       <= '0;
      retired_q       <= '0;
      retire_pulse_q  <= 1'b0;
      retire_error_q  <= 1'b0;
      response_done_q <= 1'b0;
      response_err_q  <= 1'b0;
    end else begin
      if (accept) begin
        pending_error_q[push_ptr_q] <= error_q;
        push_ptr_q                  <= push_ptr_q + 1'b1;
      end
      response_done_q <= cpl_wr_rsp_i.done;
      response_err_q  <= cpl_wr_rsp_i.err;
      if (response_done_q) begin
        pop_ptr_q <= pop_ptr_q + 1'b1;
        retired_q <= retired_next;
      end
      pending_q      <= pending_q + (PENDING_W + 1)'(accept) - (PENDING_W + 1)'(response_done_q);
      retire_pulse_q <= response_done_q;
      retire_error_q <= response_done_q && (pending_error_q[pop_ptr_q] || response_err_q);
    end
  end

  assign retired_o = retired_q;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  logic idle_q;
  logic drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q    <= 1'b0;
      drained_q <= 1'b0;
    end else begin
      idle_q    <= ring_i.halt && (idle_q || (!fetch_busy_i && in_flight_i == '0 &&
                                              count_q == '0 && pending_q == '0 && dma_idle_i));
      drained_q <= ring_i.enable && (retired_q == ring_i.cmd_prod) && in_flight_i == '0 &&
                   count_q == '0 && pending_q == '0;
    end
  end

  always_comb begin
    status_o                 = '0;
    status_o.retired         = retired_q;
    status_o.retire_pulse    = retire_pulse_q;
    status_o.retire_error    = retire_error_q;
    status_o.fetch_error     = fetch_error_i;
    status_o.fetch_err_index = fetch_err_index_i;
    status_o.idle            = idle_q;
    status_o.drained         = drained_q;
    status_o.in_flight       = in_flight_i;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  retire_finished :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q != RETIRE_WAIT) |-> finished_q[head_q] && (count_q != '0));
  queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_write_i |-> (32'(count_q) < SLOTS));
  queue_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(count_q) <= SLOTS) && ((tail_q - head_q) == count_q[RP_CMD_RETIRE_W-1:0]));
  release_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_o |-> complete_i[free_ctx_o] && settled_i[free_ctx_o]);
  release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_o |=> !(free_o && free_ctx_o == $past(
      free_ctx_o
  )));
  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cpl_wr_req_o.valid && !cpl_wr_rsp_i.ready) |=>
      (cpl_wr_req_o.valid && $stable(
      {cpl_wr_req_o.addr, cpl_wr_req_o.data, cpl_wr_req_o.strb}
  )));
  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_wr_rsp_i.done |-> (pending_q != (PENDING_W + 1)'(response_done_q)));
  pending_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pending_q) <= RP_CMD_CPL_MAX);
  sequence_carry_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (advance_q && sequence_low_inc[HALF_W]) |->
      (sequence_high_inc_q == sequence_q[31:HALF_W] + 1'b1));
  retired_carry_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (response_done_q && retired_low_inc[HALF_W]) |->
      (retired_high_inc_q == retired_q[31:HALF_W] + 1'b1));
  retired_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sequence_q + 32'(advance_q) - retired_q) == 32'(pending_q));

  // reference queue of commands in ring order
  localparam int unsigned CPL_SLOTS = RP_AXI_DATA_W / 128;

  logic        [         RP_CTX-1:0] ref_busy_q;
  logic        [RP_CMD_RETIRE_W-1:0] ref_slot_q   [RP_CTX];
  logic        [          SLOTS-1:0] ref_queued_q;
  logic        [          SLOTS-1:0] ref_done_q;
  logic        [          SLOTS-1:0] ref_failed_q;
  logic        [RP_CMD_RETIRE_W-1:0] ref_tail_q;
  logic        [RP_CMD_RETIRE_W-1:0] ref_head_q;
  logic        [               31:0] ref_taken_q;
  rp_cmd_rec_t                       ref_rec_q    [ SLOTS];
  /* verilator lint_off UNUSEDSIGNAL */  // fields the checks leave out
  rp_cmd_rec_t                       ref_rec;
  rp_cpl_t                           ref_cpl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              ref_failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_busy_q   <= '0;
      ref_queued_q <= '0;
      ref_done_q   <= '0;
      ref_tail_q   <= '0;
      ref_head_q   <= '0;
      ref_taken_q  <= '0;
    end else begin
      if (rec_write_i) begin
        ref_busy_q[rec_ctx_i]    <= 1'b1;
        ref_queued_q[ref_tail_q] <= 1'b1;
        ref_done_q[ref_tail_q]   <= 1'b0;
        ref_tail_q               <= ref_tail_q + 1'b1;
      end
      if (free_o) begin
        ref_busy_q[free_ctx_o]             <= 1'b0;
        ref_done_q[ref_slot_q[free_ctx_o]] <= 1'b1;
      end
      if (accept) begin
        ref_queued_q[ref_head_q] <= 1'b0;
        ref_head_q               <= ref_head_q + 1'b1;
        ref_taken_q              <= ref_taken_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_write_i) begin
      ref_slot_q[rec_ctx_i] <= ref_tail_q;
      ref_rec_q[ref_tail_q] <= rec_i;
    end
    if (free_o) begin
      ref_failed_q[ref_slot_q[free_ctx_o]] <= tainted_i[free_ctx_o] ||
                                              (error_i[free_ctx_o] != ERR_NONE);
    end
  end

  // the record sits in the 16-byte slot its strobes select
  always_comb begin
    ref_cpl = rp_cpl_t'(cpl_wr_req_o.data[127:0]);
    for (int slot = 1; slot < CPL_SLOTS; slot++) begin
      if (cpl_wr_req_o.strb[slot*16]) begin
        ref_cpl = rp_cpl_t'(cpl_wr_req_o.data[slot*128+:128]);
      end
    end
    ref_rec    = ref_rec_q[ref_head_q];
    ref_failed = ref_rec.runs ? ref_failed_q[ref_head_q] : (ref_rec.status != ST_OK);
  end

  issue_into_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_write_i |-> !ref_busy_q[rec_ctx_i]);
  release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_o |-> ref_busy_q[free_ctx_o] && ref_queued_q[ref_slot_q[free_ctx_o]] &&
      !ref_done_q[ref_slot_q[free_ctx_o]]);
  release_clears_nothing_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (free_o && (tainted_i[free_ctx_o] || error_i[free_ctx_o] != ERR_NONE)) |->
      (poison_o.clear_mask == '0));
  record_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_wr_req_o.valid |-> ref_queued_q[ref_head_q] && ref_done_q[ref_head_q] &&
      (ref_cpl.seq == ref_taken_q) && (ref_cpl.opcode == ref_rec.opcode) &&
      (ref_cpl.dst == ref_rec.dst) && (ref_cpl.start_cycle == ref_rec.start_cycle));
  raised_from_hoist :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    raised_i.valid |-> ref_busy_q[raised_i.ctx] && update_q[raised_i.ctx].raises &&
      !(free_o && free_ctx_o == raised_i.ctx));
  // one alpha per hoist
  logic [RP_CTX-1:0] ref_raised_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_raised_q <= '0;
    end else begin
      if (raised_i.valid) begin
        ref_raised_q[raised_i.ctx] <= 1'b1;
      end
      if (rec_write_i) begin
        ref_raised_q[rec_ctx_i] <= 1'b0;
      end
    end
  end

  raised_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) raised_i.valid |-> !ref_raised_q[raised_i.ctx]);
  poisoned_not_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cpl_wr_req_o.valid && ref_failed) |-> (ref_cpl.status != 8'(ST_OK)));
`endif

endmodule
