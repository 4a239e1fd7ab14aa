// =============================================================================
// rp_link_ctx.sv : receive contexts and exchange events of the link
// =============================================================================

module rp_link_ctx
  import rp_pkg::*;
#(
    localparam int unsigned ORDINAL_W = 6
) (
    input  logic                          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          on_i,
    input  logic                          open_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // open_valid_i qualifies the open
    input  rp_link_open_t                 open_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [RP_PSEQ_W-1:0] lookup_seq_i,
    output logic                          lookup_hit_o,
    output logic          [ RP_CTX_W-1:0] lookup_ctx_o,
    output logic          [         15:0] lookup_tag_o,
    output logic                          lookup_failed_o,
    output logic          [  RP_XCHG_W:0] lookup_xchgs_o,
    output logic          [  RP_XCHG-1:0] lookup_pend_o,
    output logic          [ RP_ROW_W-1:0] lookup_base_o,
    output logic          [ RP_ROW_W-1:0] lookup_rows_o,
    input  logic                          arrive_i,
    input  logic          [ RP_CTX_W-1:0] arrive_ctx_i,
    input  logic          [RP_XCHG_W-1:0] arrive_xchg_i,
    input  logic                          poison_i,
    input  logic          [ RP_CTX_W-1:0] poison_ctx_i,
    input  logic                          ecc_i,
    input  logic          [ RP_CTX_W-1:0] ecc_ctx_i,
    input  logic                          write_busy_i,
    input  logic                          send_push_i,
    input  logic          [ RP_CTX_W-1:0] send_push_ctx_i,
    input  logic                          send_done_i,
    input  logic          [ RP_CTX_W-1:0] send_done_ctx_i,
    input  logic          [ RP_CTX_W-1:0] tx_ctx_i,
    output logic          [RP_PSEQ_W-1:0] tx_seq_o,
    output logic          [         15:0] tx_tag_o,
    output logic          [ORDINAL_W-1:0] tx_ordinal_o,
    output logic          [   RP_CTX-1:0] tainted_o,
    output logic          [   RP_CTX-1:0] owed_o,
    output rp_done_t                      rx_done_o,
    output rp_err_t                       rx_err_o
);

  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SENDS_W = 5;

  typedef logic [RP_CTX_W-1:0] ctx_t;
  typedef logic [RP_XCHG_W:0] count_t;
  typedef logic [ORDINAL_W-1:0] ordinal_t;

  // ---------------------------------------------------------------------------
  // Context records
  // ---------------------------------------------------------------------------
  // A record stays readable after its last event until the context opens
  // again, so a stray packet of its n is still told from one of a later n.
  // Errors are given only while the command can still take them: events
  // outstanding or a send of it in the unit.

  logic     [ RP_CTX-1:0]                record_q;
  logic     [ RP_CTX-1:0]                active_q;
  logic     [ RP_CTX-1:0]                ended_q;
  logic     [ RP_CTX-1:0]                tainted_q;
  logic     [ RP_CTX-1:0]                failed_q;
  logic     [ RP_CTX-1:0]                poison_due_q;
  logic     [ RP_CTX-1:0]                poison_sent_q;
  logic     [ RP_CTX-1:0]                link_due_q;
  logic     [ RP_CTX-1:0]                link_sent_q;
  logic     [ RP_CTX-1:0][RP_PSEQ_W-1:0] seq_q;
  logic     [ RP_CTX-1:0][         15:0] tag_q;
  ordinal_t [ RP_CTX-1:0]                ordinal_q;
  count_t   [ RP_CTX-1:0]                xchgs_q;
  count_t   [ RP_CTX-1:0]                next_q;
  logic     [ RP_CTX-1:0][  RP_XCHG-1:0] pend_q;
  logic     [ RP_CTX-1:0][ RP_ROW_W-1:0] base_q;
  logic     [ RP_CTX-1:0][ RP_ROW_W-1:0] rows_q;
  logic     [ RP_CTX-1:0][  SENDS_W-1:0] sends_q;
  logic     [  SLOTS-1:0]                map_valid_q;
  ctx_t     [  SLOTS-1:0]                map_ctx_q;

  logic                                  on_q;
  logic                                  on_fall;
  ordinal_t                              next_ordinal_q;
  logic     [  RP_XCHG-1:0]              open_mask;
  logic     [ RP_CTX-1:0]                emit;
  logic     [ RP_CTX-1:0]                emit_last;
  logic     [ RP_CTX-1:0]                err_link;
  logic     [ RP_CTX-1:0]                err_poison;

  assign on_fall = on_q && !on_i;

  // exchange ordinal: opens counted from 0 while the link is on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_q           <= 1'b0;
      next_ordinal_q <= '0;
    end else begin
      on_q <= on_i;
      if (!on_i) begin
        next_ordinal_q <= '0;
      end else if (open_valid_i) begin
        next_ordinal_q <= next_ordinal_q + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned xchg = 0; xchg < RP_XCHG; xchg++) begin
      open_mask[xchg] = (count_t'(xchg) < open_i.xchgs);
    end
  end

  // ---------------------------------------------------------------------------
  // Record updates
  // ---------------------------------------------------------------------------

  for (genvar ctx = 0; ctx < RP_CTX; ctx++) begin : g_ctx
    logic opening;
    logic own_poison;

    assign opening    = open_valid_i && (open_i.ctx == ctx_t'(ctx));
    assign own_poison = poison_i && (poison_ctx_i == ctx_t'(ctx));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record_q[ctx]      <= 1'b0;
        active_q[ctx]      <= 1'b0;
        ended_q[ctx]       <= 1'b0;
        tainted_q[ctx]     <= 1'b0;
        poison_due_q[ctx]  <= 1'b0;
        poison_sent_q[ctx] <= 1'b0;
        link_due_q[ctx]    <= 1'b0;
        link_sent_q[ctx]   <= 1'b0;
        next_q[ctx]        <= '0;
        pend_q[ctx]        <= '0;
        sends_q[ctx]       <= '0;
      end else if (opening) begin
        record_q[ctx]      <= 1'b1;
        active_q[ctx]      <= 1'b1;
        ended_q[ctx]       <= !on_i;
        tainted_q[ctx]     <= open_i.failed;
        poison_due_q[ctx]  <= 1'b0;
        poison_sent_q[ctx] <= 1'b0;
        link_due_q[ctx]    <= !on_i;
        link_sent_q[ctx]   <= 1'b0;
        next_q[ctx]        <= '0;
        pend_q[ctx]        <= open_i.expect_mask & open_mask;
        sends_q[ctx]       <= sends_q[ctx] + SENDS_W'(send_push_i && (send_push_ctx_i == ctx_t'(ctx)))
                              - SENDS_W'(send_done_i && (send_done_ctx_i == ctx_t'(ctx)));
      end else begin
        if (on_fall && record_q[ctx]) begin
          ended_q[ctx]    <= 1'b1;
          link_due_q[ctx] <= 1'b1;
        end
        if (arrive_i && (arrive_ctx_i == ctx_t'(ctx))) begin
          pend_q[ctx][arrive_xchg_i] <= 1'b0;
        end
        if (own_poison) begin
          poison_due_q[ctx] <= 1'b1;
        end
        if (ecc_i && (ecc_ctx_i == ctx_t'(ctx))) begin
          tainted_q[ctx] <= 1'b1;
        end
        if (emit[ctx]) begin
          next_q[ctx] <= next_q[ctx] + 1'b1;
          if (emit_last[ctx]) begin
            active_q[ctx] <= 1'b0;
          end
        end
        if (err_link[ctx]) begin
          link_sent_q[ctx] <= 1'b1;
        end
        if (err_poison[ctx]) begin
          poison_sent_q[ctx] <= 1'b1;
        end
        sends_q[ctx] <= sends_q[ctx] + SENDS_W'(send_push_i && (send_push_ctx_i == ctx_t'(ctx)))
                        - SENDS_W'(send_done_i && (send_done_ctx_i == ctx_t'(ctx)));
      end
    end

    always_ff @(posedge clk_i) begin
      if (opening) begin
        failed_q[ctx]  <= open_i.failed;
        seq_q[ctx]     <= open_i.seq;
        tag_q[ctx]     <= open_i.tag;
        ordinal_q[ctx] <= next_ordinal_q;
        xchgs_q[ctx]   <= open_i.xchgs;
        base_q[ctx]    <= open_i.base_row;
        rows_q[ctx]    <= open_i.xchg_rows;
      end
    end
  end

  // sequence map: the commands in flight have distinct n mod 16
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q <= '0;
    end else if (open_valid_i) begin
      map_valid_q[SLOT_W'(open_i.seq)] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_valid_i) begin
      map_ctx_q[SLOT_W'(open_i.seq)] <= open_i.ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------

  logic [SLOT_W-1:0] lookup_slot;
  ctx_t              lookup_ctx;

  assign lookup_slot     = SLOT_W'(lookup_seq_i);
  assign lookup_ctx      = map_ctx_q[lookup_slot];
  assign lookup_hit_o    = map_valid_q[lookup_slot] && record_q[lookup_ctx] && (seq_q[lookup_ctx] == lookup_seq_i);
  assign lookup_ctx_o    = lookup_ctx;
  assign lookup_tag_o    = tag_q[lookup_ctx];
  assign lookup_failed_o = failed_q[lookup_ctx];
  assign lookup_xchgs_o  = xchgs_q[lookup_ctx];
  assign lookup_pend_o   = pend_q[lookup_ctx];
  assign lookup_base_o   = base_q[lookup_ctx];
  assign lookup_rows_o   = rows_q[lookup_ctx];

  assign tx_seq_o        = seq_q[tx_ctx_i];
  assign tx_tag_o        = tag_q[tx_ctx_i];
  assign tx_ordinal_o    = ordinal_q[tx_ctx_i];
  assign tainted_o       = tainted_q;

  // ---------------------------------------------------------------------------
  // Errors owed
  // ---------------------------------------------------------------------------

  logic [RP_CTX-1:0] owed_q;
  logic [RP_CTX-1:0] alive;

  always_comb begin
    for (int unsigned ctx = 0; ctx < RP_CTX; ctx++) begin
      owed_q[ctx] = (poison_due_q[ctx] && !poison_sent_q[ctx]) || (link_due_q[ctx] && !link_sent_q[ctx]);
      alive[ctx]  = active_q[ctx] || (sends_q[ctx] != '0);
      // events of this cycle count at once, so no last event overtakes them
      owed_o[ctx] = owed_q[ctx] || (poison_i && (poison_ctx_i == ctx_t'(ctx)))
                    || (on_fall && record_q[ctx]);
    end
  end

  // ---------------------------------------------------------------------------
  // Exchange events
  // ---------------------------------------------------------------------------
  // Readiness is registered, so a context that has just given an event sits
  // out one cycle while its next exchange is looked at.

  logic [RP_CTX-1:0] ready_q;
  logic [RP_CTX-1:0] last_q;
  logic [RP_CTX-1:0] emit_q;
  logic [RP_CTX-1:0] can_emit;
  ctx_t              emit_ptr_q;
  rp_done_t          done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      last_q  <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < RP_CTX; ctx++) begin
        ready_q[ctx] <= active_q[ctx] && (next_q[ctx] < xchgs_q[ctx])
                        && (ended_q[ctx] ? !write_busy_i : !pend_q[ctx][RP_XCHG_W'(next_q[ctx])]);
        last_q[ctx]  <= (next_q[ctx] + 1'b1 == xchgs_q[ctx]);
      end
    end
  end

  assign can_emit = ready_q & ~emit_q & ~(last_q & owed_o);

  function automatic logic [RP_CTX-1:0] pick_after(logic [RP_CTX-1:0] request, ctx_t last);
    logic [RP_CTX-1:0] rotated;
    logic [RP_CTX-1:0] first;
    rotated = (request >> (32'(last) + 1)) | (request << (RP_CTX - 32'(last) - 1));
    first   = rotated & (~rotated + 1'b1);
    return (first << (32'(last) + 1)) | (first >> (RP_CTX - 32'(last) - 1));
  endfunction

  function automatic ctx_t index_of(logic [RP_CTX-1:0] onehot);
    ctx_t index = '0;
    for (int unsigned ctx = 0; ctx < RP_CTX; ctx++) begin
      if (onehot[ctx]) begin
        index = index | ctx_t'(ctx);
      end
    end
    return index;
  endfunction

  assign emit      = pick_after(can_emit, emit_ptr_q);
  assign emit_last = emit & last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q     <= '0;
      emit_ptr_q <= '0;
      done_q     <= '0;
    end else begin
      emit_q       <= emit;
      done_q.valid <= |emit;
      done_q.ctx   <= index_of(emit);
      if (|emit) begin
        emit_ptr_q <= index_of(emit);
      end
    end
  end

  assign rx_done_o = done_q;

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------

  logic [RP_CTX-1:0] err_ready_q;
  logic [RP_CTX-1:0] err_link_q;
  logic [RP_CTX-1:0] err_emit_q;
  logic [RP_CTX-1:0] err_emit;
  ctx_t              err_ptr_q;
  rp_err_t           err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_ready_q <= '0;
      err_link_q  <= '0;
    end else begin
      err_ready_q <= record_q & owed_q & alive;
      err_link_q  <= link_due_q & ~link_sent_q;
    end
  end

  assign err_emit   = pick_after(err_ready_q & ~err_emit_q, err_ptr_q);
  assign err_link   = err_emit & err_link_q;
  assign err_poison = err_emit & ~err_link_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_emit_q <= '0;
      err_ptr_q  <= '0;
      err_q      <= '0;
    end else begin
      err_emit_q   <= err_emit;
      err_q.valid  <= |err_emit;
      err_q.ctx    <= index_of(err_emit);
      err_q.code   <= (|err_link) ? ERR_LINK : ERR_POISON;
      if (|err_emit) begin
        err_ptr_q <= index_of(err_emit);
      end
    end
  end

  assign rx_err_o = err_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // a context opens again only after its last event and its last send
  open_of_idle_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_i |-> (!active_q[open_i.ctx]
    && (sends_q[open_i.ctx] == SENDS_W'(send_done_i && (send_done_ctx_i == open_i.ctx)))));

  open_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_i |-> ((open_i.xchgs != '0) && (open_i.xchgs <= count_t'(RP_XCHG))));

  // the commands in flight hold distinct n mod 16
  open_of_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_i |-> !(map_valid_q[SLOT_W'(open_i.seq)] && active_q[map_ctx_q[SLOT_W'(open_i.seq)]]));

  one_event_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(emit) && $onehot0(err_emit));

  sends_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_done_i |-> (sends_q[send_done_ctx_i] != '0));

  event_of_open_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|emit) |-> ((active_q & emit) == emit));

  // no error follows the last event of a context that has no send left
  error_while_alive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|err_emit) |-> ((alive & err_emit) == err_emit));

  // exactly xchgs events for every open
  for (genvar ctx = 0; ctx < RP_CTX; ctx++) begin : g_event_count
    event_count_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (open_valid_i && (open_i.ctx == ctx_t'(ctx)))
      |-> (!record_q[ctx] || (!active_q[ctx] && (next_q[ctx] == xchgs_q[ctx]))));
  end
`endif

endmodule
