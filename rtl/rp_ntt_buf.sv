// =============================================================================
// rp_ntt_buf.sv : two tile slots of two half-row banks
// =============================================================================

module rp_ntt_buf #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned LANES  = 64,
    localparam int unsigned DEPTH  = rp_ntt_pkg::NTT_TILE,
    localparam int unsigned ADDR_W = rp_ntt_pkg::NTT_LOG_TILE,
    localparam int unsigned HALF_W = LANES * WIDTH
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // compute side, one bank word from each bank of one slot
    input  logic                                      core_re_i,
    input  logic                                      core_rslot_i,
    input  logic [       1:0][ADDR_W-1:0]             core_raddr_i,
    input  logic                                      core_we_i,
    input  logic                                      core_wslot_i,
    input  logic [       1:0][ADDR_W-1:0]             core_waddr_i,
    input  logic [       1:0][HALF_W-1:0]             core_wdata_i,
    // scratchpad side, the same word of both banks of one slot
    input  logic                                      move_re_i,
    input  logic                                      move_rslot_i,
    input  logic [ADDR_W-1:0]                         move_raddr_i,
    input  logic                                      move_we_i,
    input  logic                                      move_wslot_i,
    input  logic [ADDR_W-1:0]                         move_waddr_i,
    input  logic [       1:0][HALF_W-1:0]             move_wdata_i,
    output logic [       1:0][       1:0][HALF_W-1:0] rdata_o        // [slot][bank]
);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Half-row h of a tile sits in bank parity(h) at word h / 2, so the two
  // half-rows of every butterfly pair are in different banks.

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    logic core_read;
    logic core_write;
    logic move_read;
    logic move_write;

    assign core_read  = core_re_i && (core_rslot_i == 1'(slot));
    assign core_write = core_we_i && (core_wslot_i == 1'(slot));
    assign move_read  = move_re_i && (move_rslot_i == 1'(slot));
    assign move_write = move_we_i && (move_wslot_i == 1'(slot));

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      rp_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(HALF_W)
      ) u_ram (
          .clk_i  (clk_i),
          .we_i   (core_write || move_write),
          .waddr_i(core_write ? core_waddr_i[bank] : move_waddr_i),
          .wdata_i(core_write ? core_wdata_i[bank] : move_wdata_i[bank]),
          .re_i   (core_read || move_read),
          .raddr_i(core_read ? core_raddr_i[bank] : move_raddr_i),
          .rdata_o(rdata_o[slot][bank])
      );
    end

`ifndef SYNTHESIS
    one_reader :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(core_read && move_read));
    one_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(core_write && move_write));
`endif
  end

endmodule
