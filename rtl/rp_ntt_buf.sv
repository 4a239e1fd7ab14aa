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
    input  logic                                      core_rslot_load_i,
    input  logic                                      core_rslot_next_i,
    input  logic [       1:0][ADDR_W-1:0]             core_raddr_i,
    input  logic                                      core_we_i,
    input  logic                                      core_wslot_i,
    input  logic                                      core_we_next_i,
    input  logic                                      core_wslot_next_i,
    input  logic [       1:0][ADDR_W-1:0]             core_waddr_i,
    input  logic [       1:0][HALF_W-1:0]             core_wdata_i,
    // scratchpad side, the same word of both banks of one slot
    input  logic                                      move_re_i,
    input  logic                                      move_rslot_i,
    input  logic                                      move_rslot_load_i,
    input  logic                                      move_rslot_next_i,
    input  logic [ADDR_W-1:0]                         move_raddr_i,
    input  logic                                      move_we_i,
    input  logic                                      move_wslot_i,
    input  logic                                      move_we_next_i,
    input  logic                                      move_wslot_next_i,
    input  logic [ADDR_W-1:0]                         move_waddr_i,
    input  logic [       1:0][HALF_W-1:0]             move_wdata_i,
    output logic [       1:0][       1:0][HALF_W-1:0] rdata_o             // [slot][bank]
);

  // A bank is built of RAM parts of PART_W bits, each over 4,096 bits so that
  // it maps to macros.
  localparam int unsigned PART_W = (HALF_W > 256) ? 256 : HALF_W;
  localparam int unsigned PARTS = HALF_W / PART_W;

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
      for (genvar part = 0; part < PARTS; part++) begin : g_part
        // Slot flags of this part alone, loaded as the registers of the
        // requesters that they copy, so that the enables and address selects
        // of a part reach its own macros only. The copies must not be merged
        // by synthesis.
        (* keep *)logic core_rhit_q;
        (* keep *)logic core_whit_q;
        (* keep *)logic move_rhit_q;
        (* keep *)logic move_whit_q;
        logic part_core_read;
        logic part_core_write;
        logic part_move_read;
        logic part_move_write;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            core_rhit_q <= 1'b0;
            core_whit_q <= 1'b0;
            move_rhit_q <= 1'b0;
            move_whit_q <= 1'b0;
          end else begin
            if (core_rslot_load_i) begin
              core_rhit_q <= (core_rslot_next_i == 1'(slot));
            end
            if (move_rslot_load_i) begin
              move_rhit_q <= (move_rslot_next_i == 1'(slot));
            end
            core_whit_q <= core_we_next_i && (core_wslot_next_i == 1'(slot));
            move_whit_q <= move_we_next_i && (move_wslot_next_i == 1'(slot));
          end
        end

        assign part_core_read  = core_re_i && core_rhit_q;
        assign part_core_write = core_whit_q;
        assign part_move_read  = move_re_i && move_rhit_q;
        assign part_move_write = move_whit_q;

        rp_ram_1r1w #(
            .DEPTH(DEPTH),
            .WIDTH(PART_W)
        ) u_ram (
            .clk_i(clk_i),
            .we_i(part_core_write || part_move_write),
            .waddr_i(part_core_write ? core_waddr_i[bank] : move_waddr_i),
            .wdata_i(part_core_write ? core_wdata_i[bank][part*PART_W+:PART_W]
                                     : move_wdata_i[bank][part*PART_W+:PART_W]),
            .re_i(part_core_read || part_move_read),
            .raddr_i(part_core_read ? core_raddr_i[bank] : move_raddr_i),
            .rdata_o(rdata_o[slot][bank][part*PART_W+:PART_W])
        );

`ifndef SYNTHESIS
        core_read_copy :
        assert property (@(posedge clk_i) disable iff (!rst_ni) part_core_read == core_read);
        core_write_copy :
        assert property (@(posedge clk_i) disable iff (!rst_ni) part_core_write == core_write);
        move_read_copy :
        assert property (@(posedge clk_i) disable iff (!rst_ni) part_move_read == move_read);
        move_write_copy :
        assert property (@(posedge clk_i) disable iff (!rst_ni) part_move_write == move_write);
`endif
      end
    end

`ifndef SYNTHESIS
    one_reader :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(core_read && move_read));
    one_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(core_write && move_write));
`endif
  end

  if (HALF_W % PART_W != 0) begin : g_part_check
    $error("rp_ntt_buf: the RAM parts must split a half row evenly");
  end

endmodule
