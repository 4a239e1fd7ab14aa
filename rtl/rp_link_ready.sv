// =============================================================================
// rp_link_ready.sv : READY table of the tile link
// =============================================================================

module rp_link_ready
  import rp_pkg::*;
#(
    localparam int unsigned PEERS = 1 << RP_TILE_W
) (
    input  logic                 clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 clear_i,
    input  logic                 write_i,
    input  logic [RP_TILE_W-1:0] write_src_i,
    input  logic [RP_PSEQ_W-1:0] write_seq_i,
    input  logic                 write_failed_i,
    input  logic [RP_PSEQ_W-1:0] query_seq_i,
    input  logic [    PEERS-1:0] query_peers_i,
    output logic                 query_held_o,
    input  logic [RP_PSEQ_W-1:0] check_seq_i,
    output logic                 check_failed_o
);

  localparam int unsigned SLOTS = RP_READY_SLOTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  // An entry keeps the bit of n above the slot index. A peer sends READY(n + 16)
  // only once it has retired n, and every tile has opened n before any tile
  // retires it, so an entry that is still needed is never overwritten and the
  // one bit tells n from n - 16 and n + 16.
  typedef logic [SLOT_W-1:0] slot_t;

  logic [SLOTS-1:0][PEERS-1:0] valid_q;
  logic [SLOTS-1:0][PEERS-1:0] high_q;
  logic [SLOTS-1:0][PEERS-1:0] failed_q;

  // ---------------------------------------------------------------------------
  // Writes at decode
  // ---------------------------------------------------------------------------

  slot_t write_slot;

  assign write_slot = slot_t'(write_seq_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (write_i) begin
      valid_q[write_slot][write_src_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      high_q[write_slot][write_src_i]   <= write_seq_i[SLOT_W];
      failed_q[write_slot][write_src_i] <= write_failed_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Query of a send
  // ---------------------------------------------------------------------------

  slot_t            query_slot;
  logic [PEERS-1:0] query_held;
  logic             query_held_q;

  assign query_slot = slot_t'(query_seq_i);

  always_comb begin
    for (int unsigned peer = 0; peer < PEERS; peer++) begin
      query_held[peer] = valid_q[query_slot][peer] && (high_q[query_slot][peer] == query_seq_i[SLOT_W]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_held_q <= 1'b0;
    end else begin
      query_held_q <= ((query_held | ~query_peers_i) == '1) && !clear_i;
    end
  end

  assign query_held_o = query_held_q;

  // ---------------------------------------------------------------------------
  // FAILED READY of an opened command
  // ---------------------------------------------------------------------------

  slot_t            check_slot;
  logic [PEERS-1:0] check_failed;

  assign check_slot = slot_t'(check_seq_i);

  always_comb begin
    for (int unsigned peer = 0; peer < PEERS; peer++) begin
      check_failed[peer] = valid_q[check_slot][peer] && failed_q[check_slot][peer]
                           && (high_q[check_slot][peer] == check_seq_i[SLOT_W]);
    end
  end

  assign check_failed_o = |check_failed;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !$isunknown({write_src_i, write_seq_i}));
`endif

endmodule
