// =============================================================================
// tb_ew.sv : element-wise sequencer, lane queue and lanes testbench
// =============================================================================

`include "rp_typedef.svh"

module tb_ew #(
  parameter int unsigned CFG_SEL = 2,
  parameter int unsigned MODEL_ROWS = 1024,
  localparam rp_pkg::rp_cfg_t CFG = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                    (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                    (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                     rp_pkg::RP_CFG_W32_LAYOUT,
  localparam int unsigned BANKS = CFG.banks
) (
  input  logic        clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // micro-operations
  input  logic        uop_valid_i,
  input  logic [ 3:0] uop_op_i,
  input  logic [ 2:0] uop_set_i,
  input  logic [ 5:0] uop_prime_i,
  input  logic [ 4:0] uop_log_n_i,
  input  logic [15:0] uop_src_a_i,
  input  logic [15:0] uop_src_b_i,
  input  logic [15:0] uop_src_c_i,
  input  logic [15:0] uop_dst_i,
  input  logic [63:0] uop_constant_i,
  input  logic        uop_lookup_i,
  input  logic [rp_pkg::RP_CTX_W-1:0] uop_ctx_i,
  input  logic        uop_skip_i,
  output logic        uop_ready_o,
  // constants
  input  logic        const_valid_i,
  input  logic [ 2:0] const_set_i,
  input  logic [12:0] const_index_i,
  input  logic [63:0] const_data_i,
  // constant store stand-in
  input  logic        store_valid_i,
  input  logic [ 2:0] store_set_i,
  input  logic [12:0] store_index_i,
  input  logic [63:0] store_data_i,
  output logic [31:0] lookups_o,
  // events
  output logic        done_valid_o,
  output logic [rp_pkg::RP_CTX_W-1:0] done_ctx_o,
  output logic        err_valid_o,
  output logic [rp_pkg::RP_CTX_W-1:0] err_ctx_o,
  output logic [ 1:0] err_code_o,
  output logic        ew_busy_o,
  output logic        ntt_busy_o,
  // scratchpad model
  input  logic [ 6:0] stall_percent_i,
  input  logic        poison_valid_i,
  input  logic [15:0] poison_row_i,
  output logic [31:0] ew_accesses_o,
  output logic [31:0] ntt_lane_responses_o,
  output logic [ 7:0] word_bits_o,
  output logic [ 7:0] lanes_o,
  output logic [ 7:0] banks_o
);

  import rp_pkg::*;

  `RP_SPAD_TYPEDEFS(CFG)
  `RP_LANE_TYPEDEFS(CFG)


  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------

  rp_lane_uop_t uop;
  rp_const_wr_t const_wr;
  logic         ntt_uop_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the stand-in reads only ctx and constant
  rp_lane_uop_t ntt_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         ntt_uop_ready;
  logic         ew_uop_valid;
  rp_lane_uop_t ew_uop;
  logic         ew_uop_ready;
  logic         ew_busy;
  lane_req_t    ntt_lane_req;
  lane_req_t    ew_lane_req;
  lane_req_t    lane_req;
  lane_rsp_t    lane_rsp;
  rp_done_t     ntt_done;
  rp_done_t     ew_done;
  rp_done_t     done;
  rp_err_t      ntt_err;
  rp_err_t      ew_err;
  rp_err_t      err;
  logic         lookup_valid;
  logic [ 2:0]  lookup_set;
  logic [12:0]  lookup_index;
  logic [63:0]  lookup_data;
  spad_req_t    spad_req;
  spad_rsp_t    spad_rsp;

  always_comb begin
    uop                 = '0;
    uop.hdr.ctx         = uop_ctx_i;
    uop.hdr.skip        = uop_skip_i;
    uop.hdr.wait_unit   = UNIT_NONE;
    uop.op              = rp_lane_op_e'(uop_op_i);
    uop.set             = uop_set_i;
    uop.prime           = uop_prime_i;
    uop.log_n           = uop_log_n_i;
    uop.src_a           = uop_src_a_i;
    uop.src_b           = uop_src_b_i;
    uop.src_c           = uop_src_c_i;
    uop.dst             = uop_dst_i;
    uop.constant        = uop_constant_i;
    uop.lookup          = uop_lookup_i;
    const_wr            = '0;
    const_wr.valid      = const_valid_i;
    const_wr.set        = const_set_i;
    const_wr.index      = const_index_i;
    const_wr.data       = const_data_i;
  end

  rp_lane_ctrl #(
    .CFG       (CFG),
    .lane_req_t(lane_req_t)
  ) u_lane_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .uop_valid_i    (uop_valid_i),
    .uop_i          (uop),
    .uop_ready_o    (uop_ready_o),
    .walk_uop_valid_i(1'b0),
    .walk_uop_i      ('0),
    .walk_uop_ready_o(),
    .ntt_uop_valid_o(ntt_uop_valid),
    .ntt_uop_o      (ntt_uop),
    .ntt_uop_ready_i(ntt_uop_ready),
    .ntt_busy_i     (ntt_busy_o),
    .ew_uop_valid_o (ew_uop_valid),
    .ew_uop_o       (ew_uop),
    .ew_uop_ready_i (ew_uop_ready),
    .ew_busy_i      (ew_busy),
    .ntt_lane_req_i (ntt_lane_req),
    .ew_lane_req_i  (ew_lane_req),
    .lane_req_o     (lane_req),
    .ntt_done_i     (ntt_done),
    .ew_done_i      (ew_done),
    .done_o         (done),
    .ntt_err_i      (ntt_err),
    .ew_err_i       (ew_err),
    .err_o          (err),
    .lookup_valid_o (lookup_valid),
    .lookup_set_o   (lookup_set),
    .lookup_index_o (lookup_index),
    .lookup_data_i  (lookup_data)
  );

  rp_ew #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t),
    .lane_req_t(lane_req_t),
    .lane_rsp_t(lane_rsp_t)
  ) u_ew (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .uop_valid_i(ew_uop_valid),
    .uop_i      (ew_uop),
    .uop_ready_o(ew_uop_ready),
    .done_o     (ew_done),
    .err_o      (ew_err),
    .spad_req_o (spad_req),
    .spad_rsp_i (spad_rsp),
    .lane_req_o (ew_lane_req),
    .lane_rsp_i (lane_rsp),
    .busy_o     (ew_busy)
  );

  rp_lane #(
    .CFG       (CFG),
    .lane_req_t(lane_req_t),
    .lane_rsp_t(lane_rsp_t)
  ) u_lane (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .const_wr_i(const_wr),
    .req_i     (lane_req),
    .rsp_o     (lane_rsp)
  );

  assign done_valid_o = done.valid;
  assign done_ctx_o   = done.ctx;
  assign err_valid_o  = err.valid;
  assign err_ctx_o    = err.ctx;
  assign err_code_o   = err.code;
  assign ew_busy_o    = ew_busy;
  assign word_bits_o  = 8'(CFG.word_bits);
  assign lanes_o      = 8'(CFG.lanes);
  assign banks_o      = 8'(CFG.banks);

  // ---------------------------------------------------------------------------
  // Constant store stand-in
  // ---------------------------------------------------------------------------

  // 64 words per set, each kept with the table index it was written for. A
  // lookup returns the word two cycles later, or a marker if the index differs.
  localparam logic [63:0] LOOKUP_MISS = 64'hdead_0000_0000_beef;

  logic [63:0] store_data_q [8][64];
  logic [12:0] store_index_q[8][64];
  logic [63:0] lookup_pipe_q[2];

  always_ff @(posedge clk_i) begin
    if (store_valid_i) begin
      store_data_q[store_set_i][store_index_i[5:0]]  <= store_data_i;
      store_index_q[store_set_i][store_index_i[5:0]] <= store_index_i;
    end
    lookup_pipe_q[0] <= 'x;
    if (lookup_valid) begin
      lookup_pipe_q[0] <= (store_index_q[lookup_set][lookup_index[5:0]] == lookup_index)
                          ? store_data_q[lookup_set][lookup_index[5:0]] : LOOKUP_MISS;
    end
    lookup_pipe_q[1] <= lookup_pipe_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_o <= '0;
    end else if (lookup_valid) begin
      lookups_o <= lookups_o + 1'b1;
    end
  end

  assign lookup_data = lookup_pipe_q[1];

  // ---------------------------------------------------------------------------
  // Transform stand-in
  // ---------------------------------------------------------------------------

  // Takes NTT and INTT micro-operations, stays busy for 24 + constant[4:0]
  // cycles, puts three butterflies on the lanes and counts the responses that
  // carry its tag.
  logic [7:0] ntt_left_q;
  logic [rp_pkg::RP_CTX_W-1:0] ntt_ctx_q;
  logic       ntt_active_q;
  logic       ntt_done_q;

  assign ntt_uop_ready = !ntt_active_q;
  assign ntt_busy_o    = ntt_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ntt_active_q         <= 1'b0;
      ntt_left_q           <= '0;
      ntt_ctx_q            <= '0;
      ntt_done_q           <= 1'b0;
      ntt_lane_responses_o <= '0;
    end else begin
      ntt_done_q <= 1'b0;
      if (ntt_uop_valid && ntt_uop_ready) begin
        ntt_active_q <= 1'b1;
        ntt_left_q   <= 8'd24 + 8'(ntt_uop.constant[4:0]);
        ntt_ctx_q    <= ntt_uop.hdr.ctx;
      end else if (ntt_active_q) begin
        if (ntt_left_q == 8'd1) begin
          ntt_active_q <= 1'b0;
          ntt_done_q   <= 1'b1;
        end
        ntt_left_q <= ntt_left_q - 1'b1;
      end
      if (lane_rsp.valid && lane_rsp.tag[15]) begin
        ntt_lane_responses_o <= ntt_lane_responses_o + 1'b1;
      end
    end
  end

  always_comb begin
    ntt_lane_req       = '0;
    ntt_lane_req.valid = ntt_active_q && (ntt_left_q inside {8'd23, 8'd21, 8'd19});
    ntt_lane_req.op    = LOP_CT;
    ntt_lane_req.tag   = 16'h8000 | 16'(ntt_left_q);
    ntt_done           = '0;
    ntt_done.valid     = ntt_done_q;
    ntt_done.ctx       = ntt_ctx_q;
    ntt_err            = '0;
  end

  // ---------------------------------------------------------------------------
  // Scratchpad model
  // ---------------------------------------------------------------------------

  // One access per cycle, granted at random. Read data is taken at the grant
  // and returned RP_SPAD_LAT cycles later; a read that touches the poisoned
  // row reports an uncorrectable error.
  logic [RP_BANK_BITS-1:0] mem[MODEL_ROWS*BANKS];
  logic                    stall_q;
  spad_rsp_t               read_pipe_q[RP_SPAD_LAT];
  spad_rsp_t               granted_read;

  always_ff @(posedge clk_i) begin
    stall_q <= ($urandom_range(0, 99) < 32'(stall_percent_i));
  end

  always_comb begin
    granted_read            = '0;
    granted_read.rvalid     = spad_req.valid && !stall_q && !spad_req.write;
    granted_read.rctx       = spad_req.ctx;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      granted_read.rdata[bank] = mem[32'(spad_req.addr[bank])*BANKS+bank];
      if (poison_valid_i && 16'(spad_req.addr[bank]) == poison_row_i) begin
        granted_read.err_double = granted_read.rvalid;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < RP_SPAD_LAT; stage++) begin
        read_pipe_q[stage] <= '0;
      end
      ew_accesses_o <= '0;
    end else begin
      read_pipe_q[0] <= granted_read;
      for (int unsigned stage = 1; stage < RP_SPAD_LAT; stage++) begin
        read_pipe_q[stage] <= read_pipe_q[stage-1];
      end
      if (spad_req.valid && !stall_q) begin
        ew_accesses_o <= ew_accesses_o + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (spad_req.valid && !stall_q && spad_req.write) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        mem[32'(spad_req.addr[bank])*BANKS+bank] <= spad_req.wdata[bank];
      end
    end
  end

  always_comb begin
    spad_rsp     = read_pipe_q[RP_SPAD_LAT-1];
    spad_rsp.gnt = spad_req.valid && !stall_q;
  end

`ifndef SYNTHESIS
  row_in_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_req.valid |-> (32'(spad_req.addr[0]) < MODEL_ROWS));

  same_row_every_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_req.valid |-> (spad_req.addr == {BANKS{spad_req.addr[0]}}));

  // the write data of a read request is not used, and its source may no longer hold it
  held_until_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (spad_req.valid && !spad_rsp.gnt) |=> (spad_req.valid
      && $stable({spad_req.write, spad_req.ctx, spad_req.addr})
      && (!spad_req.write || $stable(spad_req.wdata))));
`endif

endmodule
