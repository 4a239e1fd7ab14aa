// =============================================================================
// rp_uop_table.sv : in-order micro-operation table of a unit
// =============================================================================

module rp_uop_table #(
    parameter  int unsigned UOPS    = 4,
    parameter  type         entry_t = logic,
    localparam int unsigned UOP_W   = $clog2(UOPS)
) (
    input  logic               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               valid_i,
    input  entry_t             entry_i,
    input  logic   [ UOPS-1:0] conflict_i,
    output logic               ready_o,
    output logic               push_o,
    input  logic               retire_i,
    input  logic               issue_done_i,
    output entry_t             table_o     [UOPS],
    output logic   [ UOPS-1:0] depends_o   [UOPS],
    output logic   [UOP_W-1:0] head_o,
    output logic   [UOP_W-1:0] tail_o,
    output logic   [UOP_W-1:0] issue_o,
    output logic   [  UOP_W:0] count_o,
    output logic   [  UOP_W:0] unissued_o
);

  entry_t             table_q          [UOPS];
  logic   [ UOPS-1:0] depends_q        [UOPS];
  logic   [UOP_W-1:0] head_q;
  logic   [UOP_W-1:0] tail_q;
  logic   [UOP_W-1:0] issue_q;
  logic   [  UOP_W:0] count_q;
  logic   [  UOP_W:0] unissued_q;
  logic   [ UOPS-1:0] live;
  logic   [ UOPS-1:0] incoming_depends;
  logic               push;

  assign ready_o = (count_q < (UOP_W + 1)'(UOPS));
  assign push    = valid_i && ready_o;
  assign push_o  = push;

  // ---------------------------------------------------------------------------
  // Dependencies
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int unsigned offset = 0; offset < UOPS; offset++) begin
      live[UOP_W'(head_q+UOP_W'(offset))] = (offset < 32'(count_q));
    end
  end

  // The unit compares the new sources with the destination of every slot. A
  // slot that retires in this cycle or is skipped holds no pending write.
  always_comb begin
    for (int unsigned slot = 0; slot < UOPS; slot++) begin
      incoming_depends[slot] = live[slot] && !(retire_i && UOP_W'(slot) == head_q)
          && !table_q[slot].skip && !entry_i.skip && conflict_i[slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Entries and pointers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (push) begin
      table_q[tail_q] <= entry_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      tail_q     <= '0;
      issue_q    <= '0;
      count_q    <= '0;
      unissued_q <= '0;
      for (int unsigned slot = 0; slot < UOPS; slot++) begin
        depends_q[slot] <= '0;
      end
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (retire_i) begin
        head_q <= head_q + 1'b1;
      end
      if (issue_done_i) begin
        issue_q <= issue_q + 1'b1;
      end
      count_q    <= count_q + (UOP_W + 1)'(push) - (UOP_W + 1)'(retire_i);
      unissued_q <= unissued_q + (UOP_W + 1)'(push) - (UOP_W + 1)'(issue_done_i);
      for (int unsigned slot = 0; slot < UOPS; slot++) begin
        if (retire_i) begin
          depends_q[slot][head_q] <= 1'b0;
        end
      end
      if (push) begin
        depends_q[tail_q] <= incoming_depends;
      end
    end
  end

  assign table_o    = table_q;
  assign depends_o  = depends_q;
  assign head_o     = head_q;
  assign tail_o     = tail_q;
  assign issue_o    = issue_q;
  assign count_o    = count_q;
  assign unissued_o = unissued_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  table_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q <= (UOP_W + 1)'(UOPS)) && (unissued_q <= count_q));

  retire_with_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_i |-> (count_q != '0));

  issue_with_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_done_i |-> (unissued_q != '0));

  no_dependency_on_self :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !incoming_depends[tail_q]);
`endif

endmodule
