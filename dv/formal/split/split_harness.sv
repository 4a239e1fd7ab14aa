// =============================================================================
// split_harness.sv : page split checks of the DMA burst split
// =============================================================================

module split_harness
  import rp_pkg::*;
  import rp_dma_pkg::*;
(
    input logic [RP_ADDR_W-1:0] addr,
    input logic [          4:0] beats
);

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BEAT_BYTES = 64;

  logic                 split;
  logic [          4:0] first_beats;
  logic [          4:0] second_beats;
  logic [RP_ADDR_W-1:0] second_addr;

  rp_dma_split u_split (
      .addr_i        (addr),
      .beats_i       (beats),
      .split_o       (split),
      .first_beats_o (first_beats),
      .second_beats_o(second_beats),
      .second_addr_o (second_addr)
  );

  // ---------------------------------------------------------------------------
  // Requests of the load, store and client engines
  // ---------------------------------------------------------------------------

  // beat-aligned, 1 to 16 beats
  always_comb begin
    assume (addr[5:0] == '0);
    assume (beats >= 5'd1 && beats <= 5'(RP_AXI_BURST));
  end

  // ---------------------------------------------------------------------------
  // Page and beat checks
  // ---------------------------------------------------------------------------

  logic [RP_ADDR_W:0] first_end;
  logic [RP_ADDR_W:0] second_end;
  logic [RP_ADDR_W:0] request_end;

  assign first_end   = {1'b0, addr} + (RP_ADDR_W + 1)'(first_beats) * BEAT_BYTES;
  assign second_end  = {1'b0, second_addr} + (RP_ADDR_W + 1)'(second_beats) * BEAT_BYTES;
  assign request_end = {1'b0, addr} + (RP_ADDR_W + 1)'(beats) * BEAT_BYTES;

  always_comb begin
    // beats add up, and each burst is a legal one
    assert (6'(first_beats) + 6'(second_beats) == 6'(beats));
    assert (first_beats >= 5'd1);
    assert (split == (second_beats != '0));

    // no burst crosses a page
    assert ((first_end - 1'b1) >> 12 == {1'b0, addr} >> 12);
    if (split) begin
      assert (second_addr[11:0] == '0);
      assert ((second_end - 1'b1) >> 12 == {1'b0, second_addr} >> 12);

      // the second burst starts where the first ends
      assert (first_end == {1'b0, second_addr} || (first_end[RP_ADDR_W] && second_addr == '0));
    end

    // a request within one page is not split
    assert (split == ((request_end - 1'b1) >> 12 != {1'b0, addr} >> 12));
  end

endmodule
