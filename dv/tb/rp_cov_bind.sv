// =============================================================================
// rp_cov_bind.sv : cover points on queues, FIFOs and key-window credits
// =============================================================================
// Compiled into the coverage models only. Every point samples ports of the bound
// instance, so the design carries nothing for it.

// -----------------------------------------------------------------------------
// FIFO full
// -----------------------------------------------------------------------------

module rp_cov_fifo #(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [COUNT_W-1:0] count_o
);

  fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_o == COUNT_W'(DEPTH));

endmodule

// -----------------------------------------------------------------------------
// Command FIFO full
// -----------------------------------------------------------------------------

module rp_cov_push (
    input logic clk_i,
    input logic rst_ni,
    input logic push_ready_o
);

  // Every producer waits for push_ready_o before it pushes (rp_cmd_queue asserts it), so
  // the point is the ready itself, which drops only when the RAM part is full.
  queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !push_ready_o);

endmodule

// -----------------------------------------------------------------------------
// Key-window credits of the streamed half
// -----------------------------------------------------------------------------

module rp_cov_credit
  import rp_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           uop_valid_i,
    input rp_stream_uop_t uop_i,
    input logic           uop_ready_o,
    input rp_credit_t     credit_i,
    input logic           load_valid_o,
    input rp_dma_uop_t    load_o,
    input logic           load_ready_i
);

  // Credits rebuilt from the ports: window at the start of a stream, one spent per
  // limb-digit handed to the port, count added by a credit pulse of the stream's context.
  logic [RP_CTX_W-1:0] stream_ctx_q;
  logic [8:0]          window_q;
  logic [9:0]          credits_q;
  logic                active_q;
  logic                spent_q;

  wire spend = load_valid_o && load_ready_i && !load_o.hdr.skip;
  wire refill = credit_i.valid && credit_i.ctx == stream_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_ctx_q <= '0;
      window_q     <= '0;
      credits_q    <= '0;
      active_q     <= 1'b0;
      spent_q      <= 1'b0;
    end else if (uop_valid_i && uop_ready_o) begin
      stream_ctx_q <= uop_i.hdr.ctx;
      window_q     <= 9'(uop_i.window);
      credits_q    <= 10'(uop_i.window);
      active_q     <= !uop_i.hdr.skip;
      spent_q      <= 1'b0;
    end else if (active_q) begin
      credits_q <= credits_q - 10'(spend) + (refill ? 10'(credit_i.count) : 10'd0);
      spent_q   <= spent_q || spend;
    end
  end

  credits_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_q && spent_q && credits_q == 10'd0);

  credits_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && spent_q && refill && credits_q + 10'(credit_i.count) == 10'(window_q));

endmodule

// -----------------------------------------------------------------------------
// Binds
// -----------------------------------------------------------------------------

bind rp_fifo rp_cov_fifo #(
    .DEPTH(DEPTH)
) u_cov_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .count_o(count_o)
);

bind rp_cmd_fifo rp_cov_push u_cov_push (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_ready_o(push_ready_o)
);

bind rp_dma_stream rp_cov_credit u_cov_credit (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .uop_valid_i (uop_valid_i),
    .uop_i       (uop_i),
    .uop_ready_o (uop_ready_o),
    .credit_i    (credit_i),
    .load_valid_o(load_valid_o),
    .load_o      (load_o),
    .load_ready_i(load_ready_i)
);
