// =============================================================================
// tb_auto.sv : automorphism unit with a scratchpad model
// =============================================================================

`include "rp_typedef.svh"

module tb_auto #(
  parameter int unsigned CFG_SEL = 2,
  localparam rp_pkg::rp_cfg_t CFG = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                    (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                    (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                     rp_pkg::RP_CFG_W32_LAYOUT,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned MODEL_ROWS = 2048
) (
  input  logic        clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // micro-operations
  input  logic        uop_valid_i,
  input  logic [ 4:0] uop_log_n_i,
  input  logic [16:0] uop_k_i,
  input  logic [15:0] uop_src_row_i,
  input  logic [15:0] uop_dst_row_i,
  input  logic [rp_pkg::RP_CTX_W-1:0] uop_ctx_i,
  input  logic        uop_skip_i,
  output logic        uop_ready_o,
  // events
  output logic        done_valid_o,
  output logic [rp_pkg::RP_CTX_W-1:0] done_ctx_o,
  output logic        err_valid_o,
  output logic [rp_pkg::RP_CTX_W-1:0] err_ctx_o,
  output logic [ 1:0] err_code_o,
  output logic        busy_o,
  // scratchpad model
  input  logic [ 6:0] stall_percent_i,
  input  logic        poison_valid_i,
  input  logic [15:0] poison_row_i,
  output logic [31:0] accesses_o,
  output logic [31:0] reads_o,
  output logic [ 7:0] word_bits_o,
  output logic [ 7:0] lanes_o,
  output logic [ 7:0] banks_o,
  output logic [ 4:0] log_n_max_o,
  output logic [15:0] model_rows_o
);

  import rp_pkg::*;

  `RP_SPAD_TYPEDEFS(CFG)

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  rp_auto_uop_t uop;
  rp_done_t     done;
  rp_err_t      err;
  spad_req_t    spad_req;
  spad_rsp_t    spad_rsp;

  always_comb begin
    uop               = '0;
    uop.hdr.ctx       = uop_ctx_i;
    uop.hdr.skip      = uop_skip_i;
    uop.hdr.wait_unit = UNIT_NONE;
    uop.log_n         = uop_log_n_i;
    uop.k             = uop_k_i;
    uop.src_row       = uop_src_row_i;
    uop.dst_row       = uop_dst_row_i;
  end

  rp_auto #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_auto (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .uop_valid_i(uop_valid_i),
    .uop_i      (uop),
    .uop_ready_o(uop_ready_o),
    .done_o     (done),
    .err_o      (err),
    .spad_req_o (spad_req),
    .spad_rsp_i (spad_rsp),
    .busy_o     (busy_o)
  );

  assign done_valid_o = done.valid;
  assign done_ctx_o   = done.ctx;
  assign err_valid_o  = err.valid;
  assign err_ctx_o    = err.ctx;
  assign err_code_o   = err.code;
  assign word_bits_o  = 8'(CFG.word_bits);
  assign lanes_o      = 8'(CFG.lanes);
  assign banks_o      = 8'(CFG.banks);
  assign log_n_max_o  = 5'(CFG.log_n_max);
  assign model_rows_o = 16'(MODEL_ROWS);

  // ---------------------------------------------------------------------------
  // Scratchpad model
  // ---------------------------------------------------------------------------

  // One access per cycle, granted at random. Read data is taken at the grant
  // and returned RP_SPAD_LAT cycles later; a read of the poisoned row reports
  // an uncorrectable error.
  logic [RP_BANK_BITS-1:0] mem[MODEL_ROWS*BANKS];
  logic                    stall_q;
  spad_rsp_t               read_pipe_q[RP_SPAD_LAT];
  spad_rsp_t               granted_read;

  always_ff @(posedge clk_i) begin
    stall_q <= ($urandom_range(0, 99) < 32'(stall_percent_i));
  end

  always_comb begin
    granted_read        = '0;
    granted_read.rvalid = spad_req.valid && !stall_q && !spad_req.write;
    granted_read.rctx   = spad_req.ctx;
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
      accesses_o <= '0;
      reads_o    <= '0;
    end else begin
      read_pipe_q[0] <= granted_read;
      for (int unsigned stage = 1; stage < RP_SPAD_LAT; stage++) begin
        read_pipe_q[stage] <= read_pipe_q[stage-1];
      end
      if (spad_req.valid && !stall_q) begin
        accesses_o <= accesses_o + 1'b1;
      end
      if (granted_read.rvalid) begin
        reads_o <= reads_o + 1'b1;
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

  write_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (spad_req.valid && spad_req.write) |-> !$isunknown(spad_req.wdata));
`endif

endmodule
