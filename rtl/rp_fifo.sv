// =============================================================================
// rp_fifo.sv : synchronous first-word-fall-through FIFO
// =============================================================================

module rp_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  type         data_t  = logic,
    parameter  bit          USE_RAM = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    output logic                in_ready_o,
    input  data_t               in_data_i,
    output logic                out_valid_o,
    input  logic                out_ready_i,
    output data_t               out_data_o,
    output logic  [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned DATA_W = $bits(data_t);

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_q;

  assign in_ready_o = (count_q != COUNT_W'(DEPTH));
  assign push       = in_valid_i & in_ready_o;
  assign pop        = out_valid_o & out_ready_i;
  assign count_o    = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  if (!USE_RAM) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop storage
    // -------------------------------------------------------------------------

    data_t             mem_q    [DEPTH];
    logic  [PTR_W-1:0] wr_ptr_q;
    logic  [PTR_W-1:0] rd_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (pop) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= in_data_i;
      end
    end

    // Read as an AND-OR over the entries, so that a pointer past DEPTH reads
    // zero rather than an undefined word when DEPTH is not a power of two.
    logic [DATA_W-1:0] read_data;

    always_comb begin
      read_data = '0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        read_data |= {DATA_W{32'(rd_ptr_q) == entry}} & DATA_W'(mem_q[entry]);
      end
    end

    assign out_valid_o = (count_q != '0);
    assign out_data_o  = data_t'(read_data);

  end else begin : g_ram

    // -------------------------------------------------------------------------
    // RAM body with a two-entry flop head
    // -------------------------------------------------------------------------
    // The head keeps the output registered. Reads run one cycle ahead of the
    // head, and a word goes straight to the head while the body is empty.

    logic  [  PTR_W-1:0] wr_ptr_q;
    logic  [  PTR_W-1:0] rd_ptr_q;
    logic  [COUNT_W-1:0] body_q;
    logic                read_q;
    data_t               head_q       [2];
    logic  [        1:0] head_count_q;
    logic                head_wr_q;
    logic                head_rd_q;
    logic                head_room;
    logic                bypass;
    logic                ram_write;
    logic                ram_read;
    logic                head_push;
    logic  [ DATA_W-1:0] ram_rdata;

    // entries in the head plus the read in flight, after this cycle's pop
    assign head_room = ({1'b0, head_count_q} + {2'b00, read_q} - {2'b00, pop}) < 3'd2;
    assign bypass    = push && (body_q == '0) && !read_q && ((head_count_q < 2'd2) || pop);
    assign ram_write = push && !bypass;
    assign ram_read  = (body_q != '0) && head_room;
    assign head_push = bypass || read_q;

    rp_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_write),
        .waddr_i(wr_ptr_q),
        .wdata_i(in_data_i),
        .re_i   (ram_read),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q     <= '0;
        rd_ptr_q     <= '0;
        body_q       <= '0;
        read_q       <= 1'b0;
        head_count_q <= '0;
        head_wr_q    <= 1'b0;
        head_rd_q    <= 1'b0;
      end else begin
        if (ram_write) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (ram_read) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
        if (ram_write != ram_read) begin
          body_q <= ram_write ? body_q + 1'b1 : body_q - 1'b1;
        end
        read_q <= ram_read;
        if (head_push != pop) begin
          head_count_q <= head_push ? head_count_q + 1'b1 : head_count_q - 1'b1;
        end
        if (head_push) begin
          head_wr_q <= !head_wr_q;
        end
        if (pop) begin
          head_rd_q <= !head_rd_q;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_push) begin
        head_q[head_wr_q] <= bypass ? in_data_i : data_t'(ram_rdata);
      end
    end

    assign out_valid_o = (head_count_q != '0);
    assign out_data_o  = head_q[head_rd_q];

`ifndef SYNTHESIS
    head_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ({1'b0, head_count_q} + {2'b00, read_q}) <= 3'd2);
    body_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_q) == 32'(body_q) + 32'(read_q) + 32'(head_count_q));
`endif

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);
  out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  // reference queue
  data_t               ref_q       [DEPTH];
  logic  [  PTR_W-1:0] ref_head_q;
  logic  [  PTR_W-1:0] ref_tail_q;
  logic  [COUNT_W-1:0] ref_count_q;
  logic                ref_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q  <= '0;
      ref_tail_q  <= '0;
      ref_count_q <= '0;
      ref_gap_q   <= 1'b0;
    end else begin
      if (push) begin
        ref_tail_q <= next_ptr(ref_tail_q);
      end
      if (pop) begin
        ref_head_q <= next_ptr(ref_head_q);
      end
      ref_count_q <= ref_count_q + COUNT_W'(push) - COUNT_W'(pop);
      ref_gap_q   <= !out_valid_o && (ref_count_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      ref_q[ref_tail_q] <= in_data_i;
    end
  end

  // words leave in order, each once; unknown bits compare as equal
  order_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> (ref_count_q != '0) && (out_data_o === ref_q[ref_head_q]));
  count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == ref_count_q);
  full_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o == (32'(ref_count_q) != DEPTH));

  // The RAM body may leave the head empty for one cycle while a read is in flight.
  empty_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    USE_RAM || (out_valid_o == (ref_count_q != '0)));
  empty_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_gap_q |-> out_valid_o);
`endif

endmodule
