// =============================================================================
// tb_fifo.sv : rp_fifo testbench, flop and RAM storage side by side
// =============================================================================

module tb_fifo #(
  parameter int DEPTH = 5
) (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        in_valid,
  input  logic [15:0] in_data,
  input  logic        out_ready,
  output logic        flop_in_ready,
  output logic        flop_out_valid,
  output logic [15:0] flop_out_data,
  output logic [7:0]  flop_count,
  output logic        ram_in_ready,
  output logic        ram_out_valid,
  output logic [15:0] ram_out_data,
  output logic [7:0]  ram_count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [COUNT_W-1:0] flop_count_w;
  logic [COUNT_W-1:0] ram_count_w;

  rp_fifo #(
    .DEPTH  (DEPTH),
    .data_t (logic [15:0]),
    .USE_RAM(1'b0)
  ) u_flop (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid),
    .in_ready_o (flop_in_ready),
    .in_data_i  (in_data),
    .out_valid_o(flop_out_valid),
    .out_ready_i(out_ready),
    .out_data_o (flop_out_data),
    .count_o    (flop_count_w)
  );

  rp_fifo #(
    .DEPTH  (DEPTH),
    .data_t (logic [15:0]),
    .USE_RAM(1'b1)
  ) u_ram (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid),
    .in_ready_o (ram_in_ready),
    .in_data_i  (in_data),
    .out_valid_o(ram_out_valid),
    .out_ready_i(out_ready),
    .out_data_o (ram_out_data),
    .count_o    (ram_count_w)
  );

  assign flop_count = 8'(flop_count_w);
  assign ram_count  = 8'(ram_count_w);

endmodule
