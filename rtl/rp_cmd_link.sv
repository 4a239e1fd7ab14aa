// =============================================================================
// rp_cmd_link.sv : link context opens and the HALT_AT stop
// =============================================================================

module rp_cmd_link
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // tile, count, enable and base go to the fetch
    input  rp_link_cfg_t                link_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [RP_PSEQ_W-1:0] seq_offset_i,
    output logic         [RP_PSEQ_W-1:0] seq_next_o,
    input  rp_ring_cfg_t                ring_i,
    output rp_ring_cfg_t                ring_o,
    input  logic                        issue_i,
    input  logic         [RP_CTX_W-1:0] issue_ctx_i,
    input  rp_cmd_open_t                cand_open_i,
    output logic                        open_free_o,
    output rp_link_open_t               link_open_o,
    input  logic                        link_open_ready_i
);

  // ---------------------------------------------------------------------------
  // HALT_AT
  // ---------------------------------------------------------------------------

  // Commands issue in ring order, so the issue count is the index of the next
  // descriptor to issue. From HALT_AT on (a free-running count, compared by the
  // sign of the distance) the engine acts as halted.
  logic [31:0] issued_q;
  logic [31:0] halt_at_q;
  logic [31:0] halt_at_less_q;
  logic        at_halt_q;
  logic [31:0] halt_left;
  logic [31:0] halt_left_less;

  assign halt_left      = halt_at_q - issued_q;
  assign halt_left_less = halt_at_less_q - issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q       <= '0;
      halt_at_q      <= '0;
      halt_at_less_q <= '0;
      at_halt_q      <= 1'b0;
    end else begin
      halt_at_q      <= link_cfg_i.halt_at;
      halt_at_less_q <= link_cfg_i.halt_at - 32'd1;
      if (issue_i) begin
        issued_q <= issued_q + 32'd1;
      end
      at_halt_q <= link_cfg_i.halt_at_en &&
                   (issue_i ? (halt_left_less[31] || halt_left_less == '0) : (halt_left[31] || halt_left == '0));
    end
  end

  // SEQ_NEXT: n of the next descriptor to issue, which is that of HALT_AT
  // once the engine stops there
  assign seq_next_o = seq_offset_i + issued_q[RP_PSEQ_W-1:0];

  always_comb begin
    ring_o      = ring_i;
    ring_o.halt = ring_i.halt || at_halt_q;
  end

  // ---------------------------------------------------------------------------
  // Opens
  // ---------------------------------------------------------------------------

  // One open is held at a time. A command that exchanges issues only while
  // the register is free, so opens leave in issue order.
  rp_link_open_t open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (issue_i && cand_open_i.opens) begin
      open_q.valid     <= 1'b1;
      open_q.ctx       <= issue_ctx_i;
      open_q.seq       <= cand_open_i.seq;
      open_q.tag       <= cand_open_i.tag;
      open_q.failed    <= cand_open_i.failed;
      open_q.xchgs     <= cand_open_i.xchgs;
      open_q.expect_mask <= cand_open_i.expect_mask;
      open_q.base_row  <= cand_open_i.base_row;
      open_q.xchg_rows <= cand_open_i.xchg_rows;
    end else if (link_open_ready_i) begin
      open_q.valid <= 1'b0;
    end
  end

  assign open_free_o = !open_q.valid;
  assign link_open_o = open_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  open_into_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_i && cand_open_i.opens) |-> !open_q.valid);
  open_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (link_open_o.valid && !link_open_ready_i) |=> (link_open_o.valid && $stable(link_open_o)));
  open_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    link_open_o.valid |-> (link_open_o.xchgs != '0 && 32'(link_open_o.xchgs) <= RP_XCHG &&
                           (link_open_o.expect_mask >> link_open_o.xchgs) == '0));
  no_issue_at_halt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_halt_q |-> !issue_i);
`endif

endmodule
