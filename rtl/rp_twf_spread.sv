// =============================================================================
// rp_twf_spread.sv : twiddle table and its distribution to the lanes
// =============================================================================

module rp_twf_spread #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned WIDTH = CFG.word_bits,
    localparam int unsigned LOG_L = $clog2(CFG.lanes),
    localparam int unsigned RING = 2 * (32'd1 << CFG.log_n_max) / CFG.lanes,
    localparam int unsigned RING_W = $clog2(RING)
) (
    input  logic                         clk_i,
    input  logic                         we_i,
    input  logic [RING_W-1:0]            waddr_i,
    input  logic [ LANES-1:0][WIDTH-1:0] wdata_i,
    input  logic                         re_i,
    input  logic [RING_W-1:0]            raddr_i,
    input  logic [ LOG_L-1:0]            offset_i,
    input  logic [ LOG_L-1:0]            mask_i,
    input  logic [       2:0]            shift_i,
    output logic [ LANES-1:0][WIDTH-1:0] twiddle_o  // two cycles after re_i
);

  // Lane i takes entry offset | ((i >> shift) & mask) of the word read.

  logic [LANES-1:0][WIDTH-1:0] table_rdata;
  logic [LOG_L-1:0]            offset_q;
  logic [LOG_L-1:0]            mask_q;
  logic [      2:0]            shift_q;
  logic [      2:0]            shift_qq;
  logic [LANES-1:0][WIDTH-1:0] select;
  logic [LANES-1:0][WIDTH-1:0] select_q;
  logic [LANES-1:0][WIDTH-1:0] spread;

  rp_ram_1r1w #(
      .DEPTH(RING),
      .WIDTH(LANES * WIDTH)
  ) u_table_ram (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(table_rdata)
  );

  always_ff @(posedge clk_i) begin
    offset_q <= offset_i;
    mask_q   <= mask_i;
    shift_q  <= shift_i;
    shift_qq <= shift_q;
    select_q <= select;
  end

  // entry index bit j: lane bit j where the mask is set, else the offset bit
  always_comb begin
    logic [LANES-1:0][WIDTH-1:0] level;
    select = table_rdata;
    for (int unsigned bit_index = 0; bit_index < LOG_L; bit_index++) begin
      level = select;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic [LOG_L-1:0] source;
        source            = LOG_L'(lane);
        source[bit_index] = mask_q[bit_index] ? source[bit_index] : offset_q[bit_index];
        select[lane]      = level[source];
      end
    end
  end

  always_comb begin
    logic [LANES-1:0][WIDTH-1:0] level;
    spread = select_q;
    for (int unsigned bit_index = 0; bit_index < 3; bit_index++) begin
      level = spread;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (shift_qq[bit_index]) begin
          spread[lane] = level[(lane>>(1<<bit_index))];
        end
      end
    end
  end

  assign twiddle_o = spread;

endmodule
