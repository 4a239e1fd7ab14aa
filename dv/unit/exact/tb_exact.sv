// =============================================================================
// tb_exact.sv : conversion path with a scratchpad model
// =============================================================================

`include "rp_typedef.svh"

module tb_exact #(
  parameter int unsigned CFG_SEL = 4,
  parameter int unsigned MODEL_ROWS = 16384
) (
  input  logic         clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic         rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // constant broadcast
  input  logic         wr_valid_i,
  input  logic         wr_conv_valid_i,
  input  logic [  2:0] wr_set_i,
  input  logic [rp_pkg::RP_CTX_W-1:0] wr_ctx_i,
  input  logic         wr_slot_i,
  input  logic [ 12:0] wr_index_i,
  input  logic [ 63:0] wr_data_i,
  // conversion micro-operations
  input  logic         bop_valid_i,
  input  logic [  3:0] bop_op_i,
  input  logic [rp_pkg::RP_CTX_W-1:0] bop_ctx_i,
  input  logic [  2:0] bop_set_i,
  input  logic [  4:0] bop_log_n_i,
  input  logic [  6:0] bop_level_i,
  input  logic [  6:0] bop_p_count_i,
  input  logic [  6:0] bop_q_count_i,
  input  logic [  6:0] bop_a_count_i,
  input  logic [  5:0] bop_lift_e_i,
  input  logic [  7:0] bop_slot_i,
  input  logic [ 15:0] bop_src_row_i,
  input  logic [ 15:0] bop_aux_row_i,
  input  logic [ 15:0] bop_dst_row_i,
  output logic         bop_ready_o,
  output logic [ 31:0] bop_dones_o,
  // lane micro-operations
  input  logic         lop_valid_i,
  input  logic [  3:0] lop_op_i,
  input  logic [rp_pkg::RP_CTX_W-1:0] lop_ctx_i,
  input  logic [  2:0] lop_set_i,
  input  logic [  5:0] lop_prime_i,
  input  logic [  4:0] lop_log_n_i,
  input  logic [ 15:0] lop_src_a_i,
  input  logic [ 15:0] lop_src_b_i,
  input  logic [ 15:0] lop_dst_i,
  input  logic         lop_lookup_i,
  input  logic [ 63:0] lop_constant_i,
  output logic         lop_ready_o,
  output logic [ 31:0] lop_dones_o,
  output logic [ 31:0] errors_o,
  // scratchpad model
  input  logic [  6:0] stall_percent_i,
  output logic [ 31:0] cycles_o,
  output logic [ 31:0] accesses_o,
  output logic [  7:0] word_bits_o,
  output logic [  7:0] lanes_o,
  output logic [  7:0] banks_o,
  output logic [ 15:0] rows_o,
  output logic         has_rescale_o
);

  import rp_pkg::*;
  import rp_bconv_pkg::*;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  // The exactness configurations of rp_tb_top (CFG_SEL 4 and 5); 0 to 3 are the builds.
  localparam rp_cfg_t CFG_W64_EXACT = '{
    word_bits:   64,
    lanes:       8,
    banks:       8,
    rows:        32768,
    log_n_max:   12,
    limbs_max:   64,
    sets:        8,
    has_rescale: 1'b1,
    prng_cores:  6
  };

  localparam rp_cfg_t CFG_W32_EXACT = '{
    word_bits:   32,
    lanes:       8,
    banks:       4,
    rows:        32768,
    log_n_max:   12,
    limbs_max:   64,
    sets:        8,
    has_rescale: 1'b0,
    prng_cores:  6
  };

  localparam rp_cfg_t CFG = (CFG_SEL == 0) ? RP_CFG_W64_FULL   :
                            (CFG_SEL == 1) ? RP_CFG_W32_FULL   :
                            (CFG_SEL == 2) ? RP_CFG_W64_LAYOUT :
                            (CFG_SEL == 3) ? RP_CFG_W32_LAYOUT :
                            (CFG_SEL == 4) ? CFG_W64_EXACT     :
                                             CFG_W32_EXACT;

  localparam int unsigned BANKS = CFG.banks;

  `RP_SPAD_TYPEDEFS(CFG)
  `RP_LANE_TYPEDEFS(CFG)

  // ---------------------------------------------------------------------------
  // Micro-operations and constants
  // ---------------------------------------------------------------------------

  rp_const_wr_t        const_wr;
  rp_bconv_uop_t       bop;
  rp_lane_uop_t        lop;
  rp_done_t            scale_done;
  rp_err_t             scale_err;
  /* verilator lint_off UNUSEDSIGNAL */  // credits belong to the inner product only
  rp_credit_t          credit;
  logic                bconv_busy;
  rp_lane_uop_t        ntt_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  rp_bconv_pass_t      pass;
  logic                pass_valid;
  logic                pass_ready;
  rp_bconv_const_req_t src_const_req;
  rp_bconv_const_req_t dst_const_req;
  rp_bconv_const_req_t mac_const_req;
  rp_bconv_src_const_t src_const;
  rp_bconv_dst_const_t dst_const;
  logic [63:0]         mac_const;
  rp_done_t            bconv_done;
  rp_err_t             bconv_err;
  logic                lookup_valid;
  logic [ 2:0]         lookup_set;
  logic [12:0]         lookup_index;
  logic [63:0]         lookup_data;
  logic                ntt_uop_valid;
  logic                ew_uop_valid;
  rp_lane_uop_t        ew_uop;
  logic                ew_uop_ready;
  logic                ew_busy;
  lane_req_t           ntt_lane_req;
  lane_req_t           ew_lane_req;
  lane_req_t           lane_req;
  lane_rsp_t           lane_rsp;
  rp_done_t            ew_done;
  rp_err_t             ew_err;
  rp_done_t            lane_done;
  rp_err_t             lane_err;
  spad_req_t           ew_spad_req;
  spad_rsp_t           ew_spad_rsp;
  spad_req_t           bconv_spad_req;
  spad_rsp_t           bconv_spad_rsp;

  always_comb begin
    const_wr            = '0;
    const_wr.valid      = wr_valid_i;
    const_wr.conv_valid = wr_conv_valid_i;
    const_wr.set        = wr_set_i;
    const_wr.ctx        = wr_ctx_i;
    const_wr.slot       = wr_slot_i;
    const_wr.index      = wr_index_i;
    const_wr.data       = wr_data_i;

    bop                 = '0;
    bop.hdr.ctx         = bop_ctx_i;
    bop.hdr.wait_unit   = UNIT_NONE;
    bop.op              = rp_bconv_op_e'(bop_op_i);
    bop.set             = bop_set_i;
    bop.log_n           = bop_log_n_i;
    bop.level           = bop_level_i;
    bop.p_count         = bop_p_count_i;
    bop.q_count         = bop_q_count_i;
    bop.a_count         = bop_a_count_i;
    bop.lift_e          = bop_lift_e_i;
    bop.slot            = bop_slot_i;
    bop.src_row         = bop_src_row_i;
    bop.aux_row         = bop_aux_row_i;
    bop.dst_row         = bop_dst_row_i;

    lop                 = '0;
    lop.hdr.ctx         = lop_ctx_i;
    lop.hdr.wait_unit   = UNIT_NONE;
    lop.op              = rp_lane_op_e'(lop_op_i);
    lop.set             = lop_set_i;
    lop.prime           = lop_prime_i;
    lop.log_n           = lop_log_n_i;
    lop.src_a           = lop_src_a_i;
    lop.src_b           = lop_src_b_i;
    lop.dst             = lop_dst_i;
    lop.lookup          = lop_lookup_i;
    lop.constant        = lop_constant_i;
  end

  // ---------------------------------------------------------------------------
  // Conversion front end and array
  // ---------------------------------------------------------------------------

  rp_scale #(
    .CFG(CFG)
  ) u_scale (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .const_wr_i     (const_wr),
    .uop_valid_i    (bop_valid_i),
    .uop_i          (bop),
    .uop_ready_o    (bop_ready_o),
    .done_o         (scale_done),
    .err_o          (scale_err),
    .credit_o       (credit),
    .pass_valid_o   (pass_valid),
    .pass_o         (pass),
    .pass_ready_i   (pass_ready),
    .src_const_req_i(src_const_req),
    .src_const_o    (src_const),
    .dst_const_req_i(dst_const_req),
    .dst_const_o    (dst_const),
    .mac_const_req_i(mac_const_req),
    .mac_const_o    (mac_const),
    .bconv_done_i   (bconv_done),
    .bconv_err_i    (bconv_err),
    .lookup_valid_i (lookup_valid),
    .lookup_set_i   (lookup_set),
    .lookup_index_i (lookup_index),
    .lookup_data_o  (lookup_data)
  );

  rp_bconv #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_bconv (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pass_valid_i   (pass_valid),
    .pass_i         (pass),
    .pass_ready_o   (pass_ready),
    .src_const_req_o(src_const_req),
    .src_const_i    (src_const),
    .dst_const_req_o(dst_const_req),
    .dst_const_i    (dst_const),
    .mac_const_req_o(mac_const_req),
    .mac_const_i    (mac_const),
    .spad_req_o     (bconv_spad_req),
    .spad_rsp_i     (bconv_spad_rsp),
    .done_o         (bconv_done),
    .err_o          (bconv_err),
    .busy_o         (bconv_busy)
  );

  // ---------------------------------------------------------------------------
  // Lane step
  // ---------------------------------------------------------------------------

  // The path sends no transform, so the transform side of the lane queue stays idle.
  assign ntt_lane_req = '0;

  rp_lane_ctrl #(
    .CFG       (CFG),
    .lane_req_t(lane_req_t)
  ) u_lane_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .uop_valid_i    (lop_valid_i),
    .uop_i          (lop),
    .uop_ready_o    (lop_ready_o),
    .walk_uop_valid_i(1'b0),
    .walk_uop_i      ('0),
    .walk_uop_ready_o(),
    .ntt_uop_valid_o(ntt_uop_valid),
    .ntt_uop_o      (ntt_uop),
    .ntt_uop_ready_i(1'b0),
    .ntt_busy_i     (1'b0),
    .ew_uop_valid_o (ew_uop_valid),
    .ew_uop_o       (ew_uop),
    .ew_uop_ready_i (ew_uop_ready),
    .ew_busy_i      (ew_busy),
    .ntt_lane_req_i (ntt_lane_req),
    .ew_lane_req_i  (ew_lane_req),
    .lane_req_o     (lane_req),
    .lookup_valid_o (lookup_valid),
    .lookup_set_o   (lookup_set),
    .lookup_index_o (lookup_index),
    .lookup_data_i  (lookup_data),
    .ntt_done_i     ('0),
    .ew_done_i      (ew_done),
    .done_o         (lane_done),
    .ntt_err_i      ('0),
    .ew_err_i       (ew_err),
    .err_o          (lane_err)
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
    .spad_req_o (ew_spad_req),
    .spad_rsp_i (ew_spad_rsp),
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

  // completions and errors are counted, so that the testbench can poll them at any interval
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bop_dones_o <= '0;
      lop_dones_o <= '0;
      errors_o    <= '0;
    end else begin
      bop_dones_o <= bop_dones_o + 32'(scale_done.valid);
      lop_dones_o <= lop_dones_o + 32'(lane_done.valid);
      errors_o    <= errors_o + 32'(scale_err.valid) + 32'(lane_err.valid);
    end
  end

  assign word_bits_o      = 8'(CFG.word_bits);
  assign lanes_o          = 8'(CFG.lanes);
  assign banks_o          = 8'(CFG.banks);
  assign rows_o           = 16'(MODEL_ROWS);
  assign has_rescale_o    = CFG.has_rescale;

  // ---------------------------------------------------------------------------
  // Scratchpad model
  // ---------------------------------------------------------------------------

  // Every access touches one row in every bank, so the model grants one access
  // per cycle, rp_ew ahead of rp_bconv as in the scratchpad's priority order.
  // Read data arrives RP_SPAD_LAT cycles after the grant and is valid for one
  // cycle only, noise before and after, as the RAM macros hold it.
  logic [BANKS-1:0][RP_BANK_BITS-1:0] mem[MODEL_ROWS];
  logic                               stall_q;
  logic                               ew_gnt;
  logic                               bconv_gnt;
  spad_req_t                          granted;
  spad_rsp_t                          read_data;
  logic [RP_SPAD_LAT-1:0]             ew_read_q;
  logic [RP_SPAD_LAT-1:0]             bconv_read_q;
  logic [RP_SPAD_LAT-1:0][RP_CTX_W-1:0]                read_ctx_q;
  logic [RP_SPAD_LAT-1:0][BANKS-1:0][RP_BANK_BITS-1:0] read_pipe_q;

  always_ff @(posedge clk_i) begin
    stall_q <= ($urandom_range(0, 99) < 32'(stall_percent_i));
  end

  assign ew_gnt    = ew_spad_req.valid && !stall_q;
  assign bconv_gnt = bconv_spad_req.valid && !stall_q && !ew_spad_req.valid;
  assign granted   = ew_spad_req.valid ? ew_spad_req : bconv_spad_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ew_read_q    <= '0;
      bconv_read_q <= '0;
      cycles_o     <= '0;
      accesses_o   <= '0;
    end else begin
      ew_read_q    <= {ew_read_q[RP_SPAD_LAT-2:0], ew_gnt && !ew_spad_req.write};
      bconv_read_q <= {bconv_read_q[RP_SPAD_LAT-2:0], bconv_gnt && !bconv_spad_req.write};
      cycles_o     <= cycles_o + 1'b1;
      if (ew_gnt || bconv_gnt) begin
        accesses_o <= accesses_o + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_pipe_q[0] <= mem[32'(granted.addr[0])];
    read_ctx_q[0]  <= granted.ctx;
    for (int unsigned stage = 1; stage < RP_SPAD_LAT; stage++) begin
      read_pipe_q[stage] <= read_pipe_q[stage-1];
      read_ctx_q[stage]  <= read_ctx_q[stage-1];
    end
    if ((ew_gnt || bconv_gnt) && granted.write) begin
      mem[32'(granted.addr[0])] <= granted.wdata;
    end
  end

  always_comb begin
    read_data        = '0;
    read_data.rctx   = read_ctx_q[RP_SPAD_LAT-1];
    read_data.rdata  = read_pipe_q[RP_SPAD_LAT-1];

    ew_spad_rsp        = read_data;
    ew_spad_rsp.gnt    = ew_gnt;
    ew_spad_rsp.rvalid = ew_read_q[RP_SPAD_LAT-1];
    if (!ew_spad_rsp.rvalid) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        ew_spad_rsp.rdata[bank] = {$urandom, $urandom, $urandom, $urandom};
      end
    end

    bconv_spad_rsp        = read_data;
    bconv_spad_rsp.gnt    = bconv_gnt;
    bconv_spad_rsp.rvalid = bconv_read_q[RP_SPAD_LAT-1];
    if (!bconv_spad_rsp.rvalid) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        bconv_spad_rsp.rdata[bank] = {$urandom, $urandom, $urandom, $urandom};
      end
    end
  end

`ifndef SYNTHESIS
  row_in_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ew_spad_req.valid || bconv_spad_req.valid) |-> (32'(granted.addr[0]) < MODEL_ROWS));

  same_row_every_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ew_spad_req.valid || bconv_spad_req.valid) |-> (granted.addr == {BANKS{granted.addr[0]}}));

  bconv_held_until_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bconv_spad_req.valid && !bconv_spad_rsp.gnt) |=> (bconv_spad_req.valid
      && $stable({bconv_spad_req.write, bconv_spad_req.ctx, bconv_spad_req.addr})
      && (!bconv_spad_req.write || $stable(bconv_spad_req.wdata))));

  ew_held_until_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ew_spad_req.valid && !ew_spad_rsp.gnt) |=> (ew_spad_req.valid
      && $stable({ew_spad_req.write, ew_spad_req.ctx, ew_spad_req.addr})
      && (!ew_spad_req.write || $stable(ew_spad_req.wdata))));

  no_transform :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ntt_uop_valid);
`endif

endmodule
