// =============================================================================
// rp_twf_spread.sv : twiddle table and its distribution to the lanes
// =============================================================================

module rp_twf_spread #(
    parameter  rp_pkg::rp_cfg_t CFG    = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned     LANES  = CFG.lanes,
    localparam int unsigned     WIDTH  = CFG.word_bits,
    localparam int unsigned     LOG_L  = $clog2(CFG.lanes),
    localparam int unsigned     RING   = rp_ntt_pkg::twf_ring(CFG),
    localparam int unsigned     RING_W = $clog2(RING)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         we_i,       // write in the next cycle
    input  logic [RING_W-1:0]            waddr_i,
    input  logic [ LANES-1:0][WIDTH-1:0] wdata_i,    // in the cycle of the write
    input  logic                         re_i,       // read in the next cycle
    input  logic [RING_W-1:0]            raddr_i,
    input  logic [ LOG_L-1:0]            offset_i,   // in the cycle of the read
    input  logic [ LOG_L-1:0]            mask_i,
    input  logic [       2:0]            shift_i,
    output logic [ LANES-1:0][WIDTH-1:0] twiddle_o   // two cycles after the read
);

  // Lane i takes entry offset | ((i >> shift) & mask) of the word read.

  // 256 bits of the word in each slice, four 64-bit macros across
  localparam int unsigned SLICE_LANES = (WIDTH >= 256) ? 1 : 256 / WIDTH;
  localparam int unsigned SLICE_LANES_USED = (SLICE_LANES < LANES) ? SLICE_LANES : LANES;
  localparam int unsigned SLICES = LANES / SLICE_LANES_USED;

  logic [LANES-1:0][WIDTH-1:0] table_rdata;
  logic [LOG_L-1:0]            offset_q;
  logic [LOG_L-1:0]            mask_q;
  logic [      2:0]            shift_q;
  logic [      2:0]            shift_qq;
  logic [LANES-1:0][WIDTH-1:0] select;
  logic [LANES-1:0][WIDTH-1:0] select_q;
  logic [LANES-1:0][WIDTH-1:0] spread;

  // ---------------------------------------------------------------------------
  // Table slices
  // ---------------------------------------------------------------------------
  // Each slice has its own copy of the address and enable registers, so that
  // no net drives more than one slice of macro pins. The copies must not be
  // merged by synthesis.

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    (* keep *) logic              read_q;
    (* keep *) logic              write_q;
    (* keep *) logic [RING_W-1:0] raddr_q;
    (* keep *) logic [RING_W-1:0] waddr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q  <= 1'b0;
        write_q <= 1'b0;
      end else begin
        read_q  <= re_i;
        write_q <= we_i;
      end
    end

    always_ff @(posedge clk_i) begin
      raddr_q <= raddr_i;
      waddr_q <= waddr_i;
    end

    rp_ram_1r1w #(
        .DEPTH(RING),
        .WIDTH(SLICE_LANES_USED * WIDTH)
    ) u_table_ram (
        .clk_i  (clk_i),
        .we_i   (write_q),
        .waddr_i(waddr_q),
        .wdata_i(wdata_i[slice*SLICE_LANES_USED+:SLICE_LANES_USED]),
        .re_i   (read_q),
        .raddr_i(raddr_q),
        .rdata_o(table_rdata[slice*SLICE_LANES_USED+:SLICE_LANES_USED])
    );
  end

  // ---------------------------------------------------------------------------
  // Lane selection
  // ---------------------------------------------------------------------------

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

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  slices_cover_word :
  assert property (@(posedge clk_i) SLICES * SLICE_LANES_USED == LANES);
  write_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> (32'(waddr_i) < RING));
  read_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> (32'(raddr_i) < RING));
`endif

endmodule
