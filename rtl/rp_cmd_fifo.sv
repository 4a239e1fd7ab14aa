// =============================================================================
// rp_cmd_fifo.sv : synchronous FIFO on a 1R1W RAM
// =============================================================================

module rp_cmd_fifo #(
    parameter  int unsigned DEPTH  = 16,
    parameter  type         data_t = logic                           [31:0],
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  flush_i,
    input  logic  push_i,
    input  data_t push_data_i,
    output logic  push_ready_o,
    output logic  pop_valid_o,
    output data_t pop_data_o,
    input  logic  pop_i
);

  localparam int unsigned WIDTH = $bits(data_t);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  // Entries sit in the RAM, then in a four-entry output ring. The RAM is read
  // while the ring and the read in flight hold fewer than three entries, a
  // decision made from registers alone, because pop arrives late in the cycle.
  logic  [ADDR_W-1:0] write_ptr_q;
  logic  [ADDR_W-1:0] read_ptr_q;
  logic  [  ADDR_W:0] ram_count_q;
  logic               read_pending_q;
  logic  [       2:0] out_count_q;
  logic  [       1:0] out_head_q;
  logic  [       1:0] out_tail_q;
  data_t [       3:0] out_data_q;

  logic               pop;
  logic               bypass;
  logic               land;
  logic               ram_write;
  logic               ram_read;
  logic  [ WIDTH-1:0] ram_rdata;

  assign pop          = pop_i && (out_count_q != 3'd0);
  assign bypass       = push_i && (ram_count_q == '0) && !read_pending_q && (out_count_q != 3'd4);
  assign land         = read_pending_q || bypass;
  assign ram_write    = push_i && !bypass && (ram_count_q != (ADDR_W + 1)'(DEPTH));
  assign ram_read     = (ram_count_q != '0) && ((out_count_q + 3'(read_pending_q)) < 3'd3);

  assign push_ready_o = (ram_count_q != (ADDR_W + 1)'(DEPTH));
  assign pop_valid_o  = (out_count_q != 3'd0);
  assign pop_data_o   = out_data_q[out_head_q];

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  rp_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(write_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (ram_read),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        write_ptr_q <= (32'(write_ptr_q) == DEPTH - 1) ? '0 : write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= (32'(read_ptr_q) == DEPTH - 1) ? '0 : read_ptr_q + 1'b1;
      end
      ram_count_q    <= ram_count_q + (ADDR_W + 1)'(ram_write) - (ADDR_W + 1)'(ram_read);
      read_pending_q <= ram_read;
    end
  end

  // ---------------------------------------------------------------------------
  // Output ring
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= 3'd0;
      out_head_q  <= 2'd0;
      out_tail_q  <= 2'd0;
    end else if (flush_i) begin
      out_count_q <= 3'd0;
      out_head_q  <= 2'd0;
      out_tail_q  <= 2'd0;
    end else begin
      out_count_q <= out_count_q - 3'(pop) + 3'(land);
      out_head_q  <= out_head_q + 2'(pop);
      out_tail_q  <= out_tail_q + 2'(land);
    end
  end

  // data path without reset
  always_ff @(posedge clk_i) begin
    if (land) begin
      out_data_q[out_tail_q] <= read_pending_q ? data_t'(ram_rdata) : push_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) push_i |-> push_ready_o);
  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> pop_valid_o);
  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ram_count_q) <= DEPTH);
  ring_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_count_q + 3'(read_pending_q)) <= 3'd4);

  // reference queue over the RAM, the read in flight and the ring
  localparam int unsigned REF_DEPTH = DEPTH + 4;
  localparam int unsigned REF_W = $clog2(REF_DEPTH);
  localparam int unsigned REF_COUNT_W = $clog2(REF_DEPTH + 1);

  function automatic logic [REF_W-1:0] ref_next(logic [REF_W-1:0] index);
    return (32'(index) == REF_DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  logic                    ref_push;
  data_t                   ref_q       [REF_DEPTH];
  logic  [      REF_W-1:0] ref_head_q;
  logic  [      REF_W-1:0] ref_tail_q;
  logic  [REF_COUNT_W-1:0] ref_count_q;
  logic                    ref_gap_q;

  assign ref_push = push_i && push_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q  <= '0;
      ref_tail_q  <= '0;
      ref_count_q <= '0;
      ref_gap_q   <= 1'b0;
    end else if (flush_i) begin
      ref_head_q  <= '0;
      ref_tail_q  <= '0;
      ref_count_q <= '0;
      ref_gap_q   <= 1'b0;
    end else begin
      if (ref_push) begin
        ref_tail_q <= ref_next(ref_tail_q);
      end
      if (pop) begin
        ref_head_q <= ref_next(ref_head_q);
      end
      ref_count_q <= ref_count_q + REF_COUNT_W'(ref_push) - REF_COUNT_W'(pop);
      ref_gap_q   <= !pop_valid_o && (ref_count_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_push) begin
      ref_q[ref_tail_q] <= push_data_i;
    end
  end

  // words leave in order, each once; unknown bits compare as equal
  order_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_o |-> (ref_count_q != '0) && (pop_data_o === ref_q[ref_head_q]));
  full_past_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !push_ready_o |-> (32'(ref_count_q) >= DEPTH + 2));
  count_in_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ref_count_q) <= REF_DEPTH);

  // A word pushed while a RAM read is in flight goes to the RAM, so the ring
  // may run dry for one cycle while words are held.
  empty_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) ref_gap_q |-> pop_valid_o);
`endif

endmodule
