// =============================================================================
// rp_csr_part.sv : tile shares and checks of a partitioned table
// =============================================================================

module rp_csr_part (
    input  logic                                    clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                    start_i,
    input  logic                                    header_i,
    input  logic                                    q_share_i,
    input  logic                                    p_share_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only words 0, 2 and 8 to 23 are read
    input  logic [     rp_pkg::RP_AXI_DATA_W-1:0]   data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [         rp_pkg::RP_TILE_W-1:0]   tile_i,
    input  logic [        rp_pkg::RP_TILES_W-1:0]   tiles_i,
    output logic                                    decided_o,
    output logic                                    bad_o,
    output logic [        rp_pkg::RP_TILES_W-1:0]   tiles_o,
    output logic [        rp_pkg::RP_TILES_W-1:0]   own_q_first_o,
    output logic [        rp_pkg::RP_TILES_W-1:0]   own_q_count_o,
    output logic [        rp_pkg::RP_TILES_W-1:0]   own_p_first_o,
    output logic [        rp_pkg::RP_TILES_W-1:0]   own_p_count_o,
    output logic [        rp_pkg::RP_TILES_W-1:0]   q_share_max_o,
    output logic [        rp_pkg::RP_TILES_W-1:0]   p_share_max_o
);

  import rp_pkg::*;

  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned BEAT_WORDS = RP_AXI_DATA_W / WORD_BITS;
  localparam int unsigned TILES_MAX = RP_AXI_DATA_W / 8;
  localparam int unsigned FIELD_W = RP_TILES_W;

  // word 2 inside the header beat
  localparam int unsigned PART_BIT = (TBL_PART % BEAT_WORDS) * WORD_BITS;

  // ---------------------------------------------------------------------------
  // Header fields
  // ---------------------------------------------------------------------------

  logic [RP_TILES_W-1:0] table_tiles_q;
  logic [           7:0] q_count_q;
  logic [           7:0] p_count_q;
  logic [           7:0] q_max_q;
  logic [           7:0] p_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_tiles_q <= '0;
      q_count_q     <= '0;
      p_count_q     <= '0;
      q_max_q       <= '0;
      p_max_q       <= '0;
    end else if (header_i) begin
      table_tiles_q <= data_i[PART_BIT+:RP_TILES_W];
      q_count_q     <= data_i[TBL_HEADER*WORD_BITS+8+:8];
      p_count_q     <= data_i[TBL_HEADER*WORD_BITS+16+:8];
      q_max_q       <= data_i[PART_BIT+8+:8];
      p_max_q       <= data_i[PART_BIT+16+:8];
    end
  end

  // ---------------------------------------------------------------------------
  // Own entries
  // ---------------------------------------------------------------------------

  // Bytes t and t + 1 of a share beat. The entry after the last byte reads 0
  // and is never used, because a table of more than 64 tiles fails.
  logic [        7:0] entry;
  logic [        7:0] entry_next;
  logic [RP_TILE_W:0] tile_next;

  assign tile_next  = {1'b0, tile_i} + 1'b1;
  assign entry      = data_i[8*tile_i+:8];
  assign entry_next = tile_next[RP_TILE_W] ? 8'd0 : data_i[8*tile_next[RP_TILE_W-1:0]+:8];

  logic [7:0] q_first_q;
  logic [7:0] q_next_q;
  logic [7:0] p_first_q;
  logic [7:0] p_next_q;
  logic       shares_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_first_q <= '0;
      q_next_q  <= '0;
      p_first_q <= '0;
      p_next_q  <= '0;
      shares_q  <= 1'b0;
    end else begin
      shares_q <= p_share_i;
      if (q_share_i) begin
        q_first_q <= entry;
        q_next_q  <= entry_next;
      end
      if (p_share_i) begin
        p_first_q <= entry;
        p_next_q  <= entry_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // Share ends and the checks on the tile registers
  logic       partitioned;
  logic       last_tile;
  logic [7:0] q_end_q;
  logic [7:0] p_end_q;
  logic       ring_ok_q;
  logic       first_ok_q;
  logic       max_ok_q;
  logic       ends_q;

  assign partitioned = (table_tiles_q > RP_TILES_W'(1));
  assign last_tile   = (tile_next == (RP_TILE_W + 1)'(table_tiles_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_end_q    <= '0;
      p_end_q    <= '0;
      ring_ok_q  <= 1'b0;
      first_ok_q <= 1'b0;
      max_ok_q   <= 1'b0;
      ends_q     <= 1'b0;
    end else begin
      ends_q <= shares_q;
      if (shares_q) begin
        q_end_q    <= last_tile ? q_count_q : q_next_q;
        p_end_q    <= last_tile ? p_count_q : p_next_q;
        ring_ok_q  <= (table_tiles_q == tiles_i) && ({1'b0, tile_i} < table_tiles_q)
                   && (table_tiles_q <= RP_TILES_W'(TILES_MAX));
        first_ok_q <= (tile_i != '0) || ((q_first_q == '0) && (p_first_q == '0));
        max_ok_q   <= (q_max_q <= q_count_q) && (p_max_q <= p_count_q);
      end
    end
  end

  // Own share sizes and their ranges
  logic [7:0] q_own_q;
  logic [7:0] p_own_q;
  logic       range_ok_q;
  logic       sized_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_own_q    <= '0;
      p_own_q    <= '0;
      range_ok_q <= 1'b0;
      sized_q    <= 1'b0;
    end else begin
      sized_q <= ends_q;
      if (ends_q) begin
        q_own_q    <= q_end_q - q_first_q;
        p_own_q    <= p_end_q - p_first_q;
        range_ok_q <= ring_ok_q && first_ok_q && max_ok_q
                   && (q_first_q <= q_end_q) && (q_end_q <= q_count_q)
                   && (p_first_q <= p_end_q) && (p_end_q <= p_count_q);
      end
    end
  end

  // Result, held until the next table
  logic decided_q;
  logic bad_q;
  logic bad_next;

  assign bad_next = partitioned && !(range_ok_q && (q_own_q <= q_max_q) && (p_own_q <= p_max_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= 1'b0;
      bad_q     <= 1'b0;
    end else if (start_i) begin
      decided_q <= 1'b0;
      bad_q     <= 1'b0;
    end else if (sized_q) begin
      decided_q <= 1'b1;
      bad_q     <= bad_next;
    end
  end

  assign decided_o = decided_q;
  assign bad_o     = bad_q;

  // ---------------------------------------------------------------------------
  // Set fields
  // ---------------------------------------------------------------------------

  // A table of 0 or 1 tiles gives this tile every prime.
  always_comb begin
    if (partitioned) begin
      tiles_o       = table_tiles_q;
      own_q_first_o = FIELD_W'(q_first_q);
      own_q_count_o = FIELD_W'(q_own_q);
      own_p_first_o = FIELD_W'(p_first_q);
      own_p_count_o = FIELD_W'(p_own_q);
      q_share_max_o = FIELD_W'(q_max_q);
      p_share_max_o = FIELD_W'(p_max_q);
    end else begin
      tiles_o       = FIELD_W'(1);
      own_q_first_o = '0;
      own_q_count_o = FIELD_W'(q_count_q);
      own_p_first_o = '0;
      own_p_count_o = FIELD_W'(p_count_q);
      q_share_max_o = FIELD_W'(q_count_q);
      p_share_max_o = FIELD_W'(p_count_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  beats_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({header_i, q_share_i, p_share_i}));

  start_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !(header_i || q_share_i || p_share_i || shares_q || ends_q || sized_q));

  good_share_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sized_q && partitioned && !bad_next
    |-> 9'(q_first_q) + 9'(q_own_q) == 9'(q_end_q) && q_end_q <= q_count_q
        && 9'(p_first_q) + 9'(p_own_q) == 9'(p_end_q) && p_end_q <= p_count_q
        && q_max_q <= q_count_q && p_max_q <= p_count_q);
`endif

endmodule
