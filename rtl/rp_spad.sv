// =============================================================================
// rp_spad.sv : banked ECC scratchpad with requester arbitration
// =============================================================================

module rp_spad #(
    parameter rp_pkg::rp_cfg_t CFG           = rp_pkg::RP_CFG_W64_FULL,
    parameter type             spad_req_t    = logic,
    parameter type             spad_rsp_t    = logic,
    parameter int unsigned     STARVE_CYCLES = 8
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  spad_req_t              [rp_pkg::RP_SPAD_PORTS-1:0] req_i,
    output spad_rsp_t              [rp_pkg::RP_SPAD_PORTS-1:0] rsp_o,
    input  rp_pkg::rp_ecc_inject_t                             inject_i,
    output logic                                               inject_done_o,
    output logic                                               ecc_corr_o,
    output logic                                               ecc_uncorr_o
);

  import rp_pkg::*;

  localparam int unsigned PORTS = RP_SPAD_PORTS;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned REQ_W = $bits(spad_req_t);

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  logic      [PORTS-1:0] req_valid;
  logic      [PORTS-1:0] gnt;
  logic                  granted;
  spad_req_t             granted_req;

  for (genvar port = 0; port < PORTS; port++) begin : g_valid
    assign req_valid[port] = req_i[port].valid;
  end

  rp_spad_arb #(
      .PORTS        (PORTS),
      .STARVE_CYCLES(STARVE_CYCLES)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(req_valid),
      .gnt_o  (gnt)
  );

  assign granted = |gnt;

  // one-hot and-or select of the granted request
  always_comb begin
    logic [REQ_W-1:0] merged;
    merged = REQ_W'(0);
    for (int unsigned port = 0; port < PORTS; port++) begin
      merged = merged | (req_i[port] & {REQ_W{gnt[port]}});
    end
    granted_req = spad_req_t'(merged);
  end

  // ---------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------

  // The arm bits may stay set for a few cycles after inject_done_o, so only
  // the first granted write while armed takes the error. A bank number past
  // the last bank flips nothing but still completes the injection.

  logic inject_armed;
  logic inject_fire;
  logic inject_hold_q;

  assign inject_armed  = inject_i.arm_single || inject_i.arm_double;
  assign inject_fire   = inject_armed && !inject_hold_q && granted && granted_req.write;
  assign inject_done_o = inject_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_hold_q <= 1'b0;
    end else if (inject_fire) begin
      inject_hold_q <= 1'b1;
    end else if (!inject_armed) begin
      inject_hold_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  // Stage 1 holds the granted access in front of the banks, stage 2 is the
  // RAM read, stage 3 the decode and stage 4 drives the responses.

  logic [   PORTS-1:0] read_s1_q;
  logic [   PORTS-1:0] read_s2_q;
  logic [   PORTS-1:0] read_s3_q;
  logic [   PORTS-1:0] read_s4_q;
  logic [RP_CTX_W-1:0] ctx_s1_q;
  logic [RP_CTX_W-1:0] ctx_s2_q;
  logic [RP_CTX_W-1:0] ctx_s3_q;
  logic [RP_CTX_W-1:0] ctx_s4_q;
  logic [   PORTS-1:0] err_s4_q;
  logic                corr_s4_q;
  logic                uncorr_s4_q;

  logic [   BANKS-1:0] bank_corrected;
  logic [   BANKS-1:0] bank_uncorrectable;
  logic                any_corrected;
  logic                any_uncorrectable;

  assign any_corrected     = |bank_corrected;
  assign any_uncorrectable = |bank_uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_s1_q   <= '0;
      read_s2_q   <= '0;
      read_s3_q   <= '0;
      read_s4_q   <= '0;
      ctx_s1_q    <= '0;
      ctx_s2_q    <= '0;
      ctx_s3_q    <= '0;
      ctx_s4_q    <= '0;
      err_s4_q    <= '0;
      corr_s4_q   <= 1'b0;
      uncorr_s4_q <= 1'b0;
    end else begin
      read_s1_q <= granted_req.write ? '0 : gnt;
      read_s2_q <= read_s1_q;
      read_s3_q <= read_s2_q;
      read_s4_q <= read_s3_q;
      if (granted) begin
        ctx_s1_q <= granted_req.ctx;
      end
      if (|read_s1_q) begin
        ctx_s2_q <= ctx_s1_q;
      end
      if (|read_s2_q) begin
        ctx_s3_q <= ctx_s2_q;
      end
      if (|read_s3_q) begin
        ctx_s4_q <= ctx_s3_q;
      end
      err_s4_q    <= any_uncorrectable ? read_s3_q : '0;
      corr_s4_q   <= (|read_s3_q) && any_corrected;
      uncorr_s4_q <= (|read_s3_q) && any_uncorrectable;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  logic [BANKS-1:0][RP_BANK_BITS-1:0] rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [1:0] flip;

    // injected data bit flips: bit 0 for a single error, bits 0 and 1 for a double
    assign flip = (inject_fire && (inject_i.bank == 8'(bank))) ? {inject_i.arm_double, 1'b1} : 2'b00;

    rp_spad_bank #(
        .CFG(CFG)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .load_i         (granted),
        .write_i        (granted_req.write),
        .flip_i         (flip),
        .addr_i         (granted_req.addr[bank]),
        .wdata_i        (granted_req.wdata[bank]),
        .rdata_o        (rdata[bank]),
        .corrected_o    (bank_corrected[bank]),
        .uncorrectable_o(bank_uncorrectable[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < PORTS; port++) begin : g_rsp
    always_comb begin
      rsp_o[port]            = spad_rsp_t'(0);
      rsp_o[port].gnt        = gnt[port];
      rsp_o[port].rvalid     = read_s4_q[port];
      rsp_o[port].rctx       = ctx_s4_q;
      rsp_o[port].rdata      = rdata;
      rsp_o[port].err_double = err_s4_q[port];
    end
  end

  assign ecc_corr_o   = corr_s4_q;
  assign ecc_uncorr_o = uncorr_s4_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));

  gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~req_valid) == '0);

  gnt_selected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted |-> granted_req.valid);

  inject_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inject_done_o |-> (granted && granted_req.write));

  // The checks over time compare registered copies of the grants and
  // requests, because simulators differ in how they sample combinational
  // values at the clock edge in assertions.

  localparam int unsigned WAIT_BOUND = STARVE_CYCLES + PORTS - 1;
  localparam int unsigned COUNT_W = $clog2(WAIT_BOUND + 2);

  logic      [      PORTS-1:0]              read_gnt;
  logic      [      PORTS-1:0]              rvalid;
  logic      [RP_SPAD_LAT-1:0][  PORTS-1:0] read_history_q;
  logic      [      PORTS-1:0][COUNT_W-1:0] wait_count_q;
  logic      [      PORTS-1:0]              waiting_q;
  spad_req_t [      PORTS-1:0]              held_req_q;
  logic      [      PORTS-1:0]              unstable_q;

  for (genvar port = 0; port < PORTS; port++) begin : g_check_vectors
    assign read_gnt[port] = gnt[port] && !req_i[port].write;
    assign rvalid[port]   = rsp_o[port].rvalid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_history_q <= '0;
      wait_count_q   <= '0;
      waiting_q      <= '0;
      unstable_q     <= '0;
    end else begin
      read_history_q <= {read_history_q[RP_SPAD_LAT-2:0], read_gnt};
      for (int unsigned port = 0; port < PORTS; port++) begin
        waiting_q[port] <= req_i[port].valid && !gnt[port];
        if (!req_i[port].valid || gnt[port]) begin
          wait_count_q[port] <= '0;
        end else if (wait_count_q[port] != '1) begin
          wait_count_q[port] <= wait_count_q[port] + 1'b1;
        end
        // write data of a read request is don't-care, and unknown bits compare as equal
        unstable_q[port]   <= waiting_q[port] && (!req_i[port].valid
            || (req_i[port].write !== held_req_q[port].write)
            || (req_i[port].ctx !== held_req_q[port].ctx)
            || (req_i[port].addr !== held_req_q[port].addr)
            || (req_i[port].write && (req_i[port].wdata !== held_req_q[port].wdata)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    held_req_q <= req_i;
  end

  // read data exactly RP_SPAD_LAT cycles after each read grant, and never else
  read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid == read_history_q[RP_SPAD_LAT-1]);

  // every waiting request is granted within the bound
  for (genvar port = 0; port < PORTS; port++) begin : g_gnt_bound
    gnt_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_count_q[port] <= COUNT_W'(WAIT_BOUND));
  end

  // a waiting request stays valid and unchanged
  for (genvar port = 0; port < PORTS; port++) begin : g_req_stable
    req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !unstable_q[port]);
  end
`endif

endmodule
