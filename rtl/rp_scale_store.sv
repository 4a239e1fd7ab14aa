// =============================================================================
// rp_scale_store.sv : conversion constant RAMs and their read channels
// =============================================================================

module rp_scale_store #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL
) (
    input  logic                                                         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_pkg::rp_const_wr_t                                         const_wr_i,
    input  rp_scale_pkg::rp_scale_sel_t       [                     1:0] sel_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a source request has no target index and the reverse
    input  rp_bconv_pkg::rp_bconv_const_req_t                            src_const_req_i,
    output rp_bconv_pkg::rp_bconv_src_const_t                            src_const_o,
    input  rp_bconv_pkg::rp_bconv_const_req_t                            dst_const_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_bconv_pkg::rp_bconv_dst_const_t                            dst_const_o,
    input  rp_bconv_pkg::rp_bconv_const_req_t                            mac_const_req_i,
    output logic                              [                    63:0] mac_const_o,
    input  logic                                                         lookup_valid_i,
    input  logic                              [    rp_pkg::RP_SET_W-1:0] lookup_set_i,
    input  logic                              [rp_pkg::RP_TBL_IDX_W-1:0] lookup_index_i,
    output logic                              [                    63:0] lookup_data_o
);

  import rp_pkg::*;
  import rp_bconv_pkg::*;
  import rp_scale_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned WIDTH = CFG.word_bits;
  localparam int unsigned LIMBS = CFG.limbs_max;
  localparam int unsigned LIMB_W = rp_clog2(LIMBS);
  localparam int unsigned IDS = 1 << RP_SET_W;
  localparam int unsigned MATRIX = LIMBS * LIMBS / 4;
  localparam int unsigned MATRIX_W = rp_clog2(MATRIX);
  localparam int unsigned CONV_MATRIX = (LIMBS + 1) * (LIMBS + 1) / 4;  // (k_a + 1) l of modup int
  localparam int unsigned PAIRS = LIMBS * (LIMBS - 1) / 2;
  localparam int unsigned PAIRS_W = rp_clog2(PAIRS);
  localparam int unsigned IDX_W = RP_TBL_IDX_W;
  localparam int unsigned REQ_W = RP_BCONV_IDX_W;

  localparam int unsigned PRIME_DEPTH = IDS * LIMBS;
  localparam int unsigned PAIR_DEPTH = 2 * IDS * LIMBS;
  localparam int unsigned TRIPLE_DEPTH = 3 * IDS * LIMBS;
  localparam int unsigned QUAD_DEPTH = 4 * IDS * LIMBS;
  localparam int unsigned SET_MAC_DEPTH = 2 * IDS * MATRIX;
  localparam int unsigned CONV_MAC_DEPTH = 2 * RP_CONV_CTX * CONV_MATRIX;
  localparam int unsigned QINV_DEPTH = IDS * (1 << PAIRS_W);

  localparam int unsigned PRIME_AW = rp_clog2(PRIME_DEPTH);
  localparam int unsigned PAIR_AW = rp_clog2(PAIR_DEPTH);
  localparam int unsigned TRIPLE_AW = rp_clog2(TRIPLE_DEPTH);
  localparam int unsigned QUAD_AW = rp_clog2(QUAD_DEPTH);
  localparam int unsigned SET_MAC_AW = rp_clog2(SET_MAC_DEPTH);
  localparam int unsigned CONV_MAC_AW = rp_clog2(CONV_MAC_DEPTH);
  localparam int unsigned QINV_AW = rp_clog2(QINV_DEPTH);

  // Each context has two constant slots. Slot 0 keeps the regions it had
  // alone, and slot 1 takes a region of its own in each RAM. The slot
  // matrices have a RAM of their own, because the int tables make them
  // longer than the set matrices.
  localparam logic [1:0] YMUL_SET = 2'd0;
  localparam logic [1:0] YMUL_SLOT0 = 2'd1;
  localparam logic [1:0] YMUL_SLOT1 = 2'd2;
  localparam logic [1:0] CORR_SLOT1 = 2'd3;
  localparam logic [1:0] AUX_SET = 2'd0;
  localparam logic [1:0] AUX_SLOT0 = 2'd1;
  localparam logic [1:0] AUX_SLOT1 = 2'd2;

  typedef logic [IDX_W-1:0] index_t;

  function automatic logic in_region(index_t index, index_t base, logic [IDX_W:0] size);
    index_t offset;
    offset = index - base;
    return {1'b0, offset} < size;
  endfunction

  function automatic index_t offset_of(index_t index, index_t base);
    return index - base;
  endfunction

  // base + b * stride + a from shifted partial products
  function automatic logic [CONV_MAC_AW-1:0] matrix_offset(
      logic [CONV_MAC_AW-1:0] base, logic [LIMB_W-1:0] row, logic [REQ_W-1:0] stride,
      logic [LIMB_W-1:0] col);
    logic [CONV_MAC_AW-1:0] sum;
    sum = base + CONV_MAC_AW'(col);
    for (int unsigned bit_index = 0; bit_index < REQ_W; bit_index++) begin
      if (stride[bit_index]) begin
        sum = sum + (CONV_MAC_AW'(row) << bit_index);
      end
    end
    return sum;
  endfunction

  // first word of a slot's matrix, a constant multiple
  function automatic logic [CONV_MAC_AW-1:0] conv_base(logic slot, logic [RP_CONV_CTX_W-1:0] ctx);
    return CONV_MAC_AW'({slot, ctx}) * CONV_MAC_AW'(CONV_MATRIX);
  endfunction

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------

  // The broadcast is registered, decoded in the next cycle and written in the
  // one after, so a word reaches its RAM three cycles after the broadcast.
  logic                       table_q;
  logic                       conv_q;
  logic   [     RP_SET_W-1:0] wr_set_q;
  logic   [RP_CONV_CTX_W-1:0] wr_ctx_q;
  logic                       wr_slot_q;
  index_t                     wr_index_q;
  logic   [             63:0] wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= 1'b0;
      conv_q  <= 1'b0;
    end else begin
      table_q <= const_wr_i.valid;
      conv_q  <= const_wr_i.conv_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_set_q   <= const_wr_i.set;
    wr_ctx_q   <= const_wr_i.ctx[RP_CONV_CTX_W-1:0];
    wr_slot_q  <= const_wr_i.slot;
    wr_index_q <= const_wr_i.index;
    wr_data_q  <= const_wr_i.data;
  end

  logic hit_prime;
  logic hit_qinv;
  logic hit_r2;
  logic hit_recip;
  logic hit_yinv;
  logic hit_md_corr;
  logic hit_pinv;
  logic hit_lambda;
  logic hit_theta;
  logic hit_md_mac;
  logic hit_omega;
  logic hit_rs_qinv;
  logic hit_conv_yinv;
  logic hit_conv_corr;
  logic hit_conv_aux;
  logic hit_conv_mac;

  always_comb begin
    hit_prime = table_q && in_region(wr_index_q, IDX_W'(TBL_PRIME), (IDX_W + 1)'(LIMBS));
    hit_qinv = table_q && in_region(wr_index_q, IDX_W'(TBL_QINV), (IDX_W + 1)'(LIMBS));
    hit_r2 = table_q && in_region(wr_index_q, IDX_W'(TBL_R2), (IDX_W + 1)'(LIMBS));
    hit_recip = table_q && in_region(wr_index_q, IDX_W'(TBL_RECIP), (IDX_W + 1)'(2 * LIMBS));
    hit_yinv = table_q && in_region(wr_index_q, IDX_W'(TBL_MD_YINV), (IDX_W + 1)'(LIMBS));
    hit_md_corr = table_q && in_region(wr_index_q, IDX_W'(TBL_MD_CORR), (IDX_W + 1)'(LIMBS));
    hit_pinv = table_q && in_region(wr_index_q, IDX_W'(TBL_MD_PINV), (IDX_W + 1)'(LIMBS));
    hit_lambda = table_q && in_region(wr_index_q, IDX_W'(TBL_TQ_LAMBDA), (IDX_W + 1)'(LIMBS));
    hit_theta = table_q && in_region(wr_index_q, IDX_W'(TBL_TQ_THETA), (IDX_W + 1)'(2 * LIMBS));
    hit_md_mac = table_q && in_region(wr_index_q, IDX_W'(TBL_MD_MAC), (IDX_W + 1)'(MATRIX));
    hit_omega = table_q && in_region(wr_index_q, IDX_W'(TBL_TQ_OMEGA), (IDX_W + 1)'(MATRIX));
    hit_rs_qinv = table_q && CFG.has_rescale &&
        in_region(wr_index_q, IDX_W'(TBL_RS_QINV), (IDX_W + 1)'(PAIRS));
    hit_conv_yinv = conv_q && in_region(wr_index_q, IDX_W'(CONV_YINV), (IDX_W + 1)'(LIMBS));
    hit_conv_corr = conv_q && in_region(wr_index_q, IDX_W'(CONV_CORR), (IDX_W + 1)'(LIMBS));
    hit_conv_aux = conv_q && in_region(wr_index_q, IDX_W'(CONV_AUX), (IDX_W + 1)'(LIMBS));
    hit_conv_mac = conv_q && in_region(wr_index_q, IDX_W'(CONV_MAC), (IDX_W + 1)'(CONV_MATRIX));
  end

  // write ports, one registered set per RAM
  logic                   prime_we_q;
  logic                   qinv_we_q;
  logic                   ymul_we_q;
  logic                   est_we_q;
  logic                   corr_we_q;
  logic                   aux_we_q;
  logic                   set_mac_we_q;
  logic                   conv_mac_we_q;
  logic                   mac_r2_we_q;
  logic                   pinv_we_q;
  logic                   rs_we_q;
  logic [   PRIME_AW-1:0] prime_waddr_q;
  logic [  TRIPLE_AW-1:0] ymul_waddr_q;
  logic [    PAIR_AW-1:0] est_waddr_q;
  logic [    QUAD_AW-1:0] corr_waddr_q;
  logic [  TRIPLE_AW-1:0] aux_waddr_q;
  logic [ SET_MAC_AW-1:0] set_mac_waddr_q;
  logic [CONV_MAC_AW-1:0] conv_mac_waddr_q;
  logic [      WIDTH-1:0] wdata_q;
  logic [          127:0] est_wdata_q;
  logic [           63:0] est_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prime_we_q    <= 1'b0;
      qinv_we_q     <= 1'b0;
      ymul_we_q     <= 1'b0;
      est_we_q      <= 1'b0;
      corr_we_q     <= 1'b0;
      aux_we_q      <= 1'b0;
      set_mac_we_q  <= 1'b0;
      conv_mac_we_q <= 1'b0;
      mac_r2_we_q   <= 1'b0;
      pinv_we_q     <= 1'b0;
      rs_we_q       <= 1'b0;
    end else begin
      prime_we_q    <= hit_prime;
      qinv_we_q     <= hit_qinv;
      ymul_we_q     <= hit_yinv || hit_conv_yinv;
      est_we_q      <= (hit_recip || hit_theta) && wr_index_q[0];
      corr_we_q     <= hit_md_corr || hit_conv_corr || hit_r2;
      aux_we_q      <= hit_lambda || hit_conv_aux;
      set_mac_we_q  <= hit_md_mac || hit_omega;
      conv_mac_we_q <= hit_conv_mac;
      mac_r2_we_q   <= hit_r2;
      pinv_we_q     <= hit_pinv;
      rs_we_q       <= hit_rs_qinv;
    end
  end

  logic   [LIMB_W-1:0] wr_limb;
  /* verilator lint_off UNUSEDSIGNAL */  // only the pair index is used
  index_t              est_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    unique case (1'b1)
      hit_prime:     wr_limb = LIMB_W'(offset_of(wr_index_q, IDX_W'(TBL_PRIME)));
      hit_qinv:      wr_limb = LIMB_W'(offset_of(wr_index_q, IDX_W'(TBL_QINV)));
      hit_r2:        wr_limb = LIMB_W'(offset_of(wr_index_q, IDX_W'(TBL_R2)));
      hit_yinv:      wr_limb = LIMB_W'(offset_of(wr_index_q, IDX_W'(TBL_MD_YINV)));
      hit_md_corr:   wr_limb = LIMB_W'(offset_of(wr_index_q, IDX_W'(TBL_MD_CORR)));
      hit_pinv:      wr_limb = LIMB_W'(offset_of(wr_index_q, IDX_W'(TBL_MD_PINV)));
      hit_lambda:    wr_limb = LIMB_W'(offset_of(wr_index_q, IDX_W'(TBL_TQ_LAMBDA)));
      hit_conv_yinv: wr_limb = LIMB_W'(offset_of(wr_index_q, IDX_W'(CONV_YINV)));
      hit_conv_corr: wr_limb = LIMB_W'(offset_of(wr_index_q, IDX_W'(CONV_CORR)));
      hit_conv_aux:  wr_limb = LIMB_W'(offset_of(wr_index_q, IDX_W'(CONV_AUX)));
      default:       wr_limb = '0;
    endcase
    est_offset = hit_theta ? offset_of(wr_index_q, IDX_W'(TBL_TQ_THETA)) :
        offset_of(wr_index_q, IDX_W'(TBL_RECIP));
  end

  // The low word of rho and theta' is held until the high word arrives
  // next, so each 128-bit value is one RAM word.
  always_ff @(posedge clk_i) begin
    prime_waddr_q <= {wr_set_q, wr_limb};
    ymul_waddr_q  <= hit_conv_yinv ? {wr_slot_q ? YMUL_SLOT1 : YMUL_SLOT0, wr_ctx_q, wr_limb} : {YMUL_SET, wr_set_q, wr_limb};
    unique case (1'b1)
      hit_conv_corr: corr_waddr_q <= {wr_slot_q ? CORR_SLOT1 : 2'(CORR_CONV), wr_ctx_q, wr_limb};
      hit_r2:        corr_waddr_q <= {2'(CORR_R2), wr_set_q, wr_limb};
      default:       corr_waddr_q <= {2'(CORR_SET), wr_set_q, wr_limb};
    endcase
    aux_waddr_q <= hit_conv_aux ? {wr_slot_q ? AUX_SLOT1 : AUX_SLOT0, wr_ctx_q, wr_limb} : {AUX_SET, wr_set_q, wr_limb};

    est_waddr_q <= {hit_theta, wr_set_q, est_offset[LIMB_W:1]};
    if ((hit_recip || hit_theta) && !wr_index_q[0]) begin
      est_low_q <= wr_data_q;
    end
    est_wdata_q <= {wr_data_q, est_low_q};

    if (hit_omega) begin
      set_mac_waddr_q <= {1'b1, wr_set_q, MATRIX_W'(offset_of(wr_index_q, IDX_W'(TBL_TQ_OMEGA)))};
    end else begin
      set_mac_waddr_q <= {1'b0, wr_set_q, MATRIX_W'(offset_of(wr_index_q, IDX_W'(TBL_MD_MAC)))};
    end
    conv_mac_waddr_q <= conv_base(
        wr_slot_q, wr_ctx_q
    ) + CONV_MAC_AW'(offset_of(
        wr_index_q, IDX_W'(CONV_MAC)
    ));

    wdata_q <= wr_data_q[WIDTH-1:0];
  end

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------

  // Requests are registered with the selection of their pass, so the
  // addresses of a request are formed and the RAMs read in the next cycle,
  // and the RAM outputs are the answer.
  logic                                  src_valid_q;
  logic                [      REQ_W-1:0] src_index_q;
  logic                                  dst_valid_q;
  logic                [      REQ_W-1:0] dst_index_q;
  /* verilator lint_off UNUSEDSIGNAL */  // each channel reads the fields of its own constants
  rp_scale_sel_t                         src_sel_q;
  rp_scale_sel_t                         dst_sel_q;
  rp_bconv_const_req_t                   mac_req_q;
  rp_scale_sel_t                         mac_sel_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  lookup_q;
  logic                [   RP_SET_W-1:0] lookup_set_q;
  index_t                                lookup_index_q;
  logic                                  pinv_answer_q;
  logic                                  rs_answer_q;
  logic                [CONV_MAC_AW-1:0] mac_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_valid_q <= 1'b0;
      dst_valid_q <= 1'b0;
      mac_req_q <= '0;
      lookup_q <= 1'b0;
    end else begin
      src_valid_q <= src_const_req_i.valid;
      dst_valid_q <= dst_const_req_i.valid;
      mac_req_q <= mac_const_req_i;
      lookup_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    src_index_q <= src_const_req_i.src;
    dst_index_q <= dst_const_req_i.dst;
    lookup_set_q <= lookup_set_i;
    lookup_index_q <= lookup_index_i;
    src_sel_q <= sel_i[src_const_req_i.tag];
    dst_sel_q <= sel_i[dst_const_req_i.tag];
    mac_sel_q <= sel_i[mac_const_req_i.tag];
    mac_base_q <= conv_base(
        sel_i[mac_const_req_i.tag].conv_slot, sel_i[mac_const_req_i.tag].ctx[RP_CONV_CTX_W-1:0]
    );
  end

  // addresses
  logic [      REQ_W-1:0] src_prime;
  logic [      REQ_W-1:0] dst_prime;
  logic [     LIMB_W-1:0] src_limb;
  logic [     LIMB_W-1:0] src_index;
  logic [     LIMB_W-1:0] dst_limb;
  logic [     LIMB_W-1:0] dst_index;
  logic [   PRIME_AW-1:0] src_prime_raddr;
  logic [   PRIME_AW-1:0] dst_prime_raddr;
  logic [  TRIPLE_AW-1:0] ymul_raddr;
  logic [    PAIR_AW-1:0] est_raddr;
  logic [    QUAD_AW-1:0] corr_raddr;
  logic [  TRIPLE_AW-1:0] aux_raddr;
  logic [CONV_MAC_AW-1:0] mac_offset;
  logic [ SET_MAC_AW-1:0] set_mac_raddr;
  logic                   lookup_pinv;
  logic                   lookup_rs;
  logic [   PRIME_AW-1:0] pinv_raddr;

  // target prime: the gap of a digit and the step to its P primes
  logic [      REQ_W-1:0] dst_shift;

  always_comb begin
    dst_shift = '0;
    if (dst_index_q >= dst_sel_q.p_at) begin
      dst_shift = dst_sel_q.p_shift;
    end else if (dst_index_q >= dst_sel_q.gap_at) begin
      dst_shift = dst_sel_q.gap;
    end
    src_prime = src_sel_q.src_base + src_index_q;
    dst_prime       = dst_sel_q.one_prime ? dst_sel_q.dst_base : dst_sel_q.dst_base + dst_index_q + dst_shift;
    src_limb = LIMB_W'(src_prime);
    src_index = LIMB_W'(src_index_q);
    dst_limb = LIMB_W'(dst_prime);
    dst_index = LIMB_W'(dst_index_q);
    src_prime_raddr = {src_sel_q.set, src_limb};
    dst_prime_raddr = {dst_sel_q.set, dst_limb};
    if (src_sel_q.ymul_conv) begin
      ymul_raddr = {
        src_sel_q.conv_slot ? YMUL_SLOT1 : YMUL_SLOT0, src_sel_q.ctx[RP_CONV_CTX_W-1:0], src_index
      };
    end else begin
      ymul_raddr = {YMUL_SET, src_sel_q.set, src_index};
    end
    est_raddr       = src_sel_q.est_theta ? {1'b1, src_sel_q.set, src_index} : {1'b0, src_sel_q.set, src_limb};
    unique case (dst_sel_q.corr)
      CORR_CONV:
      corr_raddr = {
        dst_sel_q.conv_slot ? CORR_SLOT1 : 2'(CORR_CONV),
        dst_sel_q.ctx[RP_CONV_CTX_W-1:0],
        dst_index
      };
      CORR_R2: corr_raddr = {2'(CORR_R2), dst_sel_q.set, dst_limb};
      default: corr_raddr = {2'(CORR_SET), dst_sel_q.set, dst_index};
    endcase
    if (dst_sel_q.aux_conv) begin
      aux_raddr = {
        dst_sel_q.conv_slot ? AUX_SLOT1 : AUX_SLOT0, dst_sel_q.ctx[RP_CONV_CTX_W-1:0], dst_index
      };
    end else begin
      aux_raddr = {AUX_SET, dst_sel_q.set, dst_index};
    end

    // The slot matrices start at their slot's base; a set matrix starts at 0
    // of its region.
    mac_offset = matrix_offset(
      (mac_sel_q.mac == MAC_CONV) ? mac_base_q : '0,
      LIMB_W'(mac_req_q.dst),
      mac_sel_q.stride,
      LIMB_W'(mac_req_q.src)
    );
    set_mac_raddr = {mac_sel_q.mac == MAC_OMEGA, mac_sel_q.set, MATRIX_W'(mac_offset)};
    lookup_pinv = in_region(lookup_index_q, IDX_W'(TBL_MD_PINV), (IDX_W + 1)'(LIMBS));
    lookup_rs = CFG.has_rescale &&
        in_region(lookup_index_q, IDX_W'(TBL_RS_QINV), (IDX_W + 1)'(PAIRS));
    pinv_raddr = {lookup_set_q, LIMB_W'(offset_of(lookup_index_q, IDX_W'(TBL_MD_PINV)))};
  end

  // The answer cycle keeps the field selection of its request, because the
  // next request of the channel may already be registered.
  logic dst_aux_answer_q;
  logic dst_r2_answer_q;
  logic mac_r2_answer_q;
  logic mac_conv_answer_q;

  always_ff @(posedge clk_i) begin
    dst_aux_answer_q  <= dst_sel_q.aux || dst_sel_q.aux_conv;
    dst_r2_answer_q   <= dst_sel_q.aux_r2;
    mac_r2_answer_q   <= (mac_sel_q.mac == MAC_R2);
    mac_conv_answer_q <= (mac_sel_q.mac == MAC_CONV);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pinv_answer_q <= 1'b0;
      rs_answer_q   <= 1'b0;
    end else begin
      pinv_answer_q <= lookup_q && lookup_pinv;
      rs_answer_q   <= lookup_q && lookup_rs;
    end
  end

  // ---------------------------------------------------------------------------
  // Source constants
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] src_prime_rdata;
  logic [WIDTH-1:0] src_qinv_rdata;
  logic [WIDTH-1:0] ymul_rdata;
  logic [127:0] est_rdata;

  rp_ram_1r1w #(
      .DEPTH(PRIME_DEPTH),
      .WIDTH(WIDTH)
  ) u_src_prime (
      .clk_i  (clk_i),
      .we_i   (prime_we_q),
      .waddr_i(prime_waddr_q),
      .wdata_i(wdata_q),
      .re_i   (src_valid_q),
      .raddr_i(src_prime_raddr),
      .rdata_o(src_prime_rdata)
  );

  rp_ram_1r1w #(
      .DEPTH(PRIME_DEPTH),
      .WIDTH(WIDTH)
  ) u_src_qinv (
      .clk_i  (clk_i),
      .we_i   (qinv_we_q),
      .waddr_i(prime_waddr_q),
      .wdata_i(wdata_q),
      .re_i   (src_valid_q),
      .raddr_i(src_prime_raddr),
      .rdata_o(src_qinv_rdata)
  );

  rp_ram_1r1w #(
      .DEPTH(TRIPLE_DEPTH),
      .WIDTH(WIDTH)
  ) u_ymul (
      .clk_i  (clk_i),
      .we_i   (ymul_we_q),
      .waddr_i(ymul_waddr_q),
      .wdata_i(wdata_q),
      .re_i   (src_valid_q),
      .raddr_i(ymul_raddr),
      .rdata_o(ymul_rdata)
  );

  rp_ram_1r1w #(
      .DEPTH(PAIR_DEPTH),
      .WIDTH(128)
  ) u_est (
      .clk_i  (clk_i),
      .we_i   (est_we_q),
      .waddr_i(est_waddr_q),
      .wdata_i(est_wdata_q),
      .re_i   (src_valid_q),
      .raddr_i(est_raddr),
      .rdata_o(est_rdata)
  );

  always_comb begin
    src_const_o.prime = 64'(src_prime_rdata);
    src_const_o.qinv  = 64'(src_qinv_rdata);
    src_const_o.ymul  = 64'(ymul_rdata);
    src_const_o.est   = est_rdata;
  end

  // ---------------------------------------------------------------------------
  // Target constants
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] dst_prime_rdata;
  logic [WIDTH-1:0] dst_qinv_rdata;
  logic [WIDTH-1:0] corr_rdata;
  logic [WIDTH-1:0] aux_rdata;

  rp_ram_1r1w #(
      .DEPTH(PRIME_DEPTH),
      .WIDTH(WIDTH)
  ) u_dst_prime (
      .clk_i  (clk_i),
      .we_i   (prime_we_q),
      .waddr_i(prime_waddr_q),
      .wdata_i(wdata_q),
      .re_i   (dst_valid_q),
      .raddr_i(dst_prime_raddr),
      .rdata_o(dst_prime_rdata)
  );

  rp_ram_1r1w #(
      .DEPTH(PRIME_DEPTH),
      .WIDTH(WIDTH)
  ) u_dst_qinv (
      .clk_i  (clk_i),
      .we_i   (qinv_we_q),
      .waddr_i(prime_waddr_q),
      .wdata_i(wdata_q),
      .re_i   (dst_valid_q),
      .raddr_i(dst_prime_raddr),
      .rdata_o(dst_qinv_rdata)
  );

  rp_ram_1r1w #(
      .DEPTH(QUAD_DEPTH),
      .WIDTH(WIDTH)
  ) u_corr (
      .clk_i  (clk_i),
      .we_i   (corr_we_q),
      .waddr_i(corr_waddr_q),
      .wdata_i(wdata_q),
      .re_i   (dst_valid_q),
      .raddr_i(corr_raddr),
      .rdata_o(corr_rdata)
  );

  rp_ram_1r1w #(
      .DEPTH(TRIPLE_DEPTH),
      .WIDTH(WIDTH)
  ) u_aux (
      .clk_i  (clk_i),
      .we_i   (aux_we_q),
      .waddr_i(aux_waddr_q),
      .wdata_i(wdata_q),
      .re_i   (dst_valid_q),
      .raddr_i(aux_raddr),
      .rdata_o(aux_rdata)
  );

  always_comb begin
    dst_const_o.prime = 64'(dst_prime_rdata);
    dst_const_o.qinv = 64'(dst_qinv_rdata);
    dst_const_o.corr = 64'(corr_rdata);
    dst_const_o.aux = dst_aux_answer_q ? 64'(aux_rdata) : (dst_r2_answer_q ? 64'(corr_rdata) : '0);
  end

  // ---------------------------------------------------------------------------
  // Matrix constants
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] set_mac_rdata;
  logic [WIDTH-1:0] conv_mac_rdata;
  logic [WIDTH-1:0] mac_r2_rdata;

  rp_ram_1r1w #(
      .DEPTH(SET_MAC_DEPTH),
      .WIDTH(WIDTH)
  ) u_set_mac (
      .clk_i  (clk_i),
      .we_i   (set_mac_we_q),
      .waddr_i(set_mac_waddr_q),
      .wdata_i(wdata_q),
      .re_i   (mac_req_q.valid && (mac_sel_q.mac inside {MAC_SET, MAC_OMEGA})),
      .raddr_i(set_mac_raddr),
      .rdata_o(set_mac_rdata)
  );

  rp_ram_1r1w #(
      .DEPTH(CONV_MAC_DEPTH),
      .WIDTH(WIDTH)
  ) u_conv_mac (
      .clk_i  (clk_i),
      .we_i   (conv_mac_we_q),
      .waddr_i(conv_mac_waddr_q),
      .wdata_i(wdata_q),
      .re_i   (mac_req_q.valid && (mac_sel_q.mac == MAC_CONV)),
      .raddr_i(mac_offset),
      .rdata_o(conv_mac_rdata)
  );

  if (CFG.has_rescale) begin : g_lift
    logic [PRIME_AW-1:0] mac_r2_raddr;

    // at the target's own prime
    assign mac_r2_raddr = {mac_sel_q.set, LIMB_W'(mac_sel_q.dst_base + mac_req_q.dst)};

    rp_ram_1r1w #(
        .DEPTH(PRIME_DEPTH),
        .WIDTH(WIDTH)
    ) u_mac_r2 (
        .clk_i  (clk_i),
        .we_i   (mac_r2_we_q),
        .waddr_i(prime_waddr_q),
        .wdata_i(wdata_q),
        .re_i   (mac_req_q.valid && (mac_sel_q.mac == MAC_R2)),
        .raddr_i(mac_r2_raddr),
        .rdata_o(mac_r2_rdata)
    );
  end else begin : g_no_lift
    assign mac_r2_rdata = '0;
  end

  always_comb begin
    if (mac_r2_answer_q) begin
      mac_const_o = 64'(mac_r2_rdata);
    end else if (mac_conv_answer_q) begin
      mac_const_o = 64'(conv_mac_rdata);
    end else begin
      mac_const_o = 64'(set_mac_rdata);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane-step lookup
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] pinv_rdata;
  logic [WIDTH-1:0] rs_rdata;

  rp_ram_1r1w #(
      .DEPTH(PRIME_DEPTH),
      .WIDTH(WIDTH)
  ) u_pinv (
      .clk_i  (clk_i),
      .we_i   (pinv_we_q),
      .waddr_i(prime_waddr_q),
      .wdata_i(wdata_q),
      .re_i   (lookup_q && lookup_pinv),
      .raddr_i(pinv_raddr),
      .rdata_o(pinv_rdata)
  );

  if (CFG.has_rescale) begin : g_rescale
    logic [QINV_AW-1:0] rs_waddr_q;
    logic [QINV_AW-1:0] rs_raddr;

    always_ff @(posedge clk_i) begin
      rs_waddr_q <= {wr_set_q, PAIRS_W'(offset_of(wr_index_q, IDX_W'(TBL_RS_QINV)))};
    end

    assign rs_raddr = {lookup_set_q, PAIRS_W'(offset_of(lookup_index_q, IDX_W'(TBL_RS_QINV)))};

    rp_ram_1r1w #(
        .DEPTH(QINV_DEPTH),
        .WIDTH(WIDTH)
    ) u_rs_qinv (
        .clk_i  (clk_i),
        .we_i   (rs_we_q),
        .waddr_i(rs_waddr_q),
        .wdata_i(wdata_q),
        .re_i   (lookup_q && lookup_rs),
        .raddr_i(rs_raddr),
        .rdata_o(rs_rdata)
    );
  end else begin : g_no_rescale
    assign rs_rdata = '0;
  end

  always_comb begin
    lookup_data_o = '0;
    if (pinv_answer_q) begin
      lookup_data_o = 64'(pinv_rdata);
    end else if (rs_answer_q) begin
      lookup_data_o = 64'(rs_rdata);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if (RP_BCONV_CONST_LAT != 2) begin : g_latency_check
    $error("rp_scale_store: answers come from the RAM outputs two cycles after the request");
  end

  if (CFG.sets != IDS || RP_CONV_CTX != IDS || (LIMBS & (LIMBS - 1)) != 0) begin : g_size_check
    $error(
        "rp_scale_store: sets and conversion contexts must fill their index, primes per set a power of two"
    );
  end

  if (CONV_CORR + LIMBS > CONV_AUX || CONV_AUX + LIMBS > CONV_MAC) begin : g_slot_regions
    $error("rp_scale_store: the corr and aux words of a slot must fit below the next region");
  end

  // only the first RP_CONV_CTX contexts have constant slots
  conv_write_in_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    const_wr_i.conv_valid |-> (32'(const_wr_i.ctx) < RP_CONV_CTX));
  conv_src_in_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (src_const_req_i.valid && sel_i[src_const_req_i.tag].ymul_conv) |->
      (32'(sel_i[src_const_req_i.tag].ctx) < RP_CONV_CTX));
  conv_dst_in_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dst_const_req_i.valid && (sel_i[dst_const_req_i.tag].corr == CORR_CONV || sel_i[dst_const_req_i.tag].aux_conv)) |->
      (32'(sel_i[dst_const_req_i.tag].ctx) < RP_CONV_CTX));
  conv_mac_in_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mac_const_req_i.valid && sel_i[mac_const_req_i.tag].mac == MAC_CONV) |->
      (32'(sel_i[mac_const_req_i.tag].ctx) < RP_CONV_CTX));

  logic [1:0] table_written_q;
  logic [1:0] conv_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_written_q <= '0;
      conv_written_q  <= '0;
    end else begin
      table_written_q <= {table_written_q[0], const_wr_i.valid};
      conv_written_q  <= {conv_written_q[0], const_wr_i.conv_valid};
    end
  end

  one_kind_of_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(const_wr_i.valid && const_wr_i.conv_valid));

  set_words_from_basis :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (prime_we_q || qinv_we_q || est_we_q || set_mac_we_q || mac_r2_we_q || pinv_we_q || rs_we_q)
        |-> table_written_q[1]);

  slot_matrix_from_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) conv_mac_we_q |-> conv_written_q[1]);

  shared_words_from_either :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ymul_we_q || corr_we_q || aux_we_q) |-> (table_written_q[1] || conv_written_q[1]));

  one_region_per_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        hit_prime,
        hit_qinv,
        hit_r2,
        hit_recip,
        hit_yinv,
        hit_md_corr,
        hit_pinv,
        hit_lambda,
        hit_theta,
        hit_md_mac,
        hit_omega,
        hit_rs_qinv,
        hit_conv_yinv,
        hit_conv_corr,
        hit_conv_aux,
        hit_conv_mac
      }
  ));

  src_read_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    src_const_req_i.valid |=> src_valid_q && $past(
      src_const_req_i.src
  ) == src_index_q);

  dst_read_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dst_const_req_i.valid |=> dst_valid_q && $past(
      dst_const_req_i.dst
  ) == dst_index_q);

  mac_read_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mac_const_req_i.valid |=> mac_req_q.valid);

  src_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    src_valid_q |-> 32'(src_prime) < LIMBS && 32'(src_index_q) < LIMBS);

  dst_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dst_valid_q |-> 32'(dst_prime) < LIMBS && 32'(dst_index_q) < LIMBS);

  mac_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mac_req_q.valid && mac_sel_q.mac != MAC_R2
        |-> 32'(mac_req_q.dst) * 32'(mac_sel_q.stride) + 32'(mac_req_q.src)
            < ((mac_sel_q.mac == MAC_CONV) ? CONV_MATRIX : MATRIX));

  mac_r2_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mac_req_q.valid && mac_sel_q.mac == MAC_R2
        |-> 32'(mac_sel_q.dst_base) + 32'(mac_req_q.dst) < LIMBS);
`endif

endmodule
