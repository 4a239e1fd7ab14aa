// =============================================================================
// tb_prng.sv : key generator with a stalling scratchpad write port
// =============================================================================

`include "rp_typedef.svh"

module tb_prng #(
  parameter int unsigned CFG_SEL = 2,
  parameter int unsigned CORES = 0,  // 0 keeps the build's count
  localparam rp_pkg::rp_cfg_t BUILD = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                      (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                      (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                       rp_pkg::RP_CFG_W32_LAYOUT,
  localparam rp_pkg::rp_cfg_t CFG = '{
    word_bits:   BUILD.word_bits,
    lanes:       BUILD.lanes,
    banks:       BUILD.banks,
    rows:        BUILD.rows,
    log_n_max:   BUILD.log_n_max,
    limbs_max:   BUILD.limbs_max,
    sets:        BUILD.sets,
    has_rescale: BUILD.has_rescale,
    prng_cores:  (CORES == 0) ? BUILD.prng_cores : CORES
  },
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned ROW_BITS = BANKS * rp_pkg::RP_BANK_BITS
) (
  input  logic                clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic                rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // parameter-set words
  input  logic                const_valid_i,
  input  logic [         2:0] const_set_i,
  input  logic [        12:0] const_index_i,
  input  logic [        63:0] const_data_i,
  // stream micro-operation
  input  logic                uop_valid_i,
  output logic                uop_ready_o,
  input  logic [rp_pkg::RP_CTX_W-1:0] uop_ctx_i,
  input  logic                uop_skip_i,
  input  logic [         2:0] uop_set_i,
  input  logic [         4:0] uop_log_n_i,
  input  logic [       255:0] uop_seed_i,
  input  logic [         6:0] uop_level_i,
  input  logic [         6:0] uop_key_level_i,
  input  logic [         6:0] uop_q_count_i,
  input  logic [         6:0] uop_p_count_i,
  input  logic [         6:0] uop_digits_i,
  input  logic [         6:0] uop_group_i,
  input  logic [         7:0] uop_window_i,
  input  logic [        15:0] uop_window_row_i,
  // credits and aborts
  input  logic                credit_valid_i,
  input  logic [rp_pkg::RP_CTX_W-1:0] credit_ctx_i,
  input  logic [         6:0] credit_count_i,
  input  logic [rp_pkg::RP_CTX-1:0] abort_i,
  // events
  output logic                done_valid_o,
  output logic [rp_pkg::RP_CTX_W-1:0] done_ctx_o,
  output logic                err_valid_o,
  output logic                busy_o,
  // scratchpad model
  input  logic [         6:0] stall_percent_i,
  input  logic [         5:0] stall_length_i,
  output logic                write_o,
  output logic [        15:0] write_row_o,
  output logic [ROW_BITS-1:0] write_data_o,
  output logic [rp_pkg::RP_CTX_W-1:0] write_ctx_o,
  output logic [         7:0] word_bits_o,
  output logic [         7:0] lanes_o,
  output logic [         7:0] banks_o,
  output logic [         7:0] limbs_o,
  output logic [         7:0] cores_o
);

  import rp_pkg::*;

  `RP_SPAD_TYPEDEFS(CFG)

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  rp_const_wr_t   const_wr;
  rp_stream_uop_t uop;
  rp_credit_t     credit;
  rp_done_t       done;
  /* verilator lint_off UNUSEDSIGNAL */  // only the valid bit is watched
  rp_err_t        err;
  /* verilator lint_on UNUSEDSIGNAL */
  spad_req_t      spad_req;
  spad_rsp_t      spad_rsp;

  always_comb begin
    const_wr       = '0;
    const_wr.valid = const_valid_i;
    const_wr.set   = const_set_i;
    const_wr.index = const_index_i;
    const_wr.data  = const_data_i;

    uop            = '0;
    uop.hdr.ctx    = uop_ctx_i;
    uop.hdr.skip   = uop_skip_i;
    uop.set        = uop_set_i;
    uop.log_n      = uop_log_n_i;
    uop.seed       = uop_seed_i;
    uop.level      = uop_level_i;
    uop.key_level  = uop_key_level_i;
    uop.q_count    = uop_q_count_i;
    uop.p_count    = uop_p_count_i;
    uop.digits     = uop_digits_i;
    uop.group      = uop_group_i;
    uop.window     = uop_window_i;
    uop.window_row = uop_window_row_i;

    credit         = '0;
    credit.valid   = credit_valid_i;
    credit.ctx     = credit_ctx_i;
    credit.count   = credit_count_i;
  end

  rp_prng #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_prng (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .const_wr_i (const_wr),
    .uop_valid_i(uop_valid_i),
    .uop_i      (uop),
    .uop_ready_o(uop_ready_o),
    .credit_i   (credit),
    .abort_i    (abort_i),
    .done_o     (done),
    .err_o      (err),
    .spad_req_o (spad_req),
    .spad_rsp_i (spad_rsp),
    .busy_o     (busy_o)
  );

  assign done_valid_o = done.valid;
  assign done_ctx_o   = done.ctx;
  assign err_valid_o  = err.valid;
  assign word_bits_o  = 8'(CFG.word_bits);
  assign lanes_o      = 8'(CFG.lanes);
  assign banks_o      = 8'(CFG.banks);
  assign limbs_o      = 8'(CFG.limbs_max);
  assign cores_o      = 8'(CFG.prng_cores);

  // ---------------------------------------------------------------------------
  // Scratchpad write port
  // ---------------------------------------------------------------------------

  // The grant is held low for stretches of 1 to stall_length cycles, each
  // started with a chance of stall_percent in a cycle outside a stretch.
  int unsigned stall_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_left_q <= 0;
    end else if (stall_left_q != 0) begin
      stall_left_q <= stall_left_q - 1;
    end else if (stall_length_i != 0 && $urandom_range(0, 99) < 32'(stall_percent_i)) begin
      stall_left_q <= $urandom_range(1, 32'(stall_length_i));
    end
  end

  always_comb begin
    spad_rsp     = '0;
    spad_rsp.gnt = spad_req.valid && (stall_left_q == 0);
  end

  assign write_o     = spad_rsp.gnt;
  assign write_row_o = 16'(spad_req.addr[0]);
  assign write_ctx_o = spad_req.ctx;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      write_data_o[bank*RP_BANK_BITS+:RP_BANK_BITS] = spad_req.wdata[bank];
    end
  end

`ifndef SYNTHESIS
  same_row_every_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_req.valid |-> (spad_req.addr == {BANKS{spad_req.addr[0]}}));

  one_stream_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> !uop_ready_o);

  writes_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_req.valid |-> spad_req.write);

  held_until_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (spad_req.valid && !spad_rsp.gnt) |=> (spad_req.valid && $stable(spad_req)));
`endif

endmodule
