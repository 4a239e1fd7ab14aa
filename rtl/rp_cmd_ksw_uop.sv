// =============================================================================
// rp_cmd_ksw_uop.sv : micro-operations of the key-switching sequencer
// =============================================================================

module rp_cmd_ksw_uop
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions use the reset as a disable
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_unit_e         unit_i,
    input  logic             fire_i,
    /* verilator lint_off UNUSEDSIGNAL */  // fields of the job and the program values in part
    input  rp_cmd_job_t      job_i,
    input  rp_cmd_ksw_par_t  par_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rp_cmd_ksw_loop_t loop_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the loops of a decomposed key in part
    input  rp_cmd_klss_loop_t klss_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_uop_hdr_t      hdr_o,
    output rp_lane_uop_t     lane_o,
    output rp_bconv_uop_t    bconv_o,
    output rp_csr_uop_t      csr_o,
    output rp_stream_uop_t   stream_o,
    output rp_auto_uop_t     auto_o
);

  localparam int unsigned EW = RP_EVT_W;
  localparam int unsigned RW = RP_ROW_W;

  logic eval_input;  // the halves in the evaluation domain

  assign eval_input = par_i.eval_flow;

  function automatic logic [RW-1:0] poly_rows(logic [1:0] index, logic [RW-1:0] stride);
    unique case (index)
      2'd0:    return '0;
      2'd1:    return stride;
      default: return stride << 1;
    endcase
  endfunction

  rp_uop_hdr_t          hdr;
  rp_unit_e             wait_unit;
  logic        [EW-1:0] wait_count;
  logic        [RW-1:0] half_level;  // h l limbs
  logic        [RW-1:0] half_raised;  // h (l + k) limbs
  logic        [RW-1:0] half_p;  // h k limbs
  logic        [RW-1:0] poly_level;  // p l limbs
  logic        [RW-1:0] half_t;  // h r' limbs
  logic                 fused_add;
  logic        [RP_PRIME_W:0] t_first;  // prime index of the first T prime

  assign half_level = poly_rows(loop_i.outer, par_i.level_rows);
  assign half_raised = poly_rows(loop_i.outer, par_i.raised_rows);
  assign half_p = poly_rows(loop_i.outer, par_i.p_rows);
  assign poly_level = half_level;
  assign half_t = poly_rows(loop_i.outer, par_i.t_rows);
  assign t_first = (RP_PRIME_W + 1)'(job_i.q_count) + (RP_PRIME_W + 1)'(job_i.p_count);
  assign fused_add   = ((loop_i.outer == 2'd0) && (job_i.polys >= 2'd2)) ||
                       ((loop_i.outer == 2'd1) && (job_i.polys == 2'd3));

  always_comb begin
    wait_unit  = UNIT_NONE;
    wait_count = '0;
    unique case (loop_i.step)
      KSW_AUTO_NTT: begin
        if (loop_i.outer != 2'd0) begin
          wait_unit  = UNIT_AUTO;
          wait_count = loop_i.auto_count - EW'(job_i.level) + EW'(1);
        end
      end
      KSW_AUTO: begin
        if (!job_i.eval) begin
          wait_unit  = UNIT_LANE;
          wait_count = loop_i.lane_count;
        end
      end
      KSW_INTT: begin
        if (job_i.automorphism) begin
          wait_unit  = UNIT_AUTO;
          wait_count = loop_i.auto_count - EW'(job_i.level) + EW'(loop_i.inner) + EW'(1);
        end
      end
      KSW_CSR: begin
        if (loop_i.digit_any) begin
          wait_unit  = UNIT_BCONV;
          wait_count = loop_i.digit_done;
        end
      end
      KSW_DNOP: begin
        wait_unit  = UNIT_CSR;
        wait_count = loop_i.csr_count;
      end
      KSW_DIGIT: begin
        if (eval_input) begin
          wait_unit  = UNIT_LANE;
          wait_count = par_i.intt_base + EW'(loop_i.digit_first) + EW'(loop_i.digit_size);
        end
      end
      KSW_COPY: begin
        if (!loop_i.group_first) begin
          wait_unit  = UNIT_BCONV;
          wait_count = loop_i.copy_wait;
        end
      end
      KSW_LIMB, KSW_RAISE: begin
        if (!loop_i.member_in_digit || !loop_i.group_first) begin
          wait_unit  = UNIT_BCONV;
          wait_count = loop_i.member_wait;
        end
      end
      KSW_KNOP: begin
        wait_unit  = UNIT_DMA_KEY;
        wait_count = loop_i.key_next;
      end
      KSW_PNOP: begin
        wait_unit  = UNIT_PRNG;
        wait_count = loop_i.key_count + EW'(loop_i.group_size);
      end
      KSW_RING: begin
        if (loop_i.ring_reused) begin
          wait_unit  = UNIT_BCONV;
          wait_count = loop_i.ring_reader;
        end
      end
      // hrot with k = 1 reads r as it is
      KSW_IP: begin
        if (!job_i.hrot) begin
          wait_unit  = UNIT_LANE;
          wait_count = loop_i.lane_count;
        end else if (par_i.ring) begin
          wait_unit  = UNIT_AUTO;
          wait_count = loop_i.auto_count;
        end
      end
      KSW_ZINTT: begin
        wait_unit  = UNIT_BCONV;
        wait_count = loop_i.ip_p_last;
      end
      KSW_EXT: begin
        if (par_i.klss) begin
          wait_unit  = UNIT_BCONV;
          wait_count = klss_i.block_ext[loop_i.outer[0]];
        end else begin
          wait_unit  = UNIT_LANE;
          wait_count = loop_i.zintt_done[loop_i.outer[0]];
        end
      end
      KSW_FIX: begin
        if (!eval_input) begin
          wait_unit  = UNIT_BCONV;
          wait_count = loop_i.ip_wait;
        end else if (loop_i.inner == '0) begin
          wait_unit  = UNIT_BCONV;
          wait_count = loop_i.ext_done[loop_i.outer[0]];
        end
      end
      KSW_FUSED: begin
        if (!par_i.klss) begin
          wait_unit = UNIT_BCONV;
          wait_count = (!eval_input && loop_i.outer == 2'd0 && loop_i.inner == '0) ? loop_i.ext_done[1] : loop_i.ip_wait;
        end else if (!eval_input) begin
          // both halves of the limb's Q group, behind both EXT_PQ
          wait_unit  = UNIT_BCONV;
          wait_count = klss_i.sum_wait + EW'(1);
        end
      end

      // decomposed key
      KSW_RNTT: begin
        wait_unit  = UNIT_BCONV;
        wait_count = klss_i.rntt_wait;
      end
      KSW_PAIR: begin
        wait_unit  = klss_i.ip_wait_unit;
        wait_count = klss_i.ip_wait_count;
      end
      KSW_TINTT: begin
        wait_unit  = UNIT_BCONV;
        wait_count = klss_i.block_ip;
      end
      KSW_GCSR: begin
        if (loop_i.digit_any) begin
          wait_unit  = UNIT_BCONV;
          wait_count = loop_i.digit_done;
        end
      end
      KSW_GNOP: begin
        wait_unit  = UNIT_CSR;
        wait_count = loop_i.csr_count;
      end
      KSW_GEXT: begin
        if (loop_i.outer == 2'd0) begin
          wait_unit  = UNIT_LANE;
          wait_count = loop_i.lane_count;
        end
      end
      KSW_ENTT: begin
        wait_unit  = UNIT_BCONV;
        wait_count = klss_i.sum_wait + EW'(loop_i.outer);
      end
      default: ;
    endcase

    hdr            = '0;
    hdr.ctx        = job_i.ctx;
    hdr.skip       = 1'b0;
    hdr.wait_unit  = wait_unit;
    hdr.wait_count = wait_count;
  end

  always_comb begin
    lane_o          = '0;
    lane_o.hdr      = hdr;
    lane_o.op       = LOP_NTT;
    lane_o.set      = job_i.set;
    lane_o.log_n    = job_i.log_n;
    lane_o.prime    = RP_PRIME_W'(loop_i.inner);

    bconv_o         = '0;
    bconv_o.hdr     = hdr;
    bconv_o.op      = BOP_NOP;
    bconv_o.set     = job_i.set;
    bconv_o.log_n   = job_i.log_n;
    bconv_o.level   = (RP_PRIME_W + 1)'(job_i.level);
    bconv_o.p_count = (RP_PRIME_W + 1)'(job_i.p_count);
    bconv_o.q_count = (RP_PRIME_W + 1)'(job_i.q_count);

    unique case (loop_i.step)
      KSW_AUTO_NTT: begin
        lane_o.src_a = job_i.origin[OPD_A] + poly_level + loop_i.inner_rows;
        lane_o.dst   = par_i.row_x + loop_i.inner_rows;
      end
      KSW_INTT: begin
        lane_o.op    = LOP_INTT;
        lane_o.src_a = par_i.row_last + loop_i.inner_rows;
        lane_o.dst   = par_i.row_x + loop_i.inner_rows;
      end
      KSW_COPY: begin
        lane_o.op    = LOP_COPY;
        lane_o.prime = RP_PRIME_W'(loop_i.copy_prime);
        lane_o.src_a = loop_i.copy_src;
        lane_o.dst   = loop_i.copy_dst;
      end
      KSW_LIMB, KSW_RAISE: begin
        lane_o.prime = RP_PRIME_W'(loop_i.prime);
        lane_o.op = LOP_NTT;
        lane_o.src_a = loop_i.member_in_digit ? par_i.row_last + loop_i.limb_rows : loop_i.member_rows;
        lane_o.dst = loop_i.member_rows;
      end
      KSW_ZINTT: begin
        lane_o.op    = LOP_INTT;
        lane_o.prime = RP_PRIME_W'(job_i.q_count + loop_i.inner);
        lane_o.src_a = par_i.row_a + half_raised + par_i.level_rows + loop_i.inner_rows;
        lane_o.dst   = par_i.row_z + half_p + loop_i.inner_rows;
      end
      KSW_FIX: begin
        lane_o.op = eval_input ? LOP_NTT : LOP_INTT;
        lane_o.src_a = eval_input ? job_i.origin[OPD_D] + half_level + loop_i.inner_rows :
                                    par_i.row_a + half_raised + loop_i.inner_rows;
        lane_o.dst = lane_o.src_a;
      end
      KSW_FUSED: begin
        lane_o.op       = fused_add ? LOP_FMS : LOP_SMUL;
        lane_o.src_a    = (par_i.klss ? par_i.row_z : par_i.row_a) + half_raised + loop_i.inner_rows;
        lane_o.src_b    = job_i.origin[OPD_D] + half_level + loop_i.inner_rows;
        lane_o.src_c    = fused_add ? par_i.row_s + half_level + loop_i.inner_rows : '0;
        lane_o.dst      = lane_o.src_b;
        lane_o.lookup   = 1'b1;
        lane_o.constant = 64'(TBL_MD_PINV) + 64'(loop_i.inner);
      end
      KSW_OUT: begin
        lane_o.op    = LOP_INTT;
        lane_o.src_a = job_i.origin[OPD_D] + half_level + loop_i.inner_rows;
        lane_o.dst   = lane_o.src_a;
      end
      KSW_RNTT: begin
        lane_o.prime = RP_PRIME_W'(t_first) + RP_PRIME_W'(klss_i.t);
        lane_o.src_a = klss_i.rntt_rows;
        lane_o.dst   = klss_i.rntt_rows;
      end
      KSW_TINTT: begin
        lane_o.op    = LOP_INTT;
        lane_o.prime = RP_PRIME_W'(t_first) + RP_PRIME_W'(loop_i.inner);
        lane_o.src_a = klss_i.block_at + half_t + loop_i.inner_rows;
        lane_o.dst   = lane_o.src_a;
      end
      KSW_ENTT: begin
        lane_o.src_a = par_i.row_z + half_raised + loop_i.inner_rows;
        lane_o.dst   = lane_o.src_a;
      end
      default: ;
    endcase

    unique case (loop_i.step)
      KSW_DIGIT: begin
        bconv_o.op      = par_i.klss ? BOP_EXT : BOP_DIGIT;
        bconv_o.first   = (RP_PRIME_W + 1)'(loop_i.digit_first);
        bconv_o.count   = (RP_PRIME_W + 1)'(loop_i.digit_size);
        bconv_o.slot    = 8'(loop_i.digit_slot);
        bconv_o.src_row = loop_i.digit_src;
        bconv_o.dst_row = par_i.klss ? klss_i.digit_dst : loop_i.member_rows;
        if (par_i.klss) begin
          bconv_o.a_count   = (RP_PRIME_W + 1)'(job_i.a_count);
          bconv_o.tgt_first = t_first;
          bconv_o.tgt_count = (RP_PRIME_W + 1)'(par_i.tprimes);
        end
      end
      KSW_PAIR: begin
        bconv_o.op       = BOP_IP;
        bconv_o.first    = t_first + (RP_PRIME_W + 1)'(klss_i.t);
        bconv_o.count    = (RP_PRIME_W + 1)'(loop_i.group_size);
        bconv_o.pair     = 1'b1;
        bconv_o.window   = job_i.window << 1;
        bconv_o.slot     = loop_i.slot;
        bconv_o.src_row  = par_i.row_r + klss_i.t_rows;
        bconv_o.src_step = par_i.t_rows;
        bconv_o.aux_row  = par_i.row_w;
        bconv_o.aux2_row = par_i.row_w;
        bconv_o.dst_row  = klss_i.at_rows + klss_i.t_rows;
        bconv_o.dst2_row = klss_i.at_rows + par_i.t_rows + klss_i.t_rows;
      end
      KSW_GEXT: begin
        bconv_o.op        = BOP_EXT;
        bconv_o.a_count   = (RP_PRIME_W + 1)'(job_i.a_count);
        bconv_o.first     = t_first;
        bconv_o.count     = (RP_PRIME_W + 1)'(par_i.tprimes);
        bconv_o.tgt_first = (RP_PRIME_W + 1)'(klss_i.block_first);
        bconv_o.tgt_count = (RP_PRIME_W + 1)'(klss_i.block_targets);
        bconv_o.slot      = 8'(klss_i.block_slot);
        bconv_o.src_row   = klss_i.block_at + half_t;
        bconv_o.dst_row   = par_i.row_z + half_raised + klss_i.block_e_rows;
      end
      KSW_IP: begin
        bconv_o.op       = BOP_IP;
        bconv_o.first    = (RP_PRIME_W + 1)'(loop_i.prime);
        bconv_o.count    = (RP_PRIME_W + 1)'(loop_i.group_size);
        bconv_o.partial  = !loop_i.group_first;
        bconv_o.window   = job_i.window;
        bconv_o.slot     = loop_i.slot;
        bconv_o.src_row  = loop_i.ip_src;
        bconv_o.src_step = loop_i.ip_step;
        bconv_o.aux_row  = par_i.row_w;
        bconv_o.aux2_row = par_i.row_w2;
        bconv_o.dst_row  = par_i.row_a + loop_i.limb_rows;
        bconv_o.dst2_row = par_i.row_a + par_i.raised_rows + loop_i.limb_rows;
      end
      KSW_EXT: begin
        bconv_o.op      = BOP_EXT_PQ;
        bconv_o.src_row = par_i.klss ? par_i.row_z + half_raised + par_i.level_rows : par_i.row_z + half_p;
        bconv_o.dst_row = job_i.origin[OPD_D] + half_level;
      end
      default: ;
    endcase

    csr_o = '0;
    csr_o.hdr = hdr;
    csr_o.op = CSR_DIGIT;
    csr_o.set = job_i.set;
    if (loop_i.step == KSW_GCSR) begin
      csr_o.addr    = klss_i.block_addr;
      csr_o.words   = klss_i.block_words;
      csr_o.size    = (RP_PRIME_W + 1)'(par_i.tprimes);
      csr_o.targets = (RP_PRIME_W + 1)'(klss_i.block_targets);
      csr_o.slot    = klss_i.block_slot;
    end else begin
      csr_o.addr    = loop_i.table_addr;
      csr_o.words   = loop_i.digit_final ? par_i.words_last : par_i.words_full;
      csr_o.size    = (RP_PRIME_W + 1)'(loop_i.digit_size);
      csr_o.targets = (RP_PRIME_W + 1)'(par_i.klss ? par_i.tprimes : par_i.limbs - loop_i.digit_size);
      csr_o.slot    = loop_i.digit_slot;
    end

    stream_o = '0;
    stream_o.hdr = hdr;
    stream_o.set = job_i.set;
    stream_o.log_n = job_i.log_n;
    stream_o.addr = par_i.stream_addr;
    stream_o.digit_bytes = par_i.digit_bytes;
    stream_o.seed = par_i.seed;
    stream_o.q_count = (RP_PRIME_W + 1)'(job_i.q_count);
    stream_o.window_row = (loop_i.step == KSW_PRNG) ? par_i.row_w2 : par_i.row_w;
    // A decomposed key is one stream of 2 d digits over its T positions, so
    // limb-digit n is half n mod 2 of digit (n mod 2 d) / 2.
    if (par_i.klss) begin
      stream_o.level     = (RP_PRIME_W + 1)'(par_i.stream_level);
      stream_o.key_level = (RP_PRIME_W + 1)'(par_i.stream_key);
      stream_o.p_count   = (RP_PRIME_W + 1)'(par_i.stream_p);
      stream_o.digits    = (RP_PRIME_W + 1)'(par_i.digits << 1);
      stream_o.group     = (RP_PRIME_W + 1)'(par_i.digits << 1);
      stream_o.window    = job_i.window << 1;
    end else begin
      stream_o.level     = (RP_PRIME_W + 1)'(job_i.level);
      stream_o.key_level = (RP_PRIME_W + 1)'(par_i.key_level);
      stream_o.p_count   = (RP_PRIME_W + 1)'(job_i.p_count);
      stream_o.digits    = (RP_PRIME_W + 1)'(par_i.digits);
      stream_o.group     = (RP_PRIME_W + 1)'(par_i.group);
      stream_o.window    = job_i.window;
    end

    auto_o = '0;
    auto_o.hdr = hdr;
    auto_o.log_n = job_i.log_n;
    auto_o.k = job_i.auto_k;
    if (loop_i.step == KSW_RING) begin
      auto_o.src_row = loop_i.member_rows;
      auto_o.dst_row = loop_i.ring_dst;
    end else begin
      auto_o.src_row = job_i.eval ? job_i.origin[OPD_A] + poly_level + loop_i.inner_rows :
                                    par_i.row_x + loop_i.inner_rows;
      auto_o.dst_row = par_i.row_y + poly_level + loop_i.inner_rows;
    end
  end

  assign hdr_o = hdr;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // a micro-operation that waits for its queue stays as it was
  lane_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_LANE && !fire_i) |=> (unit_i == UNIT_LANE && $stable(lane_o)));
  bconv_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_BCONV && !fire_i) |=> (unit_i == UNIT_BCONV && $stable(bconv_o)));
  csr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_CSR && !fire_i) |=> (unit_i == UNIT_CSR && $stable(csr_o)));
  stream_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((unit_i == UNIT_DMA_KEY || unit_i == UNIT_PRNG) && !fire_i) |=>
      ($stable(unit_i) && $stable(stream_o)));
  auto_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_AUTO && !fire_i) |=> (unit_i == UNIT_AUTO && $stable(auto_o)));

  // waits
  // A conversion of a decomposed key can wait for an earlier one, because
  // the array does not order a pass's writes after an earlier pass's reads.
  wait_on_other_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i != UNIT_NONE && hdr.wait_unit != UNIT_NONE) |->
      (hdr.wait_count != '0 &&
       (hdr.wait_unit != unit_i || (par_i.klss && loop_i.step inside {KSW_PAIR, KSW_EXT}))));
  wait_on_earlier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i != UNIT_NONE && par_i.klss && hdr.wait_unit inside {UNIT_LANE, UNIT_BCONV, UNIT_CSR}) |->
      (hdr.wait_count <= ((hdr.wait_unit == UNIT_LANE) ? loop_i.lane_count :
                          ((hdr.wait_unit == UNIT_BCONV) ? loop_i.bconv_count : loop_i.csr_count))));
  key_wait_reachable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_BCONV && loop_i.step inside {KSW_KNOP, KSW_PNOP}) |->
      (hdr.wait_count <= par_i.events));
  streams_unconditional :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_DMA_KEY || unit_i == UNIT_PRNG) |-> (hdr.wait_unit == UNIT_NONE));

  // counts and prime indices
  digit_below_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_BCONV && bconv_o.op == BOP_DIGIT) |->
      (bconv_o.count != '0 && (bconv_o.first + bconv_o.count) <= bconv_o.level));
  group_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_BCONV && bconv_o.op == BOP_IP && !bconv_o.pair) |->
      (bconv_o.count != '0 && 8'(bconv_o.count) <= bconv_o.window && bconv_o.slot < bconv_o.window &&
       bconv_o.first < (bconv_o.q_count + bconv_o.p_count)));
  pair_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_BCONV && bconv_o.op == BOP_IP && bconv_o.pair) |->
      (bconv_o.count != '0 && (9'(bconv_o.count) << 1) <= 9'(bconv_o.window) && bconv_o.slot < bconv_o.window &&
       bconv_o.first >= t_first && 32'(bconv_o.first) < 32'(t_first) + 32'(par_i.tprimes) &&
       bconv_o.aux_row == bconv_o.aux2_row && !bconv_o.partial));
  extension_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_BCONV && bconv_o.op == BOP_EXT) |->
      (par_i.klss && bconv_o.count != '0 && bconv_o.tgt_count != '0 &&
       (loop_i.step == KSW_DIGIT ?
          ((bconv_o.first + bconv_o.count) <= bconv_o.level && bconv_o.tgt_first == t_first &&
           bconv_o.tgt_count == (RP_PRIME_W + 1)'(par_i.tprimes)) :
          (bconv_o.first == t_first && bconv_o.count == (RP_PRIME_W + 1)'(par_i.tprimes)))));
  lane_prime_in_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    unit_i == UNIT_LANE |->
      (32'(lane_o.prime) < 32'(job_i.q_count) + 32'(job_i.p_count) + (par_i.klss ? 32'(par_i.tprimes) : 0)));
  digit_constants_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    unit_i == UNIT_CSR |->
      (csr_o.op == CSR_DIGIT && csr_o.size != '0 &&
       (par_i.klss ? (loop_i.step == KSW_GCSR ? csr_o.size == (RP_PRIME_W + 1)'(par_i.tprimes) :
                                                csr_o.targets == (RP_PRIME_W + 1)'(par_i.tprimes)) :
                     (csr_o.size + csr_o.targets) == (RP_PRIME_W + 1)'(par_i.limbs))));
  stream_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_DMA_KEY || unit_i == UNIT_PRNG) |->
      (stream_o.digits != '0 && stream_o.group != '0 && stream_o.group <= stream_o.digits &&
       8'(stream_o.group) <= stream_o.window && stream_o.level <= stream_o.key_level));
  exponent_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_i == UNIT_AUTO |-> auto_o.k[0]);
  ring_not_identity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unit_i == UNIT_AUTO && loop_i.step == KSW_RING) |-> (job_i.hrot && auto_o.k != 17'd1));
  hoist_no_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_i.hoist |-> !(unit_i inside {UNIT_DMA_KEY, UNIT_PRNG, UNIT_AUTO}) &&
                    !(unit_i == UNIT_BCONV && bconv_o.op inside {BOP_IP, BOP_EXT_PQ}));
  hrot_no_digit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_i.hrot |-> (unit_i != UNIT_CSR && !(unit_i == UNIT_BCONV && bconv_o.op == BOP_DIGIT)));
`endif

endmodule
