// =============================================================================
// rp_dma_split.sv : burst split at a 4 KiB page boundary
// =============================================================================

module rp_dma_split
  import rp_pkg::*;
  import rp_dma_pkg::*;
(
    // bits below the beat are zero by construction
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [RP_ADDR_W-1:0] addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [          4:0] beats_i,
    output logic                 split_o,
    output logic [          4:0] first_beats_o,
    output logic [          4:0] second_beats_o,
    output logic [RP_ADDR_W-1:0] second_addr_o
);

  logic [6:0] page_beats;

  // beats left in the page of a 64-byte aligned address
  assign page_beats     = 7'(DMA_PAGE_BEATS) - {1'b0, addr_i[11:6]};
  assign split_o        = {2'b00, beats_i} > page_beats;
  assign first_beats_o  = split_o ? page_beats[4:0] : beats_i;
  assign second_beats_o = beats_i - first_beats_o;
  assign second_addr_o  = dma_addr_step(addr_i, 12) & ~RP_ADDR_W'(12'hFFF);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Deferred, so that they see the outputs settled. The users' requests are
  // beat-aligned and 1 to 16 beats long.
  logic [RP_ADDR_W-1:0] first_end;
  logic [          6:0] first_reach;
  logic [          6:0] request_reach;

  assign first_end     = addr_i + (RP_ADDR_W'(first_beats_o) << 6);
  assign first_reach   = {1'b0, addr_i[11:6]} + 7'(first_beats_o);
  assign request_reach = {1'b0, addr_i[11:6]} + 7'(beats_i);

  always_comb begin
    if ((addr_i[5:0] == '0) && (beats_i != '0) && (32'(beats_i) <= RP_AXI_BURST)) begin
      beats_add_up :
      assert final ((6'(first_beats_o) + 6'(second_beats_o) == 6'(beats_i)) &&
                    (first_beats_o != '0) && (split_o == (second_beats_o != '0)));
      first_in_page : assert final (32'(first_reach) <= DMA_PAGE_BEATS);
      split_at_page : assert final (split_o == (32'(request_reach) > DMA_PAGE_BEATS));
      second_from_page :
      assert final (!split_o || ((second_addr_o[11:0] == '0) && (second_addr_o == first_end)));
    end
  end
`endif

endmodule
