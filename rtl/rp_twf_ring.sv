// =============================================================================
// rp_twf_ring.sv : word allocation and release of the table ring
// =============================================================================

module rp_twf_ring #(
    parameter  rp_pkg::rp_cfg_t CFG    = rp_pkg::RP_CFG_W64_FULL,
    parameter  int unsigned     TILE_W = 8,
    localparam int unsigned     RING   = rp_ntt_pkg::twf_ring(CFG),
    localparam int unsigned     RING_W = $clog2(RING)
) (
    input  logic                                                           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable conditions sample the reset too
    input  logic                                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_ntt_pkg::ntt_entry_t [rp_ntt_pkg::NTT_QUEUE-1:0]             entry_i,
    input  logic                   [rp_ntt_pkg::NTT_QUEUE-1:0]             released_i,
    input  logic                                                           row_tile_i,
    /* verilator lint_off UNUSEDSIGNAL */  // entry pointers index the queue without their wrap bit
    input  rp_ntt_pkg::ntt_qptr_t                                          row_first_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   [                      3:0]             row_count_i,
    input  rp_ntt_pkg::ntt_qptr_t                                          chain_ptr_i,
    input  rp_ntt_pkg::ntt_qptr_t                                          build_ptr_i,
    input  logic                                                           handoff_i,
    input  logic                                                           take_i,
    input  logic                                                           word_we_i,
    output logic                                                           room_o,
    output logic                   [               RING_W-1:0]             write_ptr_o,
    output logic                   [rp_ntt_pkg::NTT_QUEUE-1:0][RING_W-1:0] base_o,
    output rp_ntt_pkg::ntt_qptr_t                                          free_ptr_o
);

  import rp_ntt_pkg::*;

  localparam twf_layouts_t LAYOUTS = twf_layouts(CFG);

  // Words are taken one at a time as the bulk issues them, and freed a row
  // tile at a time as the transform leaves them. Forward tables free their
  // column words with the first row tile, inverse tables with the release.

  logic        [       RING_W:0]             alloc_q;
  logic        [       RING_W:0]             freed_q;
  logic        [       RING_W:0]             ring_used;
  logic        [     RING_W-1:0]             write_ptr_q;
  logic        [  NTT_QUEUE-1:0][RING_W-1:0] base_q;
  logic        [  NTT_QUEUE-1:0][TILE_W-1:0] rows_done_q;
  ntt_qptr_t                                 free_ptr_q;
  logic        [     TILE_W-1:0]             freed_tiles_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the free walk reads a few fields of each
  ntt_entry_t                                free_entry;
  twf_layout_t                               free_layout;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      free_valid;
  logic                                      tile_free;
  logic                                      limb_free;
  logic        [TWF_COUNT_W-1:0]             free_words;

  assign ring_used = alloc_q - freed_q;
  assign room_o = ring_used != (RING_W + 1)'(RING);

  assign free_entry = entry_i[free_ptr_q[NTT_QUEUE_W-1:0]];
  assign free_layout = LAYOUTS[free_entry.log_n];
  assign free_valid = (free_ptr_q != chain_ptr_i);
  assign tile_free   = free_valid && !free_entry.skip
                     && (rows_done_q[free_ptr_q[NTT_QUEUE_W-1:0]] != freed_tiles_q);
  assign limb_free   = free_valid && (free_entry.skip
                     || ((32'(freed_tiles_q) == (32'd1 << free_layout.log_tiles))
                         && released_i[free_ptr_q[NTT_QUEUE_W-1:0]]));

  always_comb begin
    free_words = '0;
    if (tile_free) begin
      free_words = free_layout.tile_words;
      if (!free_entry.inv && (freed_tiles_q == '0)) begin
        free_words = free_words + free_layout.col_words;
      end
    end else if (limb_free && !free_entry.skip && free_entry.inv) begin
      free_words = free_layout.col_words;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q       <= '0;
      freed_q       <= '0;
      write_ptr_q   <= '0;
      base_q        <= '0;
      rows_done_q   <= '0;
      free_ptr_q    <= '0;
      freed_tiles_q <= '0;
    end else begin
      if (take_i) begin
        alloc_q <= alloc_q + 1'b1;
      end
      if (word_we_i) begin
        write_ptr_q <= (32'(write_ptr_q) == RING - 1) ? '0 : write_ptr_q + 1'b1;
      end
      if (handoff_i) begin
        base_q[chain_ptr_i[NTT_QUEUE_W-1:0]] <= write_ptr_q;
      end

      for (int unsigned entry = 0; entry < NTT_QUEUE; entry++) begin
        logic [NTT_QUEUE_W-1:0] distance;
        distance = NTT_QUEUE_W'(entry) - row_first_i[NTT_QUEUE_W-1:0];
        if (row_tile_i && (5'(distance) < 5'(row_count_i))) begin
          rows_done_q[entry] <= rows_done_q[entry] + 1'b1;
        end
      end

      freed_q <= freed_q + (RING_W + 1)'(free_words);
      if (tile_free) begin
        freed_tiles_q <= freed_tiles_q + 1'b1;
      end else if (limb_free) begin
        free_ptr_q                               <= free_ptr_q + 1'b1;
        freed_tiles_q                            <= '0;
        rows_done_q[free_ptr_q[NTT_QUEUE_W-1:0]] <= '0;
      end
    end
  end

  assign write_ptr_o = write_ptr_q;
  assign base_o      = base_q;
  assign free_ptr_o  = free_ptr_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  ring_not_overfull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_used <= (RING_W + 1)'(RING));
  free_after_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    limb_free && !free_entry.skip |-> ntt_before(
      free_ptr_q, build_ptr_i
  ));
  tiles_freed_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_free |-> (32'(freed_tiles_q) < (32'd1 << free_layout.log_tiles)));
`endif

endmodule
