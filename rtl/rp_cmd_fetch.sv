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
    /* verilator lint_off UNUSEDSIGNAL */  // tile index and count
    input  rp_link_cfg_t                     link_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [             31:0] retired_i,
    output rp_mrd_req_t                      desc_rd_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // last: every request is counted in beats
    input  rp_mrd_rsp_t                      desc_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             desc_valid_o,
    output logic         [RP_CMD_DESC_W-1:0] desc_o,
    output logic         [    RP_PSEQ_W-1:0] desc_seq_o,
    output logic         [             15:0] desc_tag_o,
    output logic         [    RP_PSEQ_W-1:0] seq_offset_o,
    input  logic                             desc_ready_i,
    output logic                             fetch_error_o,
    output logic         [             31:0] fetch_err_index_o,
    output logic                             busy_o
);

  typedef struct packed {
    logic                     err;
    logic [15:0]              tag;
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
  localparam int unsigned HALF_W = 16;  // low half of a split index counter

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  fetch_state_e                 state_q;
  logic         [         31:0] fetch_index_q;  // next descriptor to request
  logic         [         31:0] head_index_q;  // descriptor at the buffer head, a pop late
  logic                         popped_q;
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
  logic         [         16:0] ring_index;
  logic         [  BEATS_W-1:0] beats;

  // ring and RETIRED, a cycle late, so the sizing starts from flops
  logic         [    LOW_W-1:0] base_q;
  logic         [         31:0] prod_q;
  logic         [         31:0] retired_q;
  logic         [         31:0] halt_at_q;
  logic                         halt_at_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q       <= '0;
      prod_q       <= '0;
      retired_q    <= '0;
      halt_at_q    <= '0;
      halt_at_en_q <= 1'b0;
      log_size     <= 5'd4;
    end else begin
      base_q <= ring_i.cmd_base[LOW_W-1:0];
      prod_q <= ring_i.cmd_prod;
      retired_q <= retired_i;
      halt_at_q <= link_cfg_i.halt_at;
      halt_at_en_q <= link_cfg_i.halt_at_en;
      if (ring_i.cmd_log_size < 5'd4) begin
        log_size <= 5'd4;
      end else if (ring_i.cmd_log_size > 5'd16) begin
        log_size <= 5'd16;
      end else begin
        log_size <= ring_i.cmd_log_size;
      end
    end
  end

  assign ring_index = 17'(fetch_index_q & ((32'd1 << log_size) - 32'd1));

  // The distances to RETIRED and to the producer index are split in halves.
  // Each high half is registered as is and less one, and the borrow of the
  // low half picks one in the next cycle.
  logic [   HALF_W:0] ahead_low_q;
  logic [31-HALF_W:0] ahead_high_q;
  logic [31-HALF_W:0] ahead_high_less_q;
  logic [   HALF_W:0] produced_low_q;
  logic [31-HALF_W:0] produced_high_q;
  logic [31-HALF_W:0] produced_high_less_q;
  logic [   HALF_W:0] halt_low_q;
  logic [31-HALF_W:0] halt_high_q;
  logic [31-HALF_W:0] halt_high_less_q;
  logic [       31:0] ahead;
  logic [       31:0] produced;
  logic [       31:0] halt_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_low_q          <= '0;
      ahead_high_q         <= '0;
      ahead_high_less_q    <= '0;
      produced_low_q       <= '0;
      produced_high_q      <= '0;
      produced_high_less_q <= '0;
      halt_low_q           <= '0;
      halt_high_q          <= '0;
      halt_high_less_q     <= '0;
      ring_left_q          <= '0;
      ring_index_q         <= '0;
    end else if (state_q == FETCH_PLAN) begin
      ahead_low_q <= {1'b0, fetch_index_q[HALF_W-1:0]} - {1'b0, retired_q[HALF_W-1:0]};
      ahead_high_q <= fetch_index_q[31:HALF_W] - retired_q[31:HALF_W];
      ahead_high_less_q <= fetch_index_q[31:HALF_W] + ~retired_q[31:HALF_W];
      produced_low_q <= {1'b0, prod_q[HALF_W-1:0]} - {1'b0, fetch_index_q[HALF_W-1:0]};
      produced_high_q <= prod_q[31:HALF_W] - fetch_index_q[31:HALF_W];
      produced_high_less_q <= prod_q[31:HALF_W] + ~fetch_index_q[31:HALF_W];
      halt_low_q <= {1'b0, halt_at_q[HALF_W-1:0]} - {1'b0, fetch_index_q[HALF_W-1:0]};
      halt_high_q <= halt_at_q[31:HALF_W] - fetch_index_q[31:HALF_W];
      halt_high_less_q <= halt_at_q[31:HALF_W] + ~fetch_index_q[31:HALF_W];
      ring_index_q <= ring_index[15:0];
      ring_left_q <= (17'd1 << log_size) - ring_index;
    end
  end

  assign ahead = {ahead_low_q[HALF_W] ? ahead_high_less_q : ahead_high_q, ahead_low_q[HALF_W-1:0]};
  assign produced = {
    produced_low_q[HALF_W] ? produced_high_less_q : produced_high_q, produced_low_q[HALF_W-1:0]
  };
  assign halt_left = {halt_low_q[HALF_W] ? halt_high_less_q : halt_high_q, halt_low_q[HALF_W-1:0]};

  // HALT_AT bounds the fetch like a producer count of its own
  logic [BEATS_W-1:0] halt_room_q;
  logic               halt_bound_q;

  // The first two cycles register each bound, the third takes their minimum.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q     <= '0;
      produced_q   <= '0;
      halt_room_q  <= '0;
      halt_bound_q <= 1'b0;
    end else if (state_q == FETCH_ADDRESS) begin
      halt_bound_q <= halt_at_en_q;
      halt_room_q <= (halt_left[31] || halt_left == 32'd0) ? '0 :
                     (halt_left >= 32'(RP_AXI_BURST)) ? BEATS_W'(RP_AXI_BURST) : BEATS_W'(halt_left);
      window_q <= (ahead >= 32'(RP_CMD_AHEAD)) ? '0 : BEATS_W'(32'(RP_CMD_AHEAD) - ahead);
      produced_q <= (produced[31] || produced == 32'd0) ? '0 :
                    (produced >= 32'(RP_AXI_BURST)) ? BEATS_W'(RP_AXI_BURST) : BEATS_W'(produced);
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
    if (halt_bound_q && (halt_room_q < beats)) beats = halt_room_q;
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

  // descriptor tag: the XOR of the 32 halves of the beat
  always_comb begin
    push_entry.err  = desc_rd_rsp_i.err;
    push_entry.tag  = '0;
    for (int half = 0; half < 32; half++) begin
      push_entry.tag ^= desc_rd_rsp_i.data[16*half+:16];
    end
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
  assign desc_tag_o   = head_entry.tag;

  // ---------------------------------------------------------------------------
  // Index counters
  // ---------------------------------------------------------------------------

  // Both counters add to their low half only. A carry out takes the high half
  // plus one, registered the cycle before, which is safe because the low half
  // needs many more cycles than one to carry again.
  logic [31-HALF_W:0] head_high_inc_q;
  logic [31-HALF_W:0] fetch_high_inc_q;
  logic [   HALF_W:0] head_low_sum;
  logic [   HALF_W:0] fetch_low_sum;
  logic [       31:0] head_index;
  logic [       31:0] fetch_index_next;

  assign head_low_sum = {1'b0, head_index_q[HALF_W-1:0]} + (HALF_W + 1)'(popped_q);
  assign fetch_low_sum = {1'b0, fetch_index_q[HALF_W-1:0]} + (HALF_W + 1)'(beats_q);
  assign head_index = {
    head_low_sum[HALF_W] ? head_high_inc_q : head_index_q[31:HALF_W], head_low_sum[HALF_W-1:0]
  };
  assign fetch_index_next = {
    fetch_low_sum[HALF_W] ? fetch_high_inc_q : fetch_index_q[31:HALF_W], fetch_low_sum[HALF_W-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_high_inc_q  <= (32 - HALF_W)'(1);
      fetch_high_inc_q <= (32 - HALF_W)'(1);
    end else begin
      head_high_inc_q  <= head_index_q[31:HALF_W] + 1'b1;
      fetch_high_inc_q <= fetch_index_q[31:HALF_W] + 1'b1;
    end
  end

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

      // The index of a failed descriptor is taken a cycle after the flush,
      // from head_index_q, and put on the error index output at once.
      if (flush_q) begin
        fetch_index_q <= head_index_q;
        error_index_q <= head_index_q;
      end

      if (flush) begin
        error_q   <= 1'b1;
        discard_q <= 1'b1;
      end else begin
        // a request still offered when the error was found is read and dropped
        if (accept && !discard_q) begin
          fetch_index_q <= fetch_index_next;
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

  // ---------------------------------------------------------------------------
  // Partition sequence number
  // ---------------------------------------------------------------------------

  // Partition sequence number n = SEQ_BASE + i - i_0 of descriptor i, with
  // i_0 the RETIRED count taken as ENABLE rises. It follows the head index, so
  // a descriptor fetched again after an error keeps its number. seq_q holds
  // the number of head_index_q, which lags the head by the pop of the cycle
  // before.
  logic [RP_PSEQ_W-1:0] seq_offset_q;
  logic [RP_PSEQ_W-1:0] seq_q;
  logic                 enabled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_offset_q <= '0;
      seq_q        <= '0;
      enabled_q    <= 1'b0;
    end else begin
      enabled_q <= link_cfg_i.enable;
      if (!link_cfg_i.enable || !enabled_q) begin
        seq_offset_q <= link_cfg_i.seq_base - retired_i[RP_PSEQ_W-1:0];
      end
      seq_q <= seq_offset_q + head_index[RP_PSEQ_W-1:0];
    end
  end

  assign desc_seq_o   = seq_q + RP_PSEQ_W'(popped_q);
  assign seq_offset_o = seq_offset_q;

  assign fetch_error_o     = error_q;
  assign fetch_err_index_o = flush_q ? head_index_q : error_index_q;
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
  head_carry_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_low_sum[HALF_W] |-> (head_high_inc_q == head_index_q[31:HALF_W] + 1'b1));
  fetch_carry_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (accept && !discard_q) |-> (fetch_high_inc_q == fetch_index_q[31:HALF_W] + 1'b1));
  no_advance_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q |-> !(accept && !discard_q));
  window_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fetch_index_q - retired_q) <= 32'(RP_CMD_AHEAD));
`endif

endmodule
