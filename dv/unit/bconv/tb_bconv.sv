// =============================================================================
// tb_bconv.sv : basis conversion array with scratchpad and constant models
// =============================================================================

`include "rp_typedef.svh"

module tb_bconv #(
  parameter int unsigned CFG_SEL = 2,
  localparam rp_pkg::rp_cfg_t CFG = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                    (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                    (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                     rp_pkg::RP_CFG_W32_LAYOUT,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned MODEL_ROWS = CFG.rows,
  localparam int unsigned SLOTS = 4,
  localparam int unsigned LIMBS = 64
) (
  input  logic        clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // passes
  input  logic        pass_valid_i,
  input  logic [ 2:0] pass_mode_i,
  input  logic [ 4:0] pass_log_n_i,
  input  logic [ 6:0] pass_src_count_i,
  input  logic [ 6:0] pass_dst_count_i,
  input  logic [15:0] pass_src_row_i,
  input  logic [15:0] pass_aux_row_i,
  input  logic [15:0] pass_dst_row_i,
  input  logic [rp_pkg::RP_CTX_W-1:0] pass_ctx_i,
  input  logic [ 6:0] pass_gap_at_i,
  input  logic [ 6:0] pass_gap_i,
  input  logic [15:0] pass_src_step_i,
  input  logic [15:0] pass_aux2_row_i,
  input  logic [15:0] pass_dst2_row_i,
  input  logic [ 7:0] pass_window_i,
  input  logic [ 7:0] pass_slot_i,
  input  logic        pass_partial_i,
  input  logic        pass_pair_i,
  input  logic [ 5:0] pass_lift_e_i,
  output logic        pass_ready_o,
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
  output logic [31:0] poisoned_reads_o,
  output logic [ 7:0] word_bits_o,
  output logic [ 7:0] lanes_o,
  output logic [ 7:0] banks_o,
  output logic [ 7:0] limbs_o,
  output logic [15:0] rows_o
);

  import rp_pkg::*;
  import rp_bconv_pkg::*;

  `RP_SPAD_TYPEDEFS(CFG)

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  rp_bconv_pass_t      pass;
  rp_bconv_const_req_t src_req;
  rp_bconv_const_req_t dst_req;
  rp_bconv_const_req_t mac_req;
  rp_bconv_src_const_t src_const;
  rp_bconv_dst_const_t dst_const;
  logic [63:0]         mac_const;
  spad_req_t           spad_req;
  spad_rsp_t           spad_rsp;
  rp_done_t            done;
  rp_err_t             err;
  logic                next_tag;

  always_comb begin
    pass.tag       = next_tag;
    pass.ctx       = pass_ctx_i;
    pass.mode      = rp_bconv_mode_e'(pass_mode_i);
    pass.log_n     = pass_log_n_i;
    pass.src_count = pass_src_count_i;
    pass.dst_count = pass_dst_count_i;
    pass.src_row   = pass_src_row_i;
    pass.aux_row   = pass_aux_row_i;
    pass.dst_row   = pass_dst_row_i;
    pass.gap_at    = pass_gap_at_i;
    pass.gap       = pass_gap_i;
    pass.src_step  = pass_src_step_i;
    pass.aux2_row  = pass_aux2_row_i;
    pass.dst2_row  = pass_dst2_row_i;
    pass.window    = pass_window_i;
    pass.slot      = pass_slot_i;
    pass.partial   = pass_partial_i;
    pass.pair      = pass_pair_i;
    pass.lift_e    = pass_lift_e_i;
  end

  rp_bconv #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_bconv (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pass_valid_i   (pass_valid_i),
    .pass_i         (pass),
    .pass_ready_o   (pass_ready_o),
    .src_const_req_o(src_req),
    .src_const_i    (src_const),
    .dst_const_req_o(dst_req),
    .dst_const_i    (dst_const),
    .mac_const_req_o(mac_req),
    .mac_const_i    (mac_const),
    .spad_req_o     (spad_req),
    .spad_rsp_i     (spad_rsp),
    .done_o         (done),
    .err_o          (err),
    .busy_o         (busy_o)
  );

  assign done_valid_o = done.valid;
  assign done_ctx_o   = done.ctx;
  assign err_valid_o  = err.valid;
  assign err_ctx_o    = err.ctx;
  assign err_code_o   = err.code;
  assign word_bits_o  = 8'(CFG.word_bits);
  assign lanes_o      = 8'(CFG.lanes);
  assign banks_o      = 8'(CFG.banks);
  assign limbs_o      = 8'(CFG.limbs_max);
  assign rows_o       = 16'(CFG.rows);

  // ---------------------------------------------------------------------------
  // Constant channels
  // ---------------------------------------------------------------------------

  // The tables hold the constants of up to SLOTS passes, pass n in slot
  // n mod SLOTS. Each channel moves to the next pass once it has taken the
  // requests of the current one: src_count, dst_count and src_count times
  // dst_count per block; an inner product asks for target constants only, and a
  // channel skips a pass that asks it for nothing. Outside its one valid cycle a
  // channel returns noise.
  logic [ 63:0] src_prime_m[SLOTS*LIMBS];
  logic [ 63:0] src_qinv_m [SLOTS*LIMBS];
  logic [ 63:0] src_ymul_m [SLOTS*LIMBS];
  logic [127:0] src_est_m  [SLOTS*LIMBS];
  logic [ 63:0] dst_prime_m[SLOTS*LIMBS];
  logic [ 63:0] dst_qinv_m [SLOTS*LIMBS];
  logic [ 63:0] dst_corr_m [SLOTS*LIMBS];
  logic [ 63:0] dst_aux_m  [SLOTS*LIMBS];
  logic [ 63:0] mac_m      [SLOTS*LIMBS*LIMBS];

  localparam int unsigned LOG_ROW_COEFS = rp_clog2(rp_row_coefs(CFG));

  int unsigned pass_count_q;
  int unsigned src_need_q[SLOTS];
  int unsigned dst_need_q[SLOTS];
  int unsigned mac_need_q[SLOTS];
  int unsigned src_pass_q;
  int unsigned dst_pass_q;
  int unsigned mac_pass_q;
  int unsigned src_taken_q;
  int unsigned dst_taken_q;
  int unsigned mac_taken_q;
  int unsigned src_slot;
  int unsigned dst_slot;
  int unsigned mac_slot;

  assign next_tag = pass_count_q[0];
  assign src_slot = src_pass_q % SLOTS;
  assign dst_slot = dst_pass_q % SLOTS;
  assign mac_slot = mac_pass_q % SLOTS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_count_q <= 0;
      src_pass_q   <= 0;
      dst_pass_q   <= 0;
      mac_pass_q   <= 0;
      src_taken_q  <= 0;
      dst_taken_q  <= 0;
      mac_taken_q  <= 0;
    end else begin
      if (pass_valid_i && pass_ready_o) begin
        automatic int unsigned blocks = 32'd1 << (pass_log_n_i - LOG_ROW_COEFS);
        automatic bit inner = (pass_mode_i == 3'(BMODE_IP));
        // the channel of ILIFT and ISK is target index 0; ILIFT asks for no target constant of it
        automatic int unsigned channel = (pass_mode_i inside {3'(BMODE_ILIFT), 3'(BMODE_ISK)}) ? 1 : 0;
        automatic int unsigned channel_dst = (pass_mode_i == 3'(BMODE_ISK)) ? 1 : 0;
        src_need_q[pass_count_q%SLOTS] <= inner ? 0 : blocks * pass_src_count_i;
        dst_need_q[pass_count_q%SLOTS] <= blocks * (pass_dst_count_i + channel_dst);
        mac_need_q[pass_count_q%SLOTS] <= inner ? 0 : blocks * pass_src_count_i * (pass_dst_count_i + channel);
        pass_count_q                   <= pass_count_q + 1;
      end
      if (src_pass_q < pass_count_q && src_need_q[src_slot] == 0) begin
        src_pass_q <= src_pass_q + 1;
      end
      if (mac_pass_q < pass_count_q && mac_need_q[mac_slot] == 0) begin
        mac_pass_q <= mac_pass_q + 1;
      end
      if (src_req.valid) begin
        if (src_taken_q + 1 == src_need_q[src_slot]) begin
          src_taken_q <= 0;
          src_pass_q  <= src_pass_q + 1;
        end else begin
          src_taken_q <= src_taken_q + 1;
        end
      end
      if (dst_req.valid) begin
        if (dst_taken_q + 1 == dst_need_q[dst_slot]) begin
          dst_taken_q <= 0;
          dst_pass_q  <= dst_pass_q + 1;
        end else begin
          dst_taken_q <= dst_taken_q + 1;
        end
      end
      if (mac_req.valid) begin
        if (mac_taken_q + 1 == mac_need_q[mac_slot]) begin
          mac_taken_q <= 0;
          mac_pass_q  <= mac_pass_q + 1;
        end else begin
          mac_taken_q <= mac_taken_q + 1;
        end
      end
    end
  end

  rp_bconv_src_const_t src_pipe_q[2];
  rp_bconv_dst_const_t dst_pipe_q[2];
  logic [63:0]         mac_pipe_q[2];
  logic [1:0]          src_valid_q;
  logic [1:0]          dst_valid_q;
  logic [1:0]          mac_valid_q;

  always_ff @(posedge clk_i) begin
    automatic int unsigned src_index = src_slot * LIMBS + 32'(src_req.src);
    automatic int unsigned dst_index = dst_slot * LIMBS + 32'(dst_req.dst);
    automatic int unsigned mac_index = (mac_slot * LIMBS + 32'(mac_req.src)) * LIMBS + 32'(mac_req.dst);
    src_valid_q   <= {src_valid_q[0], src_req.valid && rst_ni};
    dst_valid_q   <= {dst_valid_q[0], dst_req.valid && rst_ni};
    mac_valid_q   <= {mac_valid_q[0], mac_req.valid && rst_ni};
    src_pipe_q[0] <= '{prime: src_prime_m[src_index], qinv: src_qinv_m[src_index],
                       ymul: src_ymul_m[src_index], est: src_est_m[src_index]};
    dst_pipe_q[0] <= '{prime: dst_prime_m[dst_index], qinv: dst_qinv_m[dst_index],
                       corr: dst_corr_m[dst_index], aux: dst_aux_m[dst_index]};
    mac_pipe_q[0] <= mac_m[mac_index];
    src_pipe_q[1] <= src_pipe_q[0];
    dst_pipe_q[1] <= dst_pipe_q[0];
    mac_pipe_q[1] <= mac_pipe_q[0];
  end

  always_comb begin
    src_const = src_valid_q[1] ? src_pipe_q[1] : {$urandom, $urandom, $urandom, $urandom, $urandom,
                                                  $urandom, $urandom, $urandom, $urandom, $urandom};
    dst_const = dst_valid_q[1] ? dst_pipe_q[1] : {$urandom, $urandom, $urandom, $urandom, $urandom,
                                                  $urandom, $urandom, $urandom};
    mac_const = mac_valid_q[1] ? mac_pipe_q[1] : {$urandom, $urandom};
  end

  // ---------------------------------------------------------------------------
  // Scratchpad model
  // ---------------------------------------------------------------------------

  // One access per cycle, granted at random. Read data is taken at the grant
  // and returned RP_SPAD_LAT cycles later for one cycle, noise otherwise; a
  // read of the poisoned row reports an uncorrectable error.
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
      accesses_o       <= '0;
      reads_o          <= '0;
      poisoned_reads_o <= '0;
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
      if (granted_read.err_double) begin
        poisoned_reads_o <= poisoned_reads_o + 1'b1;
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
    if (!spad_rsp.rvalid) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        spad_rsp.rdata[bank] = {$urandom, $urandom, $urandom, $urandom};
      end
    end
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

  ctx_of_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_req.valid |-> (spad_req.ctx inside {[0:rp_pkg::RP_CTX-1]}));

  constants_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!src_req.valid || src_req.src < LIMBS) && (!dst_req.valid || dst_req.dst < LIMBS)
    && (!mac_req.valid || (mac_req.src < LIMBS && mac_req.dst < LIMBS)));

  // the tag of a request is that of the pass counted for its channel
  constants_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!src_req.valid || src_req.tag == src_pass_q[0]) && (!dst_req.valid || dst_req.tag == dst_pass_q[0])
    && (!mac_req.valid || mac_req.tag == mac_pass_q[0]));

  // a channel never runs ahead of the passes handed over
  constants_of_known_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!src_req.valid || src_pass_q < pass_count_q) && (!dst_req.valid || dst_pass_q < pass_count_q)
    && (!mac_req.valid || mac_pass_q < pass_count_q));
`endif

endmodule
