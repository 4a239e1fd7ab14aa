// =============================================================================
// rp_lane_ctrl.sv : lane queue choice, dispatch and lane request mux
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
    input  logic                                            walk_uop_valid_i,
    input  rp_pkg::rp_lane_uop_t                            walk_uop_i,
    output logic                                            walk_uop_ready_o,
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

  // cycles that a head may wait for the other sub-unit before the active one drains
  localparam int unsigned HANDOVER_WAIT = 2048;
  localparam int unsigned WAIT_W = $clog2(HANDOVER_WAIT + 1);

  // micro-operations of the program lane queue that a sub-unit may hold
  localparam int unsigned PROG_AHEAD = 3;

  // sources, the program lane queue first
  localparam int unsigned SOURCES = 2;
  localparam int unsigned PROG = 0;
  localparam int unsigned WALK = 1;

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_NTT,
    OWNER_EW
  } owner_e;

  // ---------------------------------------------------------------------------
  // Buffers of two micro-operations per source
  // ---------------------------------------------------------------------------

  // Registers cut the ready path from the sub-units back to the command unit.
  logic         [SOURCES-1:0]      in_valid;
  rp_lane_uop_t [SOURCES-1:0]      in_uop;
  logic         [SOURCES-1:0]      in_ready;
  rp_lane_uop_t                    slot_q     [SOURCES][DEPTH];
  logic         [SOURCES-1:0]      head_q;
  logic         [SOURCES-1:0]      tail_q;
  logic         [SOURCES-1:0][1:0] count_q;
  logic         [SOURCES-1:0]      push;
  logic         [SOURCES-1:0]      pop;
  rp_lane_uop_t [SOURCES-1:0]      head;
  logic         [SOURCES-1:0]      head_valid;

  assign in_valid[PROG] = uop_valid_i;
  assign in_uop[PROG]   = uop_i;
  assign uop_ready_o    = in_ready[PROG];

  assign in_valid[WALK] = walk_uop_valid_i;
  assign in_uop[WALK]   = walk_uop_i;
  assign walk_uop_ready_o = in_ready[WALK];

  for (genvar source = 0; source < SOURCES; source++) begin : g_buffer
    assign in_ready[source]   = (count_q[source] != 2'(DEPTH));
    assign push[source]       = in_valid[source] && in_ready[source];
    assign head[source]       = slot_q[source][head_q[source]];
    assign head_valid[source] = (count_q[source] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[source]  <= 1'b0;
        tail_q[source]  <= 1'b0;
        count_q[source] <= '0;
      end else begin
        if (push[source]) begin
          tail_q[source] <= !tail_q[source];
        end
        if (pop[source]) begin
          head_q[source] <= !head_q[source];
        end
        count_q[source] <= count_q[source] + 2'(push[source]) - 2'(pop[source]);
      end
    end
  end

  // The looked-up word lands in the program head slot, which is never the
  // slot of a push: a head with lookup set is not popped, so the buffer is
  // not empty.
  logic lookup_back;

  always_ff @(posedge clk_i) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (push[source]) begin
        slot_q[source][tail_q[source]] <= in_uop[source];
      end
    end
    if (lookup_back) begin
      slot_q[PROG][head_q[PROG]].constant <= lookup_data_i;
      slot_q[PROG][head_q[PROG]].lookup   <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Constant lookup
  // ---------------------------------------------------------------------------

  // Only programs push micro-operations with a table index, so the lookup
  // serves the program head alone. Every other head goes on without delay.
  logic                  lookup_ask;
  logic                  lookup_wait_q;
  logic [LOOKUP_LAT-1:0] lookup_pipe_q;

  assign lookup_ask  = head_valid[PROG] && head[PROG].lookup && !lookup_wait_q;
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
  assign lookup_set_o   = head[PROG].set;
  assign lookup_index_o = head[PROG].constant[RP_TBL_IDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Choice between the heads
  // ---------------------------------------------------------------------------

  // A head for the sub-unit that had the last dispatch may go at once, so
  // transforms stream back to back. One for the other sub-unit waits until
  // both are idle. The cycle after a dispatch is not taken as idle, because
  // busy rises one cycle after the hand-over.
  owner_e                     owner_q;
  logic                       sent_q;
  logic                       turn_q;
  logic                       both_idle;
  logic         [SOURCES-1:0] head_is_ntt;
  owner_e       [SOURCES-1:0] head_owner;
  logic         [SOURCES-1:0] waiting;
  logic         [SOURCES-1:0] eligible;
  logic         [SOURCES-1:0] grant;
  rp_lane_uop_t               sent;
  owner_e                     sent_owner;
  logic                       handover;
  logic                       offer_q;
  logic                       offer_walk_q;
  logic         [ WAIT_W-1:0] wait_q;
  logic                       drain;

  assign both_idle = !ntt_busy_i && !ew_busy_i && !sent_q;

  // Work held by each sub-unit, from dispatch to completion event. The
  // transform engine takes up to 16 transforms, so program work is held back
  // once its sub-unit holds PROG_AHEAD, to keep a later walked micro-operation
  // from waiting behind a long run of program transforms already dispatched.
  logic [4:0] ntt_open_q;
  logic [4:0] ew_open_q;
  logic       prog_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ntt_open_q <= '0;
      ew_open_q  <= '0;
    end else begin
      ntt_open_q <= ntt_open_q + 5'(ntt_uop_valid_o && ntt_uop_ready_i) - 5'(ntt_done_i.valid);
      ew_open_q  <= ew_open_q + 5'(ew_uop_valid_o && ew_uop_ready_i) - 5'(ew_done_i.valid);
    end
  end

  assign prog_room = ((head_owner[PROG] == OWNER_NTT) ? ntt_open_q : ew_open_q) < 5'(PROG_AHEAD);

  // The active sub-unit keeps the lanes while a head for it is there, so a run
  // of work pays one hand-over and not one per limb. A head that waits for the
  // other sub-unit for HANDOVER_WAIT cycles stops further dispatches to the
  // active one, which then drains, and only waiting heads may go.
  assign drain = (wait_q == WAIT_W'(HANDOVER_WAIT));

  for (genvar source = 0; source < SOURCES; source++) begin : g_head
    assign head_is_ntt[source] = head[source].op inside {LOP_NTT, LOP_INTT};
    assign head_owner[source] = head_is_ntt[source] ? OWNER_NTT : OWNER_EW;
    assign waiting[source] = head_valid[source] && (head_owner[source] != owner_q);
    assign eligible[source] = head_valid[source] && !head[source].lookup &&
                              (source == WALK || prog_room) &&
                              (drain ? (waiting[source] && both_idle) :
                                       ((owner_q == head_owner[source]) || both_idle));
  end

  // Two eligible heads take turns. A head offered and not yet taken stays
  // offered, so the sub-unit sees a stable request.
  always_comb begin
    grant = '0;
    if (offer_q) begin
      grant[offer_walk_q] = 1'b1;
    end else if (eligible[PROG] && eligible[WALK]) begin
      grant[turn_q] = 1'b1;
    end else begin
      grant = eligible;
    end
  end

  assign sent       = grant[WALK] ? head[WALK] : head[PROG];
  assign sent_owner = grant[WALK] ? head_owner[WALK] : head_owner[PROG];

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  logic send;

  assign send            = |grant;
  assign ntt_uop_valid_o = send && (sent_owner == OWNER_NTT);
  assign ew_uop_valid_o  = send && (sent_owner == OWNER_EW);
  assign ntt_uop_o       = sent;
  assign ew_uop_o        = sent;
  assign pop[PROG]       = grant[PROG] && (ntt_uop_valid_o ? ntt_uop_ready_i : ew_uop_ready_i);
  assign pop[WALK]       = grant[WALK] && (ntt_uop_valid_o ? ntt_uop_ready_i : ew_uop_ready_i);

  // The turn passes at a dispatch to the source that did not dispatch. The
  // wait counts while a head waits for the other sub-unit and restarts at
  // each hand-over.
  assign handover        = (|pop) && (sent_owner != owner_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q      <= OWNER_NONE;
      sent_q       <= 1'b0;
      turn_q       <= 1'(PROG);
      offer_q      <= 1'b0;
      offer_walk_q <= 1'b0;
      wait_q       <= '0;
    end else begin
      sent_q       <= |pop;
      offer_q      <= send && !(|pop);
      offer_walk_q <= grant[WALK];
      if (|pop) begin
        owner_q <= sent_owner;
        turn_q  <= !pop[WALK] ? 1'(WALK) : 1'(PROG);
      end
      if (handover || !(|waiting)) begin
        wait_q <= '0;
      end else if (!drain) begin
        wait_q <= wait_q + 1'b1;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q[PROG] <= 2'(DEPTH)) && (count_q[WALK] <= 2'(DEPTH)));

  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop & ~head_valid) == '0);

  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  switch_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((|pop) && owner_q != sent_owner) |-> (!ntt_busy_i && !ew_busy_i));

  // no sub-unit takes work while the other one holds the lanes
  ntt_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ntt_uop_valid_o |-> (owner_q == OWNER_NTT || both_idle));

  ew_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ew_uop_valid_o |-> (owner_q == OWNER_EW || both_idle));

  sent_with_constant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ntt_uop_valid_o || ew_uop_valid_o) |-> !sent.lookup);

  walked_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_uop_valid_i |-> (!walk_uop_i.lookup && walk_uop_i.hdr.wait_unit == UNIT_NONE));

  lookup_for_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_back |-> (head_valid[PROG] && head[PROG].lookup && lookup_wait_q));

  one_lookup_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_ask |-> !lookup_wait_q && (lookup_pipe_q == '0));

  held_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ntt_uop_valid_o && !ntt_uop_ready_i) |=> ntt_uop_valid_o && $stable(
      ntt_uop_o
  ));

  ew_held_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ew_uop_valid_o && !ew_uop_ready_i) |=> ew_uop_valid_o && $stable(
      ew_uop_o
  ));

  offer_on_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_q |-> head_valid[offer_walk_q]);

  // A preferred head that waits holds the turn until it goes.
  turn_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_valid[turn_q] && !pop[turn_q]) |=> ($past(
      turn_q
  ) == turn_q));

  // While the active sub-unit drains for a waiting head, nothing more is sent to it.
  drain_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (drain && !offer_q && send) |-> (sent_owner != owner_q));

  // Reference order per source: every micro-operation taken in leaves once,
  // in the order it came in, and the heads never hold one context between
  // them.
  localparam int unsigned REF_DEPTH = 4;

  rp_lane_uop_t       ref_q      [SOURCES] [REF_DEPTH];
  logic         [1:0] ref_head_q [SOURCES];
  logic         [1:0] ref_tail_q [SOURCES];
  logic         [2:0] ref_count_q[SOURCES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int source = 0; source < SOURCES; source++) begin
        ref_head_q[source]  <= '0;
        ref_tail_q[source]  <= '0;
        ref_count_q[source] <= '0;
      end
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (push[source]) begin
          ref_q[source][ref_tail_q[source]] <= in_uop[source];
          ref_tail_q[source] <= ref_tail_q[source] + 2'd1;
        end
        if (pop[source]) begin
          ref_head_q[source] <= ref_head_q[source] + 2'd1;
        end
        ref_count_q[source] <= ref_count_q[source] + 3'(push[source]) - 3'(pop[source]);
      end
    end
  end

  for (genvar source = 0; source < SOURCES; source++) begin : g_order
    rp_lane_uop_t expected;

    always_comb begin
      expected = ref_q[source][ref_head_q[source]];
      if (source == PROG && !head[source].lookup) begin
        expected.lookup   = 1'b0;
        expected.constant = head[source].constant;
      end
    end

    order_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop[source] |-> (ref_count_q[source] != '0) && (sent === expected));

    count_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 3'(count_q[source]) == ref_count_q[source]);
  end

  // Every dispatch completes once, on the sub-unit it went to.
  ntt_done_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ntt_done_i.valid |-> (ntt_open_q != '0));

  ew_done_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ew_done_i.valid |-> (ew_open_q != '0));

  ntt_open_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ntt_open_q <= 5'd16);

  heads_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_valid[PROG] && head_valid[WALK]) |-> (head[PROG].hdr.ctx != head[WALK].hdr.ctx));
`endif

endmodule
