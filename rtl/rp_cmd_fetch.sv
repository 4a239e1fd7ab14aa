// =============================================================================
// rp_cmd_fetch.sv : descriptor prefetch from the command ring
// =============================================================================

module rp_cmd_fetch
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // completion ring fields
    input  rp_ring_cfg_t                     ring_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [             31:0] retired_i,
    output rp_mrd_req_t                      desc_rd_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // last: every request is counted in beats
    input  rp_mrd_rsp_t                      desc_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             desc_valid_o,
    output logic         [RP_CMD_DESC_W-1:0] desc_o,
    input  logic                             desc_ready_i,
    output logic                             fetch_error_o,
    output logic         [             31:0] fetch_err_index_o,
    output logic                             busy_o
);

  typedef struct packed {
    logic                     err;
    logic [RP_CMD_DESC_W-1:0] desc;
  } entry_t;

  typedef enum logic [1:0] {
    FETCH_PLAN,
    FETCH_ADDRESS,
    FETCH_SIZE,
    FETCH_REQUEST
  } fetch_state_e;

  localparam int unsigned BEATS_W = 5;
  localparam int unsigned LOW_W = 22;  // bits of the largest ring offset

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  fetch_state_e                 state_q;
  logic         [         31:0] fetch_index_q;  // next descriptor to request
  logic         [         31:0] head_index_q;  // descriptor at the buffer head, a pop late
  logic                         popped_q;
  logic         [         31:0] head_index;
  logic         [  BEATS_W-1:0] pending_q;  // beats requested, not yet returned
  logic                         discard_q;  // drop returning beats after an error
  logic                         error_q;
  logic         [         31:0] error_index_q;

  logic         [  BEATS_W-1:0] window_q;
  logic         [  BEATS_W-1:0] produced_q;
  logic         [         16:0] ring_left_q;
  logic         [         15:0] ring_index_q;
  logic         [  BEATS_W-1:0] page_left_q;
  logic         [RP_ADDR_W-1:0] addr_q;
  logic         [  BEATS_W-1:0] beats_q;

  logic                         request_valid;
  logic                         accept;
  logic                         beat;
  logic                         keep_beat;
  logic                         flush;
  logic                         flush_q;
  logic                         may_fetch;

  entry_t                       push_entry;
  entry_t                       head_entry;
  logic                         head_valid;
  logic                         buffer_ready;

  // ---------------------------------------------------------------------------
  // Request sizing
  // ---------------------------------------------------------------------------

  logic         [          4:0] log_size;
  logic         [         31:0] ahead;
  logic         [         31:0] produced;
  logic         [         16:0] ring_index;
  logic         [  BEATS_W-1:0] beats;

  // ring and RETIRED, a cycle late, so the sizing starts from flops
  logic         [    LOW_W-1:0] base_q;
  logic         [         31:0] prod_q;
  logic         [         31:0] retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q    <= '0;
      prod_q    <= '0;
      retired_q <= '0;
      log_size <= 5'd4;
    end else begin
      base_q <= ring_i.cmd_base[LOW_W-1:0];
      prod_q <= ring_i.cmd_prod;
      retired_q <= retired_i;
      if (ring_i.cmd_log_size < 5'd4) begin
        log_size <= 5'd4;
      end else if (ring_i.cmd_log_size > 5'd16) begin
        log_size <= 5'd16;
      end else begin
        log_size <= ring_i.cmd_log_size;
      end
    end
  end

  assign ahead      = fetch_index_q - retired_q;
  assign produced   = prod_q - fetch_index_q;
  assign ring_index = 17'(fetch_index_q & ((32'd1 << log_size) - 32'd1));

  // The first cycle registers each bound, the second takes their minimum.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q     <= '0;
      produced_q   <= '0;
      ring_left_q  <= '0;
      ring_index_q <= '0;
    end else if (state_q == FETCH_PLAN) begin
      ring_index_q <= ring_index[15:0];
      window_q <= (ahead >= 32'(RP_CMD_AHEAD)) ? '0 : BEATS_W'(32'(RP_CMD_AHEAD) - ahead);
      produced_q  <= (produced[31] || produced == 32'd0) ? '0 :
                     (produced >= 32'(RP_AXI_BURST)) ? BEATS_W'(RP_AXI_BURST) : BEATS_W'(produced);
      ring_left_q <= (17'd1 << log_size) - ring_index;
    end
  end

  // The ring offset adds to the low bits of the base only, and a carry out
  // picks the precomputed increment of the high bits. Both halves of the base
  // arrive two cycles after a write, which is taken only while ENABLE is 0.
  logic [RP_ADDR_W-LOW_W-1:0] base_high;
  logic [RP_ADDR_W-LOW_W-1:0] base_high_inc;
  logic [          LOW_W-1:0] base_low_q;
  logic [            LOW_W:0] addr_low;

  rp_cmd_inc #(
      .WIDTH(RP_ADDR_W - LOW_W)
  ) u_base_inc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .value_i   (ring_i.cmd_base[RP_ADDR_W-1:LOW_W]),
      .value_o   (base_high),
      .plus_one_o(base_high_inc)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_low_q <= '0;
    end else begin
      base_low_q <= base_q;
    end
  end

  assign addr_low = {1'b0, base_low_q} + {1'b0, ring_index_q, 6'b0};

  always_ff @(posedge clk_i) begin
    if (state_q == FETCH_ADDRESS) begin
      addr_q <= {addr_low[LOW_W] ? base_high_inc : base_high, addr_low[LOW_W-1:0]};
    end
  end

  // descriptors left in the 4 KiB page
  assign page_left_q = BEATS_W'(7'd64 - {1'b0, addr_q[11:6]});

  always_comb begin
    beats = window_q;
    if (produced_q < beats) beats = produced_q;
    if (ring_left_q < 17'(beats)) beats = BEATS_W'(ring_left_q);
    if ((addr_q[11:6] >= 6'd48) && (page_left_q < beats)) beats = page_left_q;
  end

  // ---------------------------------------------------------------------------
  // Request state machine
  // ---------------------------------------------------------------------------

  assign may_fetch     = ring_i.enable && !ring_i.halt && !error_q && !discard_q;
  assign request_valid = (state_q == FETCH_REQUEST);
  assign accept        = request_valid && desc_rd_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FETCH_PLAN;
      beats_q <= '0;
    end else begin
      unique case (state_q)
        FETCH_PLAN: begin
          if (may_fetch && !flush) begin
            state_q <= FETCH_ADDRESS;
          end
        end
        FETCH_ADDRESS: begin
          state_q <= FETCH_SIZE;
        end
        FETCH_SIZE: begin
          beats_q <= beats;
          if (may_fetch && !flush && beats != '0) begin
            state_q <= FETCH_REQUEST;
          end else begin
            state_q <= FETCH_PLAN;
          end
        end
        FETCH_REQUEST: begin
          if (accept) begin
            state_q <= FETCH_PLAN;
          end
        end
        default: state_q <= FETCH_PLAN;
      endcase
    end
  end

  always_comb begin
    desc_rd_req_o            = '0;
    desc_rd_req_o.valid      = request_valid;
    desc_rd_req_o.addr       = addr_q;
    desc_rd_req_o.beats      = beats_q;
    desc_rd_req_o.data_ready = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Returning beats
  // ---------------------------------------------------------------------------

  assign beat      = desc_rd_rsp_i.data_valid;
  assign keep_beat = beat && !discard_q && !flush;

  always_comb begin
    push_entry.err  = desc_rd_rsp_i.err;
    push_entry.desc = desc_rd_rsp_i.data[RP_CMD_DESC_W-1:0];
  end

  rp_cmd_fifo #(
      .DEPTH (RP_CMD_AHEAD),
      .data_t(entry_t)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_q),
      .push_i      (keep_beat),
      .push_data_i (push_entry),
      .push_ready_o(buffer_ready),
      .pop_valid_o (head_valid),
      .pop_data_o  (head_entry),
      .pop_i       (desc_valid_o && desc_ready_i)
  );

  // A failed descriptor stops issue when it reaches the head. Every later beat,
  // buffered or still on its way, is dropped and fetched again after RESUME.
  // The buffer is cleared a cycle later, from a register, while error_q
  // already holds the head back.
  assign flush        = head_valid && head_entry.err && !error_q;
  assign desc_valid_o = head_valid && !head_entry.err && !error_q;
  assign desc_o       = head_entry.desc;
  assign head_index   = head_index_q + 32'(popped_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q       <= 1'b0;
      fetch_index_q <= '0;
      head_index_q  <= '0;
      popped_q      <= 1'b0;
      pending_q     <= '0;
      discard_q     <= 1'b0;
      error_q       <= 1'b0;
      error_index_q <= '0;
    end else begin
      flush_q      <= flush;
      pending_q    <= pending_q + (accept ? beats_q : '0) - BEATS_W'(beat);

      // the pop arrives late in the cycle, so it is counted a cycle later
      popped_q     <= desc_valid_o && desc_ready_i;
      head_index_q <= head_index;

      if (flush) begin
        fetch_index_q <= head_index;
        error_q       <= 1'b1;
        error_index_q <= head_index;
        discard_q     <= 1'b1;
      end else begin
        // a request still offered when the error was found is read and dropped
        if (accept && !discard_q) begin
          fetch_index_q <= fetch_index_q + 32'(beats_q);
        end
        if (ring_i.resume && error_q) begin
          error_q <= 1'b0;
        end
        if (discard_q && !request_valid && (pending_q - BEATS_W'(beat)) == '0) begin
          discard_q <= 1'b0;
        end
      end
    end
  end

  assign fetch_error_o     = error_q;
  assign fetch_err_index_o = error_index_q;
  assign busy_o            = request_valid || (pending_q != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (desc_rd_req_o.valid && !desc_rd_rsp_i.ready) |=>
      (desc_rd_req_o.valid && $stable(
      desc_rd_req_o.addr
  ) && $stable(
      desc_rd_req_o.beats
  )));
  beats_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_rd_req_o.valid |-> (desc_rd_req_o.beats != '0 && 32'(desc_rd_req_o.beats) <= RP_AXI_BURST));
  no_page_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_rd_req_o.valid |-> ((7'(desc_rd_req_o.addr[11:6]) + 7'(desc_rd_req_o.beats)) <= 7'd64));
  no_unexpected_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_rd_rsp_i.data_valid |-> (pending_q != '0));
  buffer_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep_beat |-> buffer_ready);
  window_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fetch_index_q - retired_q) <= 32'(RP_CMD_AHEAD));
`endif

endmodule
