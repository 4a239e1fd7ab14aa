// =============================================================================
// rp_cmd_queue.sv : in-order micro-operation queue of one unit
// =============================================================================

module rp_cmd_queue
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter  int unsigned DEPTH     = 16,
    parameter  int unsigned BODY_W    = 64,
    localparam int unsigned EVT_UNITS = RP_UNITS - 1
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  push_i,
    input  rp_uop_hdr_t                                           push_hdr_i,
    input  logic        [BODY_W-1:0]                              push_body_i,
    output logic                                                  push_ready_o,
    input  logic        [RP_CTX-1:0]                              poisoned_i,
    input  logic        [RP_CTX-1:0][EVT_UNITS-1:0][RP_EVT_W-1:0] done_count_i,
    output logic                                                  uop_valid_o,
    output rp_uop_hdr_t                                           uop_hdr_o,
    output logic        [BODY_W-1:0]                              uop_body_o,
    input  logic                                                  uop_ready_i
);

  typedef struct packed {
    rp_uop_hdr_t       hdr;
    logic [BODY_W-1:0] body;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  entry_t push_entry;
  entry_t head;
  logic   head_valid;
  logic   pop;

  assign push_entry.hdr  = push_hdr_i;
  assign push_entry.body = push_body_i;

  rp_cmd_fifo #(
      .DEPTH (DEPTH),
      .data_t(entry_t)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (push_i),
      .push_data_i (push_entry),
      .push_ready_o(push_ready_o),
      .pop_valid_o (head_valid),
      .pop_data_o  (head),
      .pop_i       (pop)
  );

  // ---------------------------------------------------------------------------
  // Head: wait condition and skip
  // ---------------------------------------------------------------------------

  // Done counts only grow while a context holds work, so a wait once met stays
  // met. Skip is sampled when the head is first offered and then held.
  logic                                       offered_q;
  logic                                       skip_q;
  logic                                       wait_met;
  logic [RP_CMD_UNIT_SLOTS-1:0][RP_EVT_W-1:0] counts;

  always_comb begin
    counts                = '0;
    counts[EVT_UNITS-1:0] = done_count_i[head.hdr.ctx];
  end

  assign wait_met = (head.hdr.wait_unit == UNIT_NONE) ||
                    (counts[head.hdr.wait_unit] >= head.hdr.wait_count);

  assign uop_valid_o = head_valid && (wait_met || offered_q);
  assign pop = uop_valid_o && uop_ready_i;

  always_comb begin
    uop_hdr_o      = head.hdr;
    uop_hdr_o.skip = offered_q ? skip_q : poisoned_i[head.hdr.ctx];
  end
  assign uop_body_o = head.body;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
      skip_q    <= 1'b0;
    end else begin
      offered_q <= uop_valid_o && !uop_ready_i;
      if (uop_valid_o && !offered_q) begin
        skip_q <= uop_hdr_o.skip;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (uop_valid_o && !uop_ready_i) |=> uop_valid_o);
  payload_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (uop_valid_o && !uop_ready_i) |=> ($stable(
      uop_hdr_o
  ) && $stable(
      uop_body_o
  )));
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_ready_o);
  wait_respected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (uop_valid_o && !offered_q) |-> wait_met);
`endif

endmodule
