// =============================================================================
// rp_lane_ctrl.sv : lane queue dispatch and lane request mux
// =============================================================================

module rp_lane_ctrl #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type lane_req_t = logic
) (
    input  logic                                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                            uop_valid_i,
    input  rp_pkg::rp_lane_uop_t                            uop_i,
    output logic                                            uop_ready_o,
    output logic                                            ntt_uop_valid_o,
    output rp_pkg::rp_lane_uop_t                            ntt_uop_o,
    input  logic                                            ntt_uop_ready_i,
    input  logic                                            ntt_busy_i,
    output logic                                            ew_uop_valid_o,
    output rp_pkg::rp_lane_uop_t                            ew_uop_o,
    input  logic                                            ew_uop_ready_i,
    input  logic                                            ew_busy_i,
    input  lane_req_t                                       ntt_lane_req_i,
    input  lane_req_t                                       ew_lane_req_i,
    output lane_req_t                                       lane_req_o,
    input  rp_pkg::rp_done_t                                ntt_done_i,
    input  rp_pkg::rp_done_t                                ew_done_i,
    output rp_pkg::rp_done_t                                done_o,
    input  rp_pkg::rp_err_t                                 ntt_err_i,
    input  rp_pkg::rp_err_t                                 ew_err_i,
    output rp_pkg::rp_err_t                                 err_o,
    output logic                                            lookup_valid_o,
    output logic                 [    rp_pkg::RP_SET_W-1:0] lookup_set_o,
    output logic                 [rp_pkg::RP_TBL_IDX_W-1:0] lookup_index_o,
    input  logic                 [                    63:0] lookup_data_i
);

  import rp_pkg::*;

  localparam int unsigned DEPTH = 2;
  localparam int unsigned LOOKUP_LAT = 2;

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_NTT,
    OWNER_EW
  } owner_e;

  // ---------------------------------------------------------------------------
  // Queue of two micro-operations
  // ---------------------------------------------------------------------------

  // Registers cut the ready path from the sub-units back to the command unit.
  rp_lane_uop_t       slot_q     [DEPTH];
  logic               head_q;
  logic               tail_q;
  logic         [1:0] count_q;
  logic               push;
  logic               pop;
  rp_lane_uop_t       head;
  logic               head_valid;

  assign uop_ready_o = (count_q != 2'(DEPTH));
  assign push        = uop_valid_i && uop_ready_o;
  assign head        = slot_q[head_q];
  assign head_valid  = (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= 1'b0;
      tail_q  <= 1'b0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= !tail_q;
      end
      if (pop) begin
        head_q <= !head_q;
      end
      count_q <= count_q + 2'(push) - 2'(pop);
    end
  end

  // The looked-up word lands in the head slot, which is never the slot of
  // a push: a head with lookup set is not popped, so the queue is not empty.
  logic lookup_back;

  always_ff @(posedge clk_i) begin
    if (push) begin
      slot_q[tail_q] <= uop_i;
    end
    if (lookup_back) begin
      slot_q[head_q].constant <= lookup_data_i;
      slot_q[head_q].lookup   <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Constant lookup
  // ---------------------------------------------------------------------------

  // A head that carries a table index asks the constant store once and waits
  // until the word is back; every other head goes on without delay.
  logic                  lookup_ask;
  logic                  lookup_wait_q;
  logic [LOOKUP_LAT-1:0] lookup_pipe_q;

  assign lookup_ask  = head_valid && head.lookup && !lookup_wait_q;
  assign lookup_back = lookup_pipe_q[LOOKUP_LAT-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_wait_q <= 1'b0;
      lookup_pipe_q <= '0;
    end else begin
      lookup_pipe_q <= {lookup_pipe_q[LOOKUP_LAT-2:0], lookup_ask};
      if (lookup_ask) begin
        lookup_wait_q <= 1'b1;
      end else if (lookup_back) begin
        lookup_wait_q <= 1'b0;
      end
    end
  end

  assign lookup_valid_o = lookup_ask;
  assign lookup_set_o   = head.set;
  assign lookup_index_o = head.constant[RP_TBL_IDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  // A micro-operation for the sub-unit that had the last one goes at once, so
  // transforms stream back to back. One for the other sub-unit waits until
  // both are idle. The cycle after a dispatch is not taken as idle, because
  // busy rises one cycle after the hand-over.
  owner_e owner_q;
  logic   sent_q;
  logic   head_is_ntt;
  owner_e head_owner;
  logic   both_idle;
  logic   may_send;

  assign head_is_ntt = head.op inside {LOP_NTT, LOP_INTT};
  assign head_owner = head_is_ntt ? OWNER_NTT : OWNER_EW;
  assign both_idle = !ntt_busy_i && !ew_busy_i && !sent_q;
  assign may_send = head_valid && !head.lookup && ((owner_q == head_owner) || both_idle);
  assign ntt_uop_valid_o = may_send && head_is_ntt;
  assign ew_uop_valid_o = may_send && !head_is_ntt;
  assign ntt_uop_o = head;
  assign ew_uop_o = head;
  assign pop = (ntt_uop_valid_o && ntt_uop_ready_i) || (ew_uop_valid_o && ew_uop_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= OWNER_NONE;
      sent_q  <= 1'b0;
    end else begin
      sent_q <= pop;
      if (pop) begin
        owner_q <= head_owner;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane requests, completions and errors
  // ---------------------------------------------------------------------------

  // The sub-units never overlap, so the muxes only pick the active one.
  assign lane_req_o = ntt_lane_req_i.valid ? ntt_lane_req_i : ew_lane_req_i;
  assign done_o     = ntt_done_i.valid ? ntt_done_i : ew_done_i;
  assign err_o      = ntt_err_i.valid ? ntt_err_i : ew_err_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  one_lane_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ntt_lane_req_i.valid && ew_lane_req_i.valid));

  done_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ntt_done_i.valid && ew_done_i.valid));

  err_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ntt_err_i.valid && ew_err_i.valid));

  ntt_tags_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ntt_lane_req_i.valid |-> ntt_lane_req_i.tag[15]);

  ew_tags_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ew_lane_req_i.valid |-> !ew_lane_req_i.tag[15]);

  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 2'(DEPTH));

  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> head_valid);

  switch_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pop && owner_q != head_owner) |-> (!ntt_busy_i && !ew_busy_i));

  sent_with_constant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ntt_uop_valid_o || ew_uop_valid_o) |-> !head.lookup);

  lookup_for_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_back |-> (head_valid && head.lookup && lookup_wait_q));

  one_lookup_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_ask |-> !lookup_wait_q && (lookup_pipe_q == '0));

  held_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ntt_uop_valid_o && !ntt_uop_ready_i) |=> ntt_uop_valid_o && $stable(
      ntt_uop_o
  ));
`endif

endmodule
