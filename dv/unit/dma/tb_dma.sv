// =============================================================================
// tb_dma.sv : rp_dma testbench with a scratchpad model
// =============================================================================

`include "rp_typedef.svh"
`include "rp_tb_axi.svh"

module tb_dma #(
  parameter int CFG_SEL = 0
) (
  input  logic         clk,
  input  logic         rst_n,
  // ct port, cocotbext-axi names
  `RP_TB_AXI_PORTS(ct),
  // ct micro-operations and events
  input  logic         ct_uop_valid,
  output logic         ct_uop_ready,
  input  logic         ct_uop_write,
  input  logic         ct_uop_skip,
  input  logic [rp_pkg::RP_CTX_W-1:0]   ct_uop_ctx,
  input  logic [63:0]  ct_uop_addr,
  input  logic [15:0]  ct_uop_row,
  input  logic [4:0]   ct_uop_log_n,
  output logic         ct_done_valid,
  output logic [rp_pkg::RP_CTX_W-1:0]   ct_done_ctx,
  output logic         ct_err_valid,
  output logic [rp_pkg::RP_CTX_W-1:0]   ct_err_ctx,
  output logic [1:0]   ct_err_code,
  output logic         ct_busy,
  // key port, cocotbext-axi names
  `RP_TB_AXI_PORTS(key),
  // key streams, credits, aborts and events
  input  logic         key_uop_valid,
  output logic         key_uop_ready,
  input  logic         key_uop_skip,
  input  logic [rp_pkg::RP_CTX_W-1:0]   key_uop_ctx,
  input  logic [4:0]   key_uop_log_n,
  input  logic [63:0]  key_uop_addr,
  input  logic [31:0]  key_uop_digit_bytes,
  input  logic [6:0]   key_uop_level,
  input  logic [6:0]   key_uop_key_level,
  input  logic [6:0]   key_uop_p_count,
  input  logic [6:0]   key_uop_digits,
  input  logic [6:0]   key_uop_group,
  input  logic [7:0]   key_uop_window,
  input  logic [15:0]  key_uop_window_row,
  input  logic         credit_valid,
  input  logic [rp_pkg::RP_CTX_W-1:0]   credit_ctx,
  input  logic [6:0]   credit_count,
  input  logic [rp_pkg::RP_CTX-1:0]   abort,
  output logic         key_done_valid,
  output logic [rp_pkg::RP_CTX_W-1:0]   key_done_ctx,
  output logic         key_err_valid,
  output logic [rp_pkg::RP_CTX_W-1:0]   key_err_ctx,
  output logic [1:0]   key_err_code,
  output logic         key_busy,
  // desc client reads
  input  logic         desc_valid,
  output logic         desc_ready,
  input  logic [63:0]  desc_addr,
  input  logic [4:0]   desc_beats,
  output logic         desc_data_valid,
  output logic [511:0] desc_data,
  output logic         desc_last,
  output logic         desc_err,
  // completion writes
  input  logic         cpl_valid,
  output logic         cpl_ready,
  input  logic [63:0]  cpl_addr,
  input  logic [511:0] cpl_data,
  input  logic [63:0]  cpl_strb,
  output logic         cpl_done,
  output logic         cpl_err,
  // tbl client reads
  input  logic         tbl_valid,
  output logic         tbl_ready,
  input  logic [63:0]  tbl_addr,
  input  logic [4:0]   tbl_beats,
  output logic         tbl_data_valid,
  output logic [511:0] tbl_data,
  output logic         tbl_last,
  output logic         tbl_err,
  // rec client reads
  input  logic         rec_valid,
  output logic         rec_ready,
  input  logic [63:0]  rec_addr,
  input  logic [4:0]   rec_beats,
  output logic         rec_data_valid,
  output logic [511:0] rec_data,
  output logic         rec_last,
  output logic         rec_err,
  // scratchpad model controls
  input  logic [7:0]   spad_stall,
  input  logic [7:0]   spad_hold,
  input  logic [31:0]  spad_seed,
  input  logic         ecc_en,
  input  logic [15:0]  ecc_row,
  output logic [31:0]  spad_writes,
  output logic [31:0]  spad_reads,
  output logic [31:0]  held_rows,
  output logic         idle
);

  import rp_pkg::*;

  localparam rp_cfg_t CFG = (CFG_SEL == 0) ? RP_CFG_W64_FULL
                          : (CFG_SEL == 1) ? RP_CFG_W32_FULL
                          : (CFG_SEL == 2) ? RP_CFG_W64_LAYOUT
                          :                  RP_CFG_W32_LAYOUT;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned ROWS  = CFG.rows;

  `RP_SPAD_TYPEDEFS(CFG)

  rp_axi_req_t ct_req;
  rp_axi_rsp_t ct_rsp;
  rp_axi_req_t key_req;
  rp_axi_rsp_t key_rsp;
  rp_dma_uop_t ct_uop;
  rp_stream_uop_t key_uop;
  rp_credit_t  credit;
  rp_done_t    ct_done;
  rp_done_t    key_done;
  rp_err_t     ct_err;
  rp_err_t     key_err;
  spad_req_t   ct_spad_req;
  spad_rsp_t   ct_spad_rsp;
  spad_req_t   key_spad_req;
  spad_rsp_t   key_spad_rsp;
  rp_mrd_req_t desc_req;
  rp_mrd_rsp_t desc_rsp;
  rp_mwr_req_t cpl_req;
  rp_mwr_rsp_t cpl_rsp;
  rp_mrd_req_t tbl_req;
  rp_mrd_rsp_t tbl_rsp;
  rp_mrd_req_t rec_req;
  rp_mrd_rsp_t rec_rsp;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

`ifdef RP_GATE_DMA
  // synthesized netlist of rp_dma_syn at this CFG_SEL, whose struct ports are flat vectors
  rp_dma_syn u_dma (
`else
  rp_dma #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_dma (
`endif
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .ct_req_o       (ct_req),
    .ct_rsp_i       (ct_rsp),
    .key_req_o      (key_req),
    .key_rsp_i      (key_rsp),
    .ct_uop_valid_i (ct_uop_valid),
    .ct_uop_i       (ct_uop),
    .ct_uop_ready_o (ct_uop_ready),
    .ct_done_o      (ct_done),
    .ct_err_o       (ct_err),
    .key_uop_valid_i(key_uop_valid),
    .key_uop_i      (key_uop),
    .key_uop_ready_o(key_uop_ready),
    .key_done_o     (key_done),
    .key_err_o      (key_err),
    .credit_i       (credit),
    .abort_i        (abort),
    .ct_spad_req_o  (ct_spad_req),
    .ct_spad_rsp_i  (ct_spad_rsp),
    .key_spad_req_o (key_spad_req),
    .key_spad_rsp_i (key_spad_rsp),
    .desc_rd_req_i  (desc_req),
    .desc_rd_rsp_o  (desc_rsp),
    .cpl_wr_req_i   (cpl_req),
    .cpl_wr_rsp_o   (cpl_rsp),
    .tbl_rd_req_i   (tbl_req),
    .tbl_rd_rsp_o   (tbl_rsp),
    .rec_rd_req_i   (rec_req),
    .rec_rd_rsp_o   (rec_rsp),
    .ct_busy_o      (ct_busy),
    .key_busy_o     (key_busy),
    .idle_o         (idle)
  );

  // ---------------------------------------------------------------------------
  // Flattened ports
  // ---------------------------------------------------------------------------

  `RP_TB_AXI_FLAT(ct, ct_req, ct_rsp);
  `RP_TB_AXI_FLAT(key, key_req, key_rsp);

  always_comb begin
    ct_uop                = '0;
    ct_uop.hdr.ctx        = ct_uop_ctx;
    ct_uop.hdr.skip       = ct_uop_skip;
    ct_uop.hdr.wait_unit  = rp_pkg::UNIT_NONE;
    ct_uop.write          = ct_uop_write;
    ct_uop.addr           = ct_uop_addr;
    ct_uop.row            = ct_uop_row;
    ct_uop.log_n          = ct_uop_log_n;
  end

  assign ct_done_valid = ct_done.valid;
  assign ct_done_ctx   = ct_done.ctx;
  assign ct_err_valid  = ct_err.valid;
  assign ct_err_ctx    = ct_err.ctx;
  assign ct_err_code   = ct_err.code;

  always_comb begin
    key_uop                = '0;
    key_uop.hdr.ctx        = key_uop_ctx;
    key_uop.hdr.skip       = key_uop_skip;
    key_uop.hdr.wait_unit  = rp_pkg::UNIT_NONE;
    key_uop.log_n          = key_uop_log_n;
    key_uop.addr           = key_uop_addr;
    key_uop.digit_bytes    = key_uop_digit_bytes;
    key_uop.level          = key_uop_level;
    key_uop.key_level      = key_uop_key_level;
    key_uop.q_count        = key_uop_key_level;
    key_uop.p_count        = key_uop_p_count;
    key_uop.digits         = key_uop_digits;
    key_uop.group          = key_uop_group;
    key_uop.window         = key_uop_window;
    key_uop.window_row     = key_uop_window_row;
  end

  assign credit.valid = credit_valid;
  assign credit.ctx   = credit_ctx;
  assign credit.count = credit_count;

  assign key_done_valid = key_done.valid;
  assign key_done_ctx   = key_done.ctx;
  assign key_err_valid  = key_err.valid;
  assign key_err_ctx    = key_err.ctx;
  assign key_err_code   = key_err.code;

  always_comb begin
    desc_req            = '0;
    desc_req.valid      = desc_valid;
    desc_req.addr       = desc_addr;
    desc_req.beats      = desc_beats;
    desc_req.data_ready = 1'b1;
  end

  assign desc_ready      = desc_rsp.ready;
  assign desc_data_valid = desc_rsp.data_valid;
  assign desc_data       = desc_rsp.data;
  assign desc_last       = desc_rsp.last;
  assign desc_err        = desc_rsp.err;

  always_comb begin
    tbl_req            = '0;
    tbl_req.valid      = tbl_valid;
    tbl_req.addr       = tbl_addr;
    tbl_req.beats      = tbl_beats;
    tbl_req.data_ready = 1'b1;
  end

  assign tbl_ready      = tbl_rsp.ready;
  assign tbl_data_valid = tbl_rsp.data_valid;
  assign tbl_data       = tbl_rsp.data;
  assign tbl_last       = tbl_rsp.last;
  assign tbl_err        = tbl_rsp.err;

  always_comb begin
    rec_req            = '0;
    rec_req.valid      = rec_valid;
    rec_req.addr       = rec_addr;
    rec_req.beats      = rec_beats;
    rec_req.data_ready = 1'b1;
  end

  assign rec_ready      = rec_rsp.ready;
  assign rec_data_valid = rec_rsp.data_valid;
  assign rec_data       = rec_rsp.data;
  assign rec_last       = rec_rsp.last;
  assign rec_err        = rec_rsp.err;

  always_comb begin
    cpl_req       = '0;
    cpl_req.valid = cpl_valid;
    cpl_req.addr  = cpl_addr;
    cpl_req.data  = cpl_data;
    cpl_req.strb  = cpl_strb;
  end

  assign cpl_ready = cpl_rsp.ready;
  assign cpl_done  = cpl_rsp.done;
  assign cpl_err   = cpl_rsp.err;

  // ---------------------------------------------------------------------------
  // Scratchpad model
  // ---------------------------------------------------------------------------
  // One access per cycle over both ports, round robin, with grants withheld
  // at random (spad_stall out of 256). Reads return RP_SPAD_LAT cycles after
  // the grant; a read of row ecc_row reports an uncorrectable word.
  //
  // With spad_hold set, every ct write is also refused for its first
  // spad_hold cycles. held_rows counts held writes that another ct write
  // follows in the cycle after the grant. The row behind such a write waited
  // in the load engine from the cycle its buffer data arrived.

  logic [BANKS-1:0][RP_BANK_BITS-1:0] spad_mem [ROWS];
  logic [31:0]                        lfsr_q;
  logic                               rr_q;
  logic                               stall;
  logic                               ct_waiting_q;
  logic                               ct_first;
  logic [7:0]                         hold_q;
  logic                               hold_now;
  logic                               ct_held_q;
  logic                               held_grant_q;
  logic                               gnt_ct;
  logic                               gnt_key;
  spad_req_t                          granted;

  typedef struct packed {
    logic                               valid;
    logic                               key;
    logic [RP_CTX_W-1:0]                ctx;
    logic [BANKS-1:0][RP_BANK_BITS-1:0] data;
    logic                               err;
  } read_t;

  read_t read_pipe_q [RP_SPAD_LAT];
  read_t read_now;

  initial begin
    for (int row = 0; row < ROWS; row++) begin
      spad_mem[row] = '0;
    end
  end

  assign ct_first = ct_spad_req.valid && ct_spad_req.write && !ct_waiting_q;
  assign hold_now = (hold_q != '0) || (ct_first && (spad_hold != '0));
  assign stall    = (lfsr_q[7:0] < spad_stall) || hold_now;
  assign gnt_ct  = !stall && ct_spad_req.valid && (!key_spad_req.valid || !rr_q);
  assign gnt_key = !stall && key_spad_req.valid && !gnt_ct;
  assign granted = gnt_key ? key_spad_req : ct_spad_req;

  always_comb begin
    read_now       = '0;
    read_now.valid = (gnt_ct || gnt_key) && !granted.write;
    read_now.key   = gnt_key;
    read_now.ctx   = granted.ctx;
    read_now.err   = ecc_en && (32'(granted.addr[0]) == 32'(ecc_row));
    for (int bank = 0; bank < BANKS; bank++) begin
      read_now.data[bank] = spad_mem[granted.addr[bank]][bank];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q      <= spad_seed | 32'd1;
      rr_q        <= 1'b0;
      spad_writes <= '0;
      spad_reads  <= '0;
      ct_waiting_q <= 1'b0;
      hold_q       <= '0;
      ct_held_q    <= 1'b0;
      held_grant_q <= 1'b0;
      held_rows    <= '0;
      for (int stage = 0; stage < RP_SPAD_LAT; stage++) begin
        read_pipe_q[stage] <= '0;
      end
    end else begin
      lfsr_q <= {lfsr_q[30:0], lfsr_q[31] ^ lfsr_q[21] ^ lfsr_q[1] ^ lfsr_q[0]};

      // held ct writes
      ct_waiting_q <= ct_spad_req.valid && !gnt_ct;
      if (hold_q != '0) begin
        hold_q <= hold_q - 8'd1;
      end else if (ct_first && (spad_hold != '0)) begin
        hold_q <= spad_hold - 8'd1;
      end
      if (gnt_ct) begin
        ct_held_q <= 1'b0;
      end else if (hold_now && ct_spad_req.valid) begin
        ct_held_q <= 1'b1;
      end
      held_grant_q <= gnt_ct && ct_spad_req.write && ct_held_q;
      if (held_grant_q && ct_spad_req.valid && ct_spad_req.write) begin
        held_rows <= held_rows + 1;
      end

      if (gnt_ct || gnt_key) begin
        rr_q <= gnt_ct;
      end
      if ((gnt_ct || gnt_key) && granted.write) begin
        spad_writes <= spad_writes + 1;
      end
      if (read_now.valid) begin
        spad_reads <= spad_reads + 1;
      end
      read_pipe_q[0] <= read_now;
      for (int stage = 1; stage < RP_SPAD_LAT; stage++) begin
        read_pipe_q[stage] <= read_pipe_q[stage-1];
      end
    end
  end

  // a plain always block, because the initial block clears the array too
  always @(posedge clk) begin
    if ((gnt_ct || gnt_key) && granted.write) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        spad_mem[granted.addr[bank]][bank] <= granted.wdata[bank];
      end
    end
  end

  always_comb begin
    ct_spad_rsp            = '0;
    ct_spad_rsp.gnt        = gnt_ct;
    ct_spad_rsp.rvalid     = read_pipe_q[RP_SPAD_LAT-1].valid && !read_pipe_q[RP_SPAD_LAT-1].key;
    ct_spad_rsp.rctx       = read_pipe_q[RP_SPAD_LAT-1].ctx;
    ct_spad_rsp.rdata      = read_pipe_q[RP_SPAD_LAT-1].data;
    ct_spad_rsp.err_double = read_pipe_q[RP_SPAD_LAT-1].err;
    key_spad_rsp            = '0;
    key_spad_rsp.gnt        = gnt_key;
    key_spad_rsp.rvalid     = read_pipe_q[RP_SPAD_LAT-1].valid && read_pipe_q[RP_SPAD_LAT-1].key;
    key_spad_rsp.rctx       = read_pipe_q[RP_SPAD_LAT-1].ctx;
    key_spad_rsp.rdata      = read_pipe_q[RP_SPAD_LAT-1].data;
    key_spad_rsp.err_double = read_pipe_q[RP_SPAD_LAT-1].err;
  end

  // requesters hold every field until granted
  ct_spad_held : assert property (@(posedge clk) disable iff (!rst_n)
    ct_spad_req.valid && !gnt_ct |=> ct_spad_req.valid && $stable(ct_spad_req));
  key_spad_held : assert property (@(posedge clk) disable iff (!rst_n)
    key_spad_req.valid && !gnt_key |=> key_spad_req.valid && $stable(key_spad_req));
  spad_in_range : assert property (@(posedge clk) disable iff (!rst_n)
    (gnt_ct || gnt_key) |-> 32'(granted.addr[0]) < ROWS);

  // no valid while reset is held
  quiet_in_reset : assert property (@(posedge clk)
    !rst_n |-> !ct_req.ar_valid && !ct_req.aw_valid && !ct_req.w_valid
               && !key_req.ar_valid && !key_req.aw_valid && !key_req.w_valid
               && !ct_spad_req.valid && !key_spad_req.valid);

`ifdef RP_GATE_DMA
  // ---------------------------------------------------------------------------
  // Control outputs of the netlist
  // ---------------------------------------------------------------------------
  // The netlist starts from X. Once reset has been applied, every valid, ready,
  // done, error and busy output must be known at every clock edge.

  logic        reset_seen;
  logic [30:0] controls;

  assign controls = {
    ct_req.aw_valid, ct_req.w_valid, ct_req.b_ready, ct_req.ar_valid, ct_req.r_ready,
    key_req.aw_valid, key_req.w_valid, key_req.b_ready, key_req.ar_valid, key_req.r_ready,
    ct_uop_ready, ct_done.valid, ct_err.valid, key_uop_ready, key_done.valid, key_err.valid,
    ct_spad_req.valid, key_spad_req.valid,
    desc_rsp.ready, desc_rsp.data_valid, tbl_rsp.ready, tbl_rsp.data_valid,
    rec_rsp.ready, rec_rsp.data_valid, cpl_rsp.ready, cpl_rsp.done, cpl_rsp.err,
    ct_busy, key_busy, idle, rst_n
  };

  initial begin
    reset_seen = 1'b0;
  end

  always @(negedge rst_n) begin
    reset_seen = 1'b1;
  end

  controls_known :
  assert property (@(posedge clk) (reset_seen && rst_n === 1'b1) |-> !$isunknown(controls))
  else $error("control output unknown after reset: %b", controls);
`endif

endmodule
