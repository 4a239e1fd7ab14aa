// =============================================================================
// rp_dma_write_issue.sv : write addresses and write data order
// =============================================================================

// FIFO status outputs that nothing here needs are left open
/* verilator lint_off PINCONNECTEMPTY */

module rp_dma_write_issue
  import rp_pkg::*;
  import rp_dma_pkg::*;
#(
    parameter logic [RP_AXI_ID_W-1:0] CLIENT_ID = DMA_ID_CMD
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           st_aw_valid_i,
    input  logic       [    RP_ADDR_W-1:0] st_aw_addr_i,
    input  logic       [              7:0] st_aw_len_i,
    output logic                           st_aw_ready_o,
    input  logic                           st_w_valid_i,
    input  logic       [RP_AXI_DATA_W-1:0] st_w_data_i,
    input  logic       [RP_AXI_STRB_W-1:0] st_w_strb_i,
    input  logic                           st_w_last_i,
    output logic                           st_w_ready_o,
    input  logic                           cl_aw_valid_i,
    input  logic       [    RP_ADDR_W-1:0] cl_aw_addr_i,
    output logic                           cl_aw_ready_o,
    input  logic                           cl_w_valid_i,
    input  logic       [RP_AXI_DATA_W-1:0] cl_w_data_i,
    input  logic       [RP_AXI_STRB_W-1:0] cl_w_strb_i,
    output logic                           cl_w_ready_o,
    output logic                           aw_valid_o,
    output rp_axi_ax_t                     aw_o,
    input  logic                           aw_ready_i,
    output logic                           w_valid_o,
    output rp_axi_w_t                      w_o,
    input  logic                           w_ready_i,
    input  logic                           b_take_i,
    output logic                           idle_o
);

  typedef struct packed {
    logic       client;
    logic [7:0] len;
  } wburst_t;

  // ---------------------------------------------------------------------------
  // Write addresses
  // ---------------------------------------------------------------------------

  logic                       aw_valid_q;
  rp_axi_ax_t                 aw_q;
  logic       [DMA_OUT_W-1:0] aw_count_q;
  logic                       aw_open;
  logic                       aw_pick_client;
  logic                       aw_rr_q;
  logic                       aw_load;
  logic                       wq_ready;
  logic                       wq_valid;
  wburst_t                    wq_in;
  wburst_t                    wq;
  logic                       w_fire;
  logic                       w_last;

  // A response on the bus frees its credit for a burst loaded in the same cycle.
  assign aw_open        = (!aw_valid_q || aw_ready_i) && wq_ready
                        && ((32'(aw_count_q) < DMA_WRITES) || b_take_i);
  assign aw_pick_client = cl_aw_valid_i && (!st_aw_valid_i || aw_rr_q);
  assign st_aw_ready_o = aw_open && !aw_pick_client;
  assign cl_aw_ready_o = aw_open && aw_pick_client;
  assign aw_load = aw_open && (st_aw_valid_i || cl_aw_valid_i);
  assign wq_in.client = aw_pick_client;
  assign wq_in.len = aw_pick_client ? 8'd0 : st_aw_len_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
      aw_count_q <= '0;
      aw_rr_q    <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_q.id    <= aw_pick_client ? CLIENT_ID : DMA_ID_ROW;
        aw_q.addr  <= aw_pick_client ? cl_aw_addr_i : st_aw_addr_i;
        aw_q.len   <= wq_in.len;
        aw_q.size  <= AXI_SIZE_BEAT;
        aw_q.burst <= AXI_BURST_INCR;
        aw_q.cache <= AXI_CACHE_DATA;
        aw_q.prot  <= AXI_PROT_DATA;
        aw_rr_q    <= !aw_pick_client;
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
      if (aw_load != b_take_i) begin
        aw_count_q <= aw_load ? aw_count_q + 1'b1 : aw_count_q - 1'b1;
      end
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o       = aw_q;

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // W follows the order in which bursts entered the AW register.

  rp_fifo #(
      .DEPTH (DMA_WRITES),
      .data_t(wburst_t)
  ) u_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_load),
      .in_ready_o (wq_ready),
      .in_data_i  (wq_in),
      .out_valid_o(wq_valid),
      .out_ready_i(w_fire && w_last),
      .out_data_o (wq),
      .count_o    ()
  );

  assign w_valid_o    = wq_valid && (wq.client ? cl_w_valid_i : st_w_valid_i);
  assign w_last       = wq.client || st_w_last_i;
  assign w_fire       = w_valid_o && w_ready_i;
  assign st_w_ready_o = wq_valid && !wq.client && w_ready_i;
  assign cl_w_ready_o = wq_valid && wq.client && w_ready_i;
  assign w_o.data     = wq.client ? cl_w_data_i : st_w_data_i;
  assign w_o.strb     = wq.client ? cl_w_strb_i : st_w_strb_i;
  assign w_o.last     = w_last;

  assign idle_o       = (aw_count_q == '0) && !wq_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [7:0] w_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
    end
  end

  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
  w_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o |-> w_o.last == (w_beat_q == wq.len));
  aw_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o |-> 32'(aw_o.addr[11:0]) + (32'(aw_o.len) + 1) * 64 <= 4096);
  aw_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(aw_count_q) <= DMA_WRITES);
  b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take_i |-> aw_count_q != '0);

  // A store burst waits for W in the DMA_SLOTS-entry burst FIFO of rp_dma_store or with a beat in
  // its 4-beat FIFO, and the client buffers at most two writes, so 6 entries stay free here.
  localparam int unsigned WQ_W = $clog2(DMA_WRITES + 1);

  logic [WQ_W-1:0] wq_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_held_q <= '0;
    end else begin
      wq_held_q <= wq_held_q + WQ_W'(aw_load) - WQ_W'(w_fire && w_last);
    end
  end

  wq_within_sources :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wq_held_q) <= DMA_SLOTS + 6);
`endif

endmodule
