// =============================================================================
// rp_dma_client.sv : client reads and single-beat writes of one port
// =============================================================================

// FIFO status outputs that nothing here needs are left open
/* verilator lint_off PINCONNECTEMPTY */

module rp_dma_client
  import rp_pkg::*;
  import rp_dma_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  rp_mrd_req_t                     rd_req_i,
    output rp_mrd_rsp_t                     rd_rsp_o,
    input  rp_mwr_req_t                     wr_req_i,
    output rp_mwr_rsp_t                     wr_rsp_o,
    output logic                            ar_valid_o,
    output logic        [    RP_ADDR_W-1:0] ar_addr_o,
    output logic        [              7:0] ar_len_o,
    input  logic                            ar_ready_i,
    input  logic                            r_valid_i,
    input  logic        [RP_AXI_DATA_W-1:0] r_data_i,
    input  logic                            r_err_i,
    input  logic                            r_last_i,
    output logic                            aw_valid_o,
    output logic        [    RP_ADDR_W-1:0] aw_addr_o,
    input  logic                            aw_ready_i,
    output logic                            w_valid_o,
    output logic        [RP_AXI_DATA_W-1:0] w_data_o,
    output logic        [RP_AXI_STRB_W-1:0] w_strb_o,
    input  logic                            w_ready_i,
    input  logic                            b_valid_i,
    input  logic                            b_err_i,
    output logic                            busy_o
);

  localparam int unsigned WR_DEPTH = 2;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_FIRST,
    RD_SECOND
  } rd_state_e;

  typedef struct packed {
    logic [RP_AXI_DATA_W-1:0] data;
    logic [RP_AXI_STRB_W-1:0] strb;
  } wbeat_t;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  // A request that crosses a 4 KiB page goes out as two bursts; last is
  // raised only at the end of the second.

  rd_state_e                 rd_state_q;
  logic      [RP_ADDR_W-1:0] rd_addr_q;
  logic      [          4:0] rd_beats_q;
  logic      [RP_ADDR_W-1:0] rd_second_addr_q;
  logic      [          4:0] rd_second_beats_q;
  logic                      split;
  logic      [          4:0] first_beats;
  logic      [          4:0] second_beats;
  logic      [RP_ADDR_W-1:0] second_addr;
  logic                      rd_take;
  logic                      ar_fire;
  logic                      track_ready;
  logic                      track_valid;
  logic                      track_last;
  logic                      track_in;

  rp_dma_split u_split (
      .addr_i        (rd_addr_q),
      .beats_i       (rd_beats_q),
      .split_o       (split),
      .first_beats_o (first_beats),
      .second_beats_o(second_beats),
      .second_addr_o (second_addr)
  );

  assign rd_take = rd_req_i.valid && rd_rsp_o.ready;
  assign ar_valid_o = track_ready && (rd_state_q != RD_IDLE);
  assign ar_addr_o = (rd_state_q == RD_SECOND) ? rd_second_addr_q : rd_addr_q;
  assign ar_len_o   = (rd_state_q == RD_SECOND) ? 8'(rd_second_beats_q - 1'b1)
                                                : 8'(first_beats - 1'b1);
  assign ar_fire = ar_valid_o && ar_ready_i;
  assign track_in = (rd_state_q == RD_SECOND) || !split;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q        <= RD_IDLE;
      rd_addr_q         <= '0;
      rd_beats_q        <= '0;
      rd_second_addr_q  <= '0;
      rd_second_beats_q <= '0;
    end else begin
      unique case (rd_state_q)
        RD_IDLE: begin
          if (rd_take) begin
            rd_addr_q  <= rd_req_i.addr;
            rd_beats_q <= rd_req_i.beats;
            rd_state_q <= RD_FIRST;
          end
        end
        RD_FIRST: begin
          if (ar_fire) begin
            rd_second_addr_q  <= second_addr;
            rd_second_beats_q <= second_beats;
            rd_state_q        <= split ? RD_SECOND : RD_IDLE;
          end
        end
        RD_SECOND: begin
          if (ar_fire) begin
            rd_state_q <= RD_IDLE;
          end
        end
        default: begin
          rd_state_q <= RD_IDLE;
        end
      endcase
    end
  end

  // one entry per burst in flight: does it end its request
  rp_fifo #(
      .DEPTH (DMA_SLOTS),
      .data_t(logic)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_fire),
      .in_ready_o (track_ready),
      .in_data_i  (track_in),
      .out_valid_o(track_valid),
      .out_ready_i(r_valid_i && r_last_i),
      .out_data_o (track_last),
      .count_o    ()
  );

  assign rd_rsp_o.ready      = (rd_state_q == RD_IDLE);
  assign rd_rsp_o.data_valid = r_valid_i;
  assign rd_rsp_o.data       = r_data_i;
  assign rd_rsp_o.last       = r_last_i && track_last;
  assign rd_rsp_o.err        = r_err_i;

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------

  logic   wr_take;
  logic   aw_room;
  logic   w_room;
  logic   w_pending;
  wbeat_t wbeat_in;
  wbeat_t wbeat;

  assign wr_rsp_o.ready = aw_room && w_room;
  assign wr_take        = wr_req_i.valid && wr_rsp_o.ready;
  assign wbeat_in.data  = wr_req_i.data;
  assign wbeat_in.strb  = wr_req_i.strb;

  rp_fifo #(
      .DEPTH (WR_DEPTH),
      .data_t(logic [RP_ADDR_W-1:0])
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_take),
      .in_ready_o (aw_room),
      .in_data_i  (wr_req_i.addr),
      .out_valid_o(aw_valid_o),
      .out_ready_i(aw_ready_i),
      .out_data_o (aw_addr_o),
      .count_o    ()
  );

  rp_fifo #(
      .DEPTH (WR_DEPTH),
      .data_t(wbeat_t)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_take),
      .in_ready_o (w_room),
      .in_data_i  (wbeat_in),
      .out_valid_o(w_pending),
      .out_ready_i(w_ready_i),
      .out_data_o (wbeat),
      .count_o    ()
  );

  assign w_valid_o     = w_pending;
  assign w_data_o      = wbeat.data;
  assign w_strb_o      = wbeat.strb;
  assign wr_rsp_o.done = b_valid_i;
  assign wr_rsp_o.err  = b_valid_i && b_err_i;

  assign busy_o        = (rd_state_q != RD_IDLE) || aw_valid_o || w_pending;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  read_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_take |-> rd_req_i.beats >= 5'd1 && rd_req_i.beats <= 5'(DMA_CHUNK_BEATS));
  read_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_take |-> rd_req_i.addr[5:0] == '0);
  data_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> track_valid);
  data_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> rd_req_i.data_ready);
  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_addr_o
  ) && $stable(
      ar_len_o
  ));
  no_page_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> {1'b0, ar_addr_o[11:6]} + ar_len_o[6:0] < 7'(DMA_PAGE_BEATS));
`endif

endmodule
