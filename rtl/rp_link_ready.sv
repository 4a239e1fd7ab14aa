// =============================================================================
// rp_link_ready.sv : READY counts of the tile link
// =============================================================================

module rp_link_ready
  import rp_pkg::*;
#(
    localparam int unsigned PEERS   = 1 << RP_TILE_W,
    localparam int unsigned COUNT_W = 6
) (
    input  logic                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  clear_i,
    input  logic                  write_i,
    input  logic [ RP_TILE_W-1:0] write_src_i,
    input  logic [   COUNT_W-1:0] query_ordinal_i,
    input  logic [     PEERS-1:0] query_peers_i,
    output logic                  query_held_o
);

  // A peer's count runs at most 32 ahead of the ordinal of the oldest waiting
  // send, and a send waits only while the count is behind it, so the count
  // and the ordinal are kept modulo 64 and compared in a window of 32.
  localparam int unsigned WINDOW = 1 << (COUNT_W - 1);

  typedef logic [COUNT_W-1:0] count_t;

  count_t [PEERS-1:0] count_q;

  // ---------------------------------------------------------------------------
  // Counts at decode
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (write_i) begin
      count_q[write_src_i] <= count_q[write_src_i] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Query of the head send
  // ---------------------------------------------------------------------------
  // Ordinal e is held by a peer once its count has reached e + 1.

  count_t           needed;
  logic [PEERS-1:0] held;
  logic             held_q;

  assign needed = query_ordinal_i + 1'b1;

  always_comb begin
    for (int unsigned peer = 0; peer < PEERS; peer++) begin
      held[peer] = !(count_t'(count_q[peer] - needed) >= count_t'(WINDOW));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= ((held | ~query_peers_i) == '1) && !clear_i;
    end
  end

  assign query_held_o = held_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !$isunknown(write_src_i));

  // no READY count is held across a clear of the link
  held_not_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) query_held_o |-> !$past(clear_i));
`endif

endmodule
