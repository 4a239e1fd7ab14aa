// =============================================================================
// tb_ntt.sv : transform engine with lanes and a scratchpad model
// =============================================================================

`include "rp_typedef.svh"

module tb_ntt #(
    parameter int unsigned CFG_SEL    = 2,
    parameter int unsigned SEED       = 1,
    parameter bit          LANE_MODEL = 1'b0  // behavioural lanes instead of rp_lane
);

  import rp_pkg::*;

  function automatic rp_cfg_t select_cfg(int unsigned sel);
    case (sel)
      0:       return RP_CFG_W64_FULL;
      1:       return RP_CFG_W32_FULL;
      2:       return RP_CFG_W64_LAYOUT;
      default: return RP_CFG_W32_LAYOUT;
    endcase
  endfunction

  localparam rp_cfg_t CFG = select_cfg(CFG_SEL);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned ROWS = CFG.rows;
  localparam int unsigned AW = rp_bank_aw(CFG);
  localparam int unsigned ROW_BITS = CFG.banks * RP_BANK_BITS;

  `RP_SPAD_TYPEDEFS(CFG)
  `RP_LANE_TYPEDEFS(CFG)

  // ---------------------------------------------------------------------------
  // Signals driven by the test
  // ---------------------------------------------------------------------------

  logic                  clk;
  logic                  rst_n;
  logic                  const_valid;
  logic [  RP_SET_W-1:0] const_set;
  logic [          11:0] const_index;
  logic [          63:0] const_data;
  logic                  uop_valid;
  logic [           3:0] uop_op;
  logic [  RP_SET_W-1:0] uop_set;
  logic [RP_PRIME_W-1:0] uop_prime;
  logic [           4:0] uop_log_n;
  logic [          15:0] uop_src;
  logic [          15:0] uop_dst;
  logic [  RP_CTX_W-1:0] uop_ctx;
  logic                  uop_skip;
  logic [           6:0] stall_pct;
  logic                  err_en;
  logic [           7:0] err_bank;
  logic [          15:0] err_row;
  logic                  load_req;
  logic                  dump_req;
  logic [          15:0] dump_lo;
  logic [          15:0] dump_hi;

  // observed by the test
  logic                  uop_ready;
  logic                  done_valid;
  logic [  RP_CTX_W-1:0] done_ctx;
  logic                  err_valid;
  logic [  RP_CTX_W-1:0] err_ctx;
  logic [           1:0] err_code;
  logic                  busy;
  logic                  bfly;
  logic [          31:0] grants;
  logic [           3:0] cfg_sel;

  assign cfg_sel = 4'(CFG_SEL);

  rp_const_wr_t const_wr;
  rp_lane_uop_t uop;
  rp_done_t     done;
  rp_err_t      err;
  spad_req_t    spad_req;
  spad_rsp_t    spad_rsp;
  lane_req_t    lane_req;
  lane_rsp_t    lane_rsp;

  always_comb begin
    const_wr       = '0;
    const_wr.valid = const_valid;
    const_wr.set   = const_set;
    const_wr.index = const_index;
    const_wr.data  = const_data;
    uop            = '0;
    uop.hdr.ctx    = uop_ctx;
    uop.hdr.skip   = uop_skip;
    uop.op         = rp_lane_op_e'(uop_op);
    uop.set        = uop_set;
    uop.prime      = uop_prime;
    uop.log_n      = uop_log_n;
    uop.src_a      = uop_src;
    uop.dst        = uop_dst;
  end

  assign done_valid = done.valid;
  assign done_ctx   = done.ctx;
  assign err_valid  = err.valid;
  assign err_ctx    = err.ctx;
  assign err_code   = err.code;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  rp_ntt #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t),
      .lane_req_t(lane_req_t),
      .lane_rsp_t(lane_rsp_t)
  ) u_ntt (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .const_wr_i (const_wr),
      .uop_valid_i(uop_valid),
      .uop_i      (uop),
      .uop_ready_o(uop_ready),
      .done_o     (done),
      .err_o      (err),
      .spad_req_o (spad_req),
      .spad_rsp_i (spad_rsp),
      .lane_req_o (lane_req),
      .lane_rsp_i (lane_rsp),
      .busy_o     (busy),
      .bfly_o     (bfly)
  );

  if (LANE_MODEL) begin : g_lane_model
    tb_lane_model #(
        .CFG       (CFG),
        .lane_req_t(lane_req_t),
        .lane_rsp_t(lane_rsp_t)
    ) u_lane (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .const_wr_i(const_wr),
        .req_i     (lane_req),
        .rsp_o     (lane_rsp)
    );
  end else begin : g_lane
    rp_lane #(
        .CFG       (CFG),
        .lane_req_t(lane_req_t),
        .lane_rsp_t(lane_rsp_t)
    ) u_lane (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .const_wr_i(const_wr),
        .req_i     (lane_req),
        .rsp_o     (lane_rsp)
    );
  end

  // ---------------------------------------------------------------------------
  // Scratchpad model: fixed read latency, random grant stalls
  // ---------------------------------------------------------------------------

  logic      [ROW_BITS-1:0] mem      [       ROWS];
  logic                     gnt;
  logic                     stall;
  logic                     read_err;
  spad_rsp_t                rsp_line [RP_SPAD_LAT];
  spad_rsp_t                read_rsp;

  initial begin
    void'($urandom(SEED));
  end

  always_ff @(posedge clk) begin
    stall <= ($urandom_range(99) < 32'(stall_pct));
  end

  assign gnt = spad_req.valid && !stall;

  always_comb begin
    read_err = 1'b0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (err_en && (32'(err_bank) == bank) && (spad_req.addr[bank] == AW'(err_row))) begin
        read_err = 1'b1;
      end
    end
    read_rsp            = '0;
    read_rsp.rvalid     = gnt && !spad_req.write;
    read_rsp.rctx       = spad_req.ctx;
    read_rsp.err_double = read_err;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      read_rsp.rdata[bank] = mem[spad_req.addr[bank]][bank*RP_BANK_BITS+:RP_BANK_BITS];
    end
  end

  always_ff @(posedge clk) begin
    if (gnt && spad_req.write) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        mem[spad_req.addr[bank]][bank*RP_BANK_BITS+:RP_BANK_BITS] <= spad_req.wdata[bank];
      end
    end
    if (load_req) begin
      $readmemh("spad_load.hex", mem);
    end
    if (dump_req) begin
      $writememh("spad_dump.hex", mem, dump_lo, dump_hi);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < RP_SPAD_LAT; stage++) begin
        rsp_line[stage] <= '0;
      end
      grants <= '0;
    end else begin
      rsp_line[0] <= read_rsp;
      for (int unsigned stage = 1; stage < RP_SPAD_LAT; stage++) begin
        rsp_line[stage] <= rsp_line[stage-1];
      end
      grants <= grants + 32'(gnt);
    end
  end

  always_comb begin
    spad_rsp     = rsp_line[RP_SPAD_LAT-1];
    spad_rsp.gnt = gnt;
    if (!spad_rsp.rvalid) begin
      spad_rsp.rdata = '0;
    end
  end

endmodule
