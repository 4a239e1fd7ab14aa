// =============================================================================
// rp_csr_perf.sv : time and performance counters with latched reads
// =============================================================================

module rp_csr_perf (
    input  logic                    clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_pkg::rp_perf_t        perf_i,
    input  logic                    clear_i,
    input  logic                    rd_i,
    input  logic             [ 3:0] rd_counter_i,
    input  logic                    rd_hi_i,
    output logic             [31:0] rd_data_o,
    output logic                    ecc_corr_o,
    output logic                    ecc_uncorr_o,
    output logic             [63:0] cycle_o
);

  // ---------------------------------------------------------------------------
  // Counter numbering
  // ---------------------------------------------------------------------------

  localparam int unsigned COUNTERS = 12;

  localparam int unsigned CNT_TIME = 0;
  localparam int unsigned CNT_CYCLES = 1;
  localparam int unsigned CNT_LANE_BUSY = 2;
  localparam int unsigned CNT_BFLY = 3;
  localparam int unsigned CNT_NTT_BUSY = 4;
  localparam int unsigned CNT_EW_BUSY = 5;
  localparam int unsigned CNT_DMA_CT_BUSY = 6;
  localparam int unsigned CNT_DMA_KEY_BUSY = 7;
  localparam int unsigned CNT_BCONV_BUSY = 8;
  localparam int unsigned CNT_AUTO_BUSY = 9;
  localparam int unsigned CNT_PRNG_BUSY = 10;
  localparam int unsigned CNT_LINK_BUSY = 11;

  // ---------------------------------------------------------------------------
  // Event inputs
  // ---------------------------------------------------------------------------

  // The events come from distant units, so they are registered once here.
  rp_pkg::rp_perf_t perf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '0;
    end else begin
      perf_q <= perf_i;
    end
  end

  assign ecc_corr_o   = perf_q.ecc_corr;
  assign ecc_uncorr_o = perf_q.ecc_uncorr;

  logic [COUNTERS-1:0] count_en;

  always_comb begin
    count_en                   = '0;
    count_en[CNT_TIME]         = 1'b1;
    count_en[CNT_CYCLES]       = 1'b1;
    count_en[CNT_LANE_BUSY]    = perf_q.lane_busy;
    count_en[CNT_BFLY]         = perf_q.lane_bfly;
    count_en[CNT_NTT_BUSY]     = perf_q.ntt_busy;
    count_en[CNT_EW_BUSY]      = perf_q.ew_busy;
    count_en[CNT_DMA_CT_BUSY]  = perf_q.dma_ct_busy;
    count_en[CNT_DMA_KEY_BUSY] = perf_q.dma_key_busy;
    count_en[CNT_BCONV_BUSY]   = perf_q.bconv_busy;
    count_en[CNT_AUTO_BUSY]    = perf_q.auto_busy;
    count_en[CNT_PRNG_BUSY]    = perf_q.prng_busy;
    count_en[CNT_LINK_BUSY]    = perf_q.link_busy;
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  logic [COUNTERS-1:0][63:0] count;
  logic [COUNTERS-1:0][31:0] hi_latch_q;

  // TIME counts from reset and ignores PERF_CTRL.CLEAR.
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_count
    rp_csr_count #(
        .WIDTH(64)
    ) u_count (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i && (counter != CNT_TIME)),
        .load_i      (1'b0),
        .load_value_i('0),
        .inc_i       (count_en[counter]),
        .value_o     (count[counter])
    );
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  // Reading LO stores the HI half of the same instant, and HI reads return
  // the stored half, so a LO-then-HI pair is consistent across a carry.
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_latch
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hi_latch_q[counter] <= '0;
      end else if (rd_i && !rd_hi_i && (32'(rd_counter_i) == counter)) begin
        hi_latch_q[counter] <= count[counter][63:32];
      end
    end
  end

  // twelve counters behind a four-bit select, so the mux is written out to
  // keep unused selects at 0
  logic [31:0] rd_low;
  logic [31:0] rd_high;

  always_comb begin
    rd_low  = '0;
    rd_high = '0;
    for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
      if (32'(rd_counter_i) == counter) begin
        rd_low  = count[counter][31:0];
        rd_high = hi_latch_q[counter];
      end
    end
  end

  assign rd_data_o = rd_hi_i ? rd_high : rd_low;
  assign cycle_o   = count[CNT_TIME];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  time_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 cycle_o == $past(cycle_o) + 64'd1);

  clear_zeroes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> count[CNT_CYCLES] == '0);
`endif

endmodule
