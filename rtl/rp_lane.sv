// =============================================================================
// rp_lane.sv : Montgomery lane array and its prime constants
// =============================================================================

module rp_lane #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type lane_req_t = logic,
    parameter type lane_rsp_t = logic
) (
    input  logic                 clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // conversion-table words go to rp_scale only
    input  rp_pkg::rp_const_wr_t const_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_req_t            req_i,
    output lane_rsp_t            rsp_o
);

  import rp_pkg::*;

  localparam int unsigned WIDTH = CFG.word_bits;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LIMBS = CFG.limbs_max;
  localparam int unsigned ENTRIES = CFG.sets * CFG.limbs_max;
  localparam int unsigned ADDR_W = rp_clog2(ENTRIES);
  localparam int unsigned STAGES = RP_LANE_LAT;

  // ---------------------------------------------------------------------------
  // Constant store
  // ---------------------------------------------------------------------------

  // The broadcast is decoded and registered once before the write ports, so a
  // request that reads a constant written in the previous two cycles sees the
  // old one. Each RAM takes its own registered address, enable and data, so no
  // register drives the pins of more than one RAM.
  typedef enum int unsigned {
    RAM_PRIME = 0,
    RAM_QINV  = 1,
    RAM_R2    = 2
  } const_ram_e;

  localparam int unsigned RAMS = 3;

  logic [RP_TBL_IDX_W-1:0] write_offset[RAMS];
  logic [        RAMS-1:0] write_hit;
  logic [        RAMS-1:0] write_we_q;
  logic [      ADDR_W-1:0] write_addr_q[RAMS];
  logic [       WIDTH-1:0] write_data_q[RAMS];
  logic [      ADDR_W-1:0] read_addr;

  always_comb begin
    write_offset[RAM_PRIME] = const_wr_i.index - RP_TBL_IDX_W'(TBL_PRIME);
    write_offset[RAM_QINV]  = const_wr_i.index - RP_TBL_IDX_W'(TBL_QINV);
    write_offset[RAM_R2]    = const_wr_i.index - RP_TBL_IDX_W'(TBL_R2);
    write_hit[RAM_PRIME]    = (const_wr_i.index >= RP_TBL_IDX_W'(TBL_PRIME)) && (write_offset[RAM_PRIME] < RP_TBL_IDX_W'(LIMBS));
    write_hit[RAM_QINV]     = (const_wr_i.index >= RP_TBL_IDX_W'(TBL_QINV)) && (write_offset[RAM_QINV] < RP_TBL_IDX_W'(LIMBS));
    write_hit[RAM_R2]       = (const_wr_i.index >= RP_TBL_IDX_W'(TBL_R2)) && (write_offset[RAM_R2] < RP_TBL_IDX_W'(LIMBS));
    read_addr = ADDR_W'(req_i.set) * ADDR_W'(LIMBS) + ADDR_W'(req_i.prime);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_we_q <= '0;
    end else begin
      write_we_q <= const_wr_i.valid ? write_hit : '0;
    end
  end

  // each copy loads only on writes to its own RAM
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_write_copy
    always_ff @(posedge clk_i) begin
      if (const_wr_i.valid && write_hit[ram]) begin
        write_addr_q[ram] <= ADDR_W'(const_wr_i.set) * ADDR_W'(LIMBS) + ADDR_W'(write_offset[ram]);
        write_data_q[ram] <= const_wr_i.data[WIDTH-1:0];
      end
    end
  end

  logic [WIDTH-1:0] q_read;
  logic [WIDTH-1:0] qinv_read;
  logic [WIDTH-1:0] r2_read;

  rp_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WIDTH)
  ) u_prime_ram (
      .clk_i  (clk_i),
      .we_i   (write_we_q[RAM_PRIME]),
      .waddr_i(write_addr_q[RAM_PRIME]),
      .wdata_i(write_data_q[RAM_PRIME]),
      .re_i   (req_i.valid),
      .raddr_i(read_addr),
      .rdata_o(q_read)
  );

  rp_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WIDTH)
  ) u_qinv_ram (
      .clk_i  (clk_i),
      .we_i   (write_we_q[RAM_QINV]),
      .waddr_i(write_addr_q[RAM_QINV]),
      .wdata_i(write_data_q[RAM_QINV]),
      .re_i   (req_i.valid),
      .raddr_i(read_addr),
      .rdata_o(qinv_read)
  );

  rp_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WIDTH)
  ) u_r2_ram (
      .clk_i  (clk_i),
      .we_i   (write_we_q[RAM_R2]),
      .waddr_i(write_addr_q[RAM_R2]),
      .wdata_i(write_data_q[RAM_R2]),
      .re_i   (req_i.valid),
      .raddr_i(read_addr),
      .rdata_o(r2_read)
  );

  // ---------------------------------------------------------------------------
  // Constant pipeline shared by the lanes
  // ---------------------------------------------------------------------------

  // Stage N holds the constants of the request in stage N of the lanes. Each
  // lane registers what it needs one stage ahead of use, so the broadcast to
  // every lane crosses no logic.
  logic [WIDTH-1:0] q_k   [2:9];
  logic [WIDTH-1:0] qinv_k[2:7];
  logic [WIDTH-1:0] r2_k  [2:5];

  always_ff @(posedge clk_i) begin
    q_k[2]    <= q_read;
    qinv_k[2] <= qinv_read;
    r2_k[2]   <= r2_read;
    for (int unsigned stage = 3; stage <= 9; stage++) begin
      q_k[stage] <= q_k[stage-1];
    end
    for (int unsigned stage = 3; stage <= 7; stage++) begin
      qinv_k[stage] <= qinv_k[stage-1];
    end
    for (int unsigned stage = 3; stage <= 5; stage++) begin
      r2_k[stage] <= r2_k[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Valid and tag
  // ---------------------------------------------------------------------------

  logic        valid_q[1:STAGES];
  logic [15:0] tag_q  [1:STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= STAGES; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[1] <= req_i.valid;
      for (int unsigned stage = 2; stage <= STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[1] <= req_i.tag;
    for (int unsigned stage = 2; stage <= STAGES; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    rp_lane_slice #(
        .CFG(CFG)
    ) u_slice (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .op_i     (req_i.op),
        .a_i      (req_i.a[lane]),
        .b_i      (req_i.b[lane]),
        .c_i      (req_i.c[lane]),
        .d_i      (req_i.d[lane]),
        .q_s2_i   (q_k[2]),
        .qinv_s2_i(qinv_k[2]),
        .q_s4_i   (q_k[4]),
        .r2_s5_i  (r2_k[5]),
        .qinv_s7_i(qinv_k[7]),
        .q_s9_i   (q_k[9]),
        .x_o      (rsp_o.x[lane]),
        .y_o      (rsp_o.y[lane])
    );
  end

  assign rsp_o.valid = valid_q[STAGES];
  assign rsp_o.tag   = tag_q[STAGES];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off TICKCOUNT */  // a check of the full latency
  response_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> ##(STAGES) rsp_o.valid);

  response_has_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o.valid |-> $past(
      req_i.valid, STAGES
  ));

  tag_passes_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.valid |-> ##(STAGES) (rsp_o.tag == $past(
      req_i.tag, STAGES
  )));

  prime_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.valid |-> (32'(req_i.prime) < LIMBS));

  known_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.valid |-> (req_i.op inside {LOP_ADD, LOP_SUB, LOP_MUL, LOP_MAC, LOP_FMS, LOP_CT, LOP_GS}));

  // canonical inputs give canonical results, checked against the prime of
  // each request; operands an operation does not use are left out
  /* verilator lint_off UNUSEDSIGNAL */  // only the operation and the operands are checked
  lane_req_t             request_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  canonical_q       [ 2:STAGES];
  logic      [WIDTH-1:0] q_check_q         [10:STAGES];
  logic                  inputs_canonical;
  logic                  results_canonical;

  always_comb begin
    logic uses_c;
    logic uses_d;
    uses_c = request_q.op inside {LOP_MAC, LOP_FMS, LOP_CT, LOP_GS};
    uses_d = (request_q.op == LOP_FMS);
    inputs_canonical = 1'b1;
    results_canonical = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      inputs_canonical &= (request_q.a[lane] < q_read) && (request_q.b[lane] < q_read)
          && (!uses_c || request_q.c[lane] < q_read) && (!uses_d || request_q.d[lane] < q_read);
      results_canonical &= (rsp_o.x[lane] < q_check_q[STAGES]) && (rsp_o.y[lane] < q_check_q[STAGES]);
    end
  end

  always_ff @(posedge clk_i) begin
    request_q      <= req_i;
    canonical_q[2] <= inputs_canonical;
    for (int unsigned stage = 3; stage <= STAGES; stage++) begin
      canonical_q[stage] <= canonical_q[stage-1];
    end
    q_check_q[10] <= q_k[9];
    for (int unsigned stage = 11; stage <= STAGES; stage++) begin
      q_check_q[stage] <= q_check_q[stage-1];
    end
  end

  canonical_results :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_o.valid && canonical_q[STAGES] === 1'b1) |-> results_canonical);

  one_constant_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_we_q));
  /* verilator lint_on TICKCOUNT */
`endif

endmodule
