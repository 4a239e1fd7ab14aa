// =============================================================================
// tb_lane_model.sv : behavioural lane array for the transform testbench
// =============================================================================

module tb_lane_model #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type lane_req_t = logic,
    parameter type lane_rsp_t = logic
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  rp_pkg::rp_const_wr_t const_wr_i,
    input  lane_req_t            req_i,
    output lane_rsp_t            rsp_o
);

  import rp_pkg::*;

  localparam int unsigned W = CFG.word_bits;
  localparam int unsigned LOG_LIMBS = $clog2(CFG.limbs_max);

  logic [W-1:0] q_mem   [CFG.sets][CFG.limbs_max];
  logic [W-1:0] qinv_mem[CFG.sets][CFG.limbs_max];

  always_ff @(posedge clk_i) begin
    if (const_wr_i.valid) begin
      if ((const_wr_i.index >= 12'(TBL_PRIME)) && (const_wr_i.index < 12'(TBL_PRIME + CFG.limbs_max))) begin
        q_mem[const_wr_i.set][LOG_LIMBS'(const_wr_i.index-12'(TBL_PRIME))] <= const_wr_i.data[W-1:0];
      end
      if ((const_wr_i.index >= 12'(TBL_QINV)) && (const_wr_i.index < 12'(TBL_QINV + CFG.limbs_max))) begin
        qinv_mem[const_wr_i.set][LOG_LIMBS'(const_wr_i.index-12'(TBL_QINV))] <= const_wr_i.data[W-1:0];
      end
    end
  end

  // Montgomery product a * b / 2^W mod q
  function automatic logic [W-1:0] mont(logic [W-1:0] a, logic [W-1:0] b, logic [W-1:0] q,
                                        logic [W-1:0] qinv);
    logic [2*W:0] t;
    logic [W-1:0] m;
    logic [  W:0] u;
    t = (2 * W + 1)'(a) * (2 * W + 1)'(b);
    m = t[W-1:0] * qinv;
    t = t + (2 * W + 1)'(m) * (2 * W + 1)'(q);
    u = t[2*W:W];
    return (u >= (W + 1)'(q)) ? W'(u - (W + 1)'(q)) : u[W-1:0];
  endfunction

  function automatic logic [W-1:0] add_mod(logic [W-1:0] a, logic [W-1:0] b, logic [W-1:0] q);
    logic [W:0] s;
    s = (W + 1)'(a) + (W + 1)'(b);
    return (s >= (W + 1)'(q)) ? W'(s - (W + 1)'(q)) : s[W-1:0];
  endfunction

  function automatic logic [W-1:0] sub_mod(logic [W-1:0] a, logic [W-1:0] b, logic [W-1:0] q);
    return (a >= b) ? a - b : a + (q - b);
  endfunction

  function automatic logic [W-1:0] half_mod(logic [W-1:0] a, logic [W-1:0] q);
    logic [W:0] s;
    s = a[0] ? (W + 1)'(a) + (W + 1)'(q) : (W + 1)'(a);
    return s[W:1];
  endfunction

  lane_rsp_t stage_q[RP_LANE_LAT];
  lane_rsp_t result;

  always_comb begin
    logic [W-1:0] q;
    logic [W-1:0] qinv;
    logic [W-1:0] v;
    q            = q_mem[req_i.set][LOG_LIMBS'(req_i.prime)];
    qinv         = qinv_mem[req_i.set][LOG_LIMBS'(req_i.prime)];
    result       = '0;
    result.valid = req_i.valid;
    result.tag   = req_i.tag;
    if (req_i.valid) begin
      for (int unsigned lane = 0; lane < CFG.lanes; lane++) begin
        unique case (req_i.op)
          LOP_CT: begin
            v              = mont(req_i.b[lane], req_i.c[lane], q, qinv);
            result.x[lane] = add_mod(req_i.a[lane], v, q);
            result.y[lane] = sub_mod(req_i.a[lane], v, q);
          end
          LOP_GS: begin
            result.x[lane] = half_mod(add_mod(req_i.a[lane], req_i.b[lane], q), q);
            result.y[lane] = mont(sub_mod(req_i.a[lane], req_i.b[lane], q), req_i.c[lane], q, qinv);
          end
          default: begin
            result.x[lane] = '0;
            result.y[lane] = '0;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < RP_LANE_LAT; stage++) begin
        stage_q[stage] <= '0;
      end
    end else begin
      stage_q[0] <= result;
      for (int unsigned stage = 1; stage < RP_LANE_LAT; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign rsp_o = stage_q[RP_LANE_LAT-1];

endmodule
