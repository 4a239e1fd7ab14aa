// =============================================================================
// rp_cmd_retire.sv : in-order retirement and completion records
// =============================================================================

module rp_cmd_retire
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // ring fetch fields, TIME high half
    input  rp_ring_cfg_t                  ring_i,
    input  logic           [        63:0] cycle_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          rec_write_i,
    input  logic           [RP_CTX_W-1:0] rec_ctx_i,
    input  rp_cmd_rec_t                   rec_i,
    input  logic           [  RP_CTX-1:0] complete_i,
    input  rp_err_code_e   [  RP_CTX-1:0] error_i,
    input  rp_invalid_e    [  RP_CTX-1:0] detail_i,
    input  logic           [  RP_CTX-1:0] tainted_i,
    output rp_mwr_req_t                   cpl_wr_req_o,
    input  rp_mwr_rsp_t                   cpl_wr_rsp_i,
    output logic                          free_o,
    output logic           [RP_CTX_W-1:0] free_ctx_o,
    output rp_cmd_poison_t                poison_o,
    output logic           [        31:0] retired_o,
    input  logic                          fetch_busy_i,
    input  logic                          fetch_error_i,
    input  logic           [        31:0] fetch_err_index_i,
    input  logic           [         3:0] in_flight_i,
    input  logic                          dma_idle_i,
    output rp_cmd_status_t                status_o
);

  typedef enum logic [1:0] {
    RETIRE_WAIT,
    RETIRE_COMPOSE,
    RETIRE_WRITE
  } retire_state_e;

  localparam int unsigned REC_W = $bits(rp_cmd_rec_t);
  localparam int unsigned PENDING_W = $clog2(RP_CMD_CPL_MAX);
  localparam int unsigned HALF_W = 16;  // low half of a split counter

  // ---------------------------------------------------------------------------
  // Records of the contexts
  // ---------------------------------------------------------------------------

  retire_state_e                state_q;
  logic          [RP_CTX_W-1:0] oldest_q;
  logic          [        31:0] sequence_q;
  logic                         advance_q;  // a record was taken last cycle
  logic          [   REC_W-1:0] rec_rdata;
  rp_cmd_rec_t                  rec;

  // A record is written as its command issues. The context completes one cycle
  // later at the earliest, and the read below is issued from then on. It is
  // repeated while the record waits in COMPOSE, because RAM read data lasts one
  // cycle only.
  rp_ram_1r1w #(
      .DEPTH(RP_CTX),
      .WIDTH(REC_W)
  ) u_records (
      .clk_i  (clk_i),
      .we_i   (rec_write_i),
      .waddr_i(rec_ctx_i),
      .wdata_i(rec_i),
      .re_i   ((state_q == RETIRE_WAIT) || (state_q == RETIRE_COMPOSE)),
      .raddr_i(oldest_q),
      .rdata_o(rec_rdata)
  );

  assign rec = rp_cmd_rec_t'(rec_rdata);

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
    if (rec.runs && tainted_i[oldest_q]) begin
      status = ST_POISONED;
    end else if (rec.runs) begin
      unique case (error_i[oldest_q])
        ERR_MEM: status = ST_MEM_ERROR;
        ERR_ECC: status = ST_ECC_ERROR;
        ERR_INV: begin
          // a basis table header, or a key record check with its own reason
          status = ST_INVALID;
          detail = (detail_i[oldest_q] != INV_NONE) ? detail_i[oldest_q] : INV_SET;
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

  rp_mwr_req_t                  request_q;
  rp_cmd_poison_t               poison_q;
  logic                         error_q;
  logic           [PENDING_W:0] pending_q;
  logic                         accept;

  assign accept = (state_q == RETIRE_WRITE) && cpl_wr_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= RETIRE_WAIT;
      oldest_q   <= '0;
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
          if (complete_i[oldest_q]) begin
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
            state_q  <= RETIRE_WAIT;
            oldest_q <= oldest_q + 1'b1;
          end
        end
        default: state_q <= RETIRE_WAIT;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RETIRE_COMPOSE) begin
      request_q           <= '0;
      request_q.valid     <= 1'b1;
      request_q.addr      <= {cpl_addr[RP_ADDR_W-1:6], 6'b0};
      request_q.data      <= RP_AXI_DATA_W'(cpl) << {cpl_addr[5:4], 7'b0};
      request_q.strb      <= RP_AXI_STRB_W'(16'hffff) << {cpl_addr[5:4], 4'b0};

      poison_q.valid      <= rec.runs && (status == ST_OK ? rec.clear_on_ok : rec.poison_on_error);
      poison_q.handle     <= rec.poison_handle;
      poison_q.set_mask   <= (status == ST_OK) ? '0 : rec.poison_mask;
      poison_q.clear_mask <= (status == ST_OK) ? rec.poison_mask : '0;
      error_q             <= (status != ST_OK);
    end
  end

  always_comb begin
    cpl_wr_req_o       = request_q;
    cpl_wr_req_o.valid = (state_q == RETIRE_WRITE);
  end

  assign free_o     = accept;
  assign free_ctx_o = oldest_q;

  always_comb begin
    poison_o       = poison_q;
    poison_o.valid = accept && poison_q.valid;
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
                                              pending_q == '0 && dma_idle_i));
      drained_q <= ring_i.enable && (retired_q == ring_i.cmd_prod) && in_flight_i == '0 &&
                   pending_q == '0;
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
  retire_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q != RETIRE_WAIT) |-> complete_i[oldest_q]);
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

  // reference contexts and their records
  localparam int unsigned SLOTS = RP_AXI_DATA_W / 128;

  logic        [  RP_CTX-1:0] ref_busy_q;
  logic        [RP_CTX_W-1:0] ref_oldest_q;
  logic        [        31:0] ref_freed_q;
  rp_cmd_rec_t [  RP_CTX-1:0] ref_rec_q;
  /* verilator lint_off UNUSEDSIGNAL */  // fields the checks leave out
  rp_cmd_rec_t                ref_rec;
  rp_cpl_t                    ref_cpl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       ref_failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_busy_q   <= '0;
      ref_oldest_q <= '0;
      ref_freed_q  <= '0;
    end else begin
      if (rec_write_i) begin
        ref_busy_q[rec_ctx_i] <= 1'b1;
      end
      if (free_o) begin
        ref_busy_q[free_ctx_o] <= 1'b0;
        ref_oldest_q           <= ref_oldest_q + 1'b1;
        ref_freed_q            <= ref_freed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_write_i) begin
      ref_rec_q[rec_ctx_i] <= rec_i;
    end
  end

  // the record sits in the 16-byte slot its strobes select
  always_comb begin
    ref_cpl = rp_cpl_t'(cpl_wr_req_o.data[127:0]);
    for (int slot = 1; slot < SLOTS; slot++) begin
      if (cpl_wr_req_o.strb[slot*16]) begin
        ref_cpl = rp_cpl_t'(cpl_wr_req_o.data[slot*128+:128]);
      end
    end
    ref_rec    = ref_rec_q[ref_oldest_q];
    ref_failed = ref_rec.runs ? tainted_i[ref_oldest_q] : (ref_rec.status != ST_OK);
  end

  issue_into_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_write_i |-> !ref_busy_q[rec_ctx_i]);
  retire_oldest_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_o |-> (free_ctx_o == ref_oldest_q) && ref_busy_q[free_ctx_o] && complete_i[free_ctx_o]);
  record_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_wr_req_o.valid |-> (ref_cpl.seq == ref_freed_q) && (ref_cpl.opcode == ref_rec.opcode) &&
      (ref_cpl.dst == ref_rec.dst) && (ref_cpl.start_cycle == ref_rec.start_cycle));
  poisoned_not_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cpl_wr_req_o.valid && ref_failed) |->
      (ref_cpl.status != 8'(ST_OK)) && (poison_o.clear_mask == '0));
`endif

endmodule
