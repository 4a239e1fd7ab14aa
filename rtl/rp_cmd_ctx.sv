// =============================================================================
// rp_cmd_ctx.sv : per-context event counters and errors
// =============================================================================

module rp_cmd_ctx
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    localparam int unsigned EVT_UNITS = RP_UNITS - 1
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     alloc_i,
    input  logic         [RP_CTX_W-1:0]                              alloc_ctx_i,
    input  logic                                                     alloc_expanded_i,
    input  logic         [  RP_CTX-1:0]                              alloc_parents_i,
    input  logic         [RP_EVT_W-1:0]                              alloc_exchanges_i,
    input  rp_err_code_e                                             alloc_error_i,
    input  logic                                                     emit_i,
    input  logic         [RP_CTX_W-1:0]                              emit_ctx_i,
    input  rp_unit_e                                                 emit_unit_i,
    input  logic         [RP_EVT_W-1:0]                              emit_events_i,
    input  logic                                                     emit_last_i,
    input  logic                                                     row_emit_i,
    input  logic         [RP_CTX_W-1:0]                              row_emit_ctx_i,
    input  logic                                                     row_emit_last_i,
    input  logic                                                     lane_emit_i,
    input  logic         [RP_CTX_W-1:0]                              lane_emit_ctx_i,
    input  logic                                                     lane_emit_last_i,
    input  logic                                                     close_i,
    input  logic         [RP_CTX_W-1:0]                              close_ctx_i,
    input  logic                                                     finish_i,
    input  logic         [RP_CTX_W-1:0]                              finish_ctx_i,
    input  rp_err_t                                                  fail_i,
    input  rp_invalid_e                                              fail_detail_i,
    input  rp_done_t     [RP_UNITS-1:0]                              done_i,
    input  rp_err_t      [RP_UNITS-1:0]                              err_i,
    input  logic                                                     free_i,
    input  logic         [RP_CTX_W-1:0]                              free_ctx_i,
    output logic         [  RP_CTX-1:0]                              complete_o,
    output logic         [  RP_CTX-1:0]                              poisoned_o,
    output logic         [  RP_CTX-1:0]                              tainted_o,
    output logic         [  RP_CTX-1:0]                              settled_o,
    output rp_err_code_e [  RP_CTX-1:0]                              error_o,
    output rp_invalid_e  [  RP_CTX-1:0]                              detail_o,
    output logic         [  RP_CTX-1:0][EVT_UNITS-1:0][RP_EVT_W-1:0] done_count_o
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic         [RP_CTX-1:0]                              busy_q;
  logic         [RP_CTX-1:0]                              expanded_q;
  rp_err_code_e [RP_CTX-1:0]                              error_q;
  rp_invalid_e  [RP_CTX-1:0]                              detail_q;  // key record checks
  logic         [RP_CTX-1:0][EVT_UNITS-1:0][RP_EVT_W-1:0] emitted_q;
  logic         [RP_CTX-1:0][EVT_UNITS-1:0][RP_EVT_W-1:0] done_q;

  // ---------------------------------------------------------------------------
  // Outcome of the writer of the source
  // ---------------------------------------------------------------------------

  // A transform that issued while the writer of its source was in flight is
  // poisoned by that writer's failure, as it would have been had it waited.
  // The writer is watched until it frees, and a failure of its own writer
  // passes on the same way. A context frees only once its writer has freed,
  // because its taint is final from then on.
  logic         [RP_CTX-1:0][   RP_CTX-1:0]               parents_q;
  logic         [RP_CTX-1:0]                              tainted_q;
  logic         [RP_CTX-1:0]                              failing;
  logic         [RP_CTX-1:0]                              freeing;

  always_comb begin
    for (int ctx = 0; ctx < RP_CTX; ctx++) begin
      failing[ctx] = busy_q[ctx] && ((error_q[ctx] != ERR_NONE) || tainted_q[ctx]);
    end
    freeing = free_i ? (RP_CTX'(1) << free_ctx_i) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parents_q <= '0;
      tainted_q <= '0;
    end else begin
      for (int ctx = 0; ctx < RP_CTX; ctx++) begin
        if (alloc_i && 32'(alloc_ctx_i) == ctx) begin
          parents_q[ctx] <= alloc_parents_i & ~freeing;
          tainted_q[ctx] <= (alloc_parents_i & failing) != '0;
        end else begin
          parents_q[ctx] <= parents_q[ctx] & ~freeing;
          if ((parents_q[ctx] & failing) != '0) begin
            tainted_q[ctx] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and errors
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      expanded_q <= '0;
      error_q    <= {RP_CTX{ERR_NONE}};
      detail_q   <= {RP_CTX{INV_NONE}};
      emitted_q  <= '0;
      done_q     <= '0;
    end else begin
      for (int ctx = 0; ctx < RP_CTX; ctx++) begin
        rp_err_code_e first;

        // counters; loads and stores emit on their own port only, and walked
        // lane work on its own port beside the programs of other contexts
        for (int unit = 0; unit < EVT_UNITS; unit++) begin
          if (unit == 32'(UNIT_DMA_CT)) begin
            if (row_emit_i && 32'(row_emit_ctx_i) == ctx) begin
              emitted_q[ctx][unit] <= emitted_q[ctx][unit] + 1'b1;
            end
          end else if (unit == 32'(UNIT_LANE) && lane_emit_i && 32'(lane_emit_ctx_i) == ctx) begin
            emitted_q[ctx][unit] <= emitted_q[ctx][unit] + 1'b1;
          end else if (emit_i && 32'(emit_ctx_i) == ctx && 32'(emit_unit_i) == unit) begin
            emitted_q[ctx][unit] <= emitted_q[ctx][unit] + emit_events_i;
          end
          if (done_i[unit].valid && 32'(done_i[unit].ctx) == ctx) begin
            done_q[ctx][unit] <= done_q[ctx][unit] + 1'b1;
          end
        end
        if ((emit_i && emit_last_i && 32'(emit_ctx_i) == ctx) ||
            (row_emit_i && row_emit_last_i && 32'(row_emit_ctx_i) == ctx) ||
            (lane_emit_i && lane_emit_last_i && 32'(lane_emit_ctx_i) == ctx) ||
            (close_i && 32'(close_ctx_i) == ctx) || (finish_i && 32'(finish_ctx_i) == ctx)) begin
          expanded_q[ctx] <= 1'b1;
        end

        // first error of the context; the key record comes before any unit
        first = ERR_NONE;
        for (int unit = EVT_UNITS - 1; unit >= 0; unit--) begin
          if (err_i[unit].valid && 32'(err_i[unit].ctx) == ctx && err_i[unit].code != ERR_NONE) begin
            first = err_i[unit].code;
          end
        end
        if (fail_i.valid && 32'(fail_i.ctx) == ctx) begin
          first = fail_i.code;
        end
        if (error_q[ctx] == ERR_NONE && busy_q[ctx]) begin
          error_q[ctx] <= first;
          if (fail_i.valid && 32'(fail_i.ctx) == ctx) begin
            detail_q[ctx] <= fail_detail_i;
          end
        end

        // free, then allocate
        if (free_i && 32'(free_ctx_i) == ctx) begin
          busy_q[ctx] <= 1'b0;
        end
        // the exchanges of a link context count as emitted from the start,
        // and a command that fails on this tile runs skipped to end them
        if (alloc_i && 32'(alloc_ctx_i) == ctx) begin
          busy_q[ctx]                     <= 1'b1;
          expanded_q[ctx]                 <= alloc_expanded_i;
          error_q[ctx]                    <= alloc_error_i;
          detail_q[ctx]                   <= INV_NONE;
          emitted_q[ctx]                  <= '0;
          emitted_q[ctx][UNIT_LINK_RX]    <= alloc_exchanges_i;
          done_q[ctx]                     <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int ctx = 0; ctx < RP_CTX; ctx++) begin
      complete_o[ctx] = busy_q[ctx] && expanded_q[ctx] && (emitted_q[ctx] == done_q[ctx]);
      poisoned_o[ctx] = (error_q[ctx] != ERR_NONE) || tainted_q[ctx];
      settled_o[ctx]  = (parents_q[ctx] == '0);
    end
  end

  assign tainted_o    = tainted_q;
  assign error_o      = error_q;
  assign detail_o     = detail_q;
  assign done_count_o = done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  function automatic logic error_reported(int ctx);
    logic hit;
    hit = 1'b0;
    for (int unit = 0; unit < EVT_UNITS; unit++) begin
      hit |= err_i[unit].valid && 32'(err_i[unit].ctx) == ctx;
    end
    return hit;
  endfunction

  for (genvar unit = 0; unit < EVT_UNITS; unit++) begin : g_check
    done_after_emit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_i[unit].valid |->
        (busy_q[done_i[unit].ctx] &&
         done_q[done_i[unit].ctx][unit] < emitted_q[done_i[unit].ctx][unit]));
    error_on_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_i[unit].valid |-> busy_q[err_i[unit].ctx]);
  end
  for (genvar ctx = 0; ctx < RP_CTX; ctx++) begin : g_ctx
    for (genvar unit = 0; unit < EVT_UNITS; unit++) begin : g_unit
      never_underflow :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_q[ctx][unit] <= emitted_q[ctx][unit]);
    end
    emit_on_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (emit_i && 32'(emit_ctx_i) == ctx) |-> (busy_q[ctx] && !expanded_q[ctx]));
    row_emit_on_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (row_emit_i && 32'(row_emit_ctx_i) == ctx) |->
        (busy_q[ctx] && !expanded_q[ctx] && !(emit_i && emit_ctx_i == row_emit_ctx_i)));
    lane_emit_on_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lane_emit_i && 32'(lane_emit_ctx_i) == ctx) |->
        (busy_q[ctx] && !expanded_q[ctx] && !(emit_i && emit_ctx_i == lane_emit_ctx_i) &&
         !(row_emit_i && row_emit_ctx_i == lane_emit_ctx_i)));
    close_on_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (close_i && 32'(close_ctx_i) == ctx) |->
        (busy_q[ctx] && !expanded_q[ctx] && emitted_q[ctx] == '0));
    free_complete :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_i && 32'(free_ctx_i) == ctx) |-> complete_o[ctx] && settled_o[ctx]);
    error_before_complete :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (error_reported(ctx) || (fail_i.valid && 32'(fail_i.ctx) == ctx)) |-> !complete_o[ctx]);
    outcome_final :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (complete_o[ctx] && !(free_i && 32'(free_ctx_i) == ctx)) |=>
        $stable(error_q[ctx]) && $stable(detail_q[ctx]));
    settled_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (busy_q[ctx] && settled_o[ctx] && !(alloc_i && 32'(alloc_ctx_i) == ctx)) |=> settled_o[ctx]);
    alloc_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (alloc_i && 32'(alloc_ctx_i) == ctx) |-> !busy_q[ctx]);
    parents_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (parents_q[ctx] & ~busy_q) == '0);
    parents_of_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q[ctx] |-> (parents_q[ctx] == '0));
    complete_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (complete_o[ctx] && !(free_i && 32'(free_ctx_i) == ctx)) |=> complete_o[ctx]);
    taint_final :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (busy_q[ctx] && parents_q[ctx] == '0 && !(alloc_i && 32'(alloc_ctx_i) == ctx)) |=>
        $stable(tainted_q[ctx]));
  end
  complete_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (complete_o & ~busy_q) == '0);
  parents_at_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> ((alloc_parents_i & ~busy_q) == '0) && !alloc_parents_i[alloc_ctx_i]);
  no_row_emit_on_main :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_i |-> (emit_unit_i != UNIT_DMA_CT));
  finish_on_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish_i |-> (busy_q[finish_ctx_i] && !expanded_q[finish_ctx_i] && !(emit_i && emit_ctx_i == finish_ctx_i)));
  close_with_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_i |-> (fail_i.valid && fail_i.ctx == close_ctx_i && fail_i.code != ERR_NONE));
  no_done_on_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !done_i[UNIT_NONE].valid && !err_i[UNIT_NONE].valid);
`endif

endmodule
