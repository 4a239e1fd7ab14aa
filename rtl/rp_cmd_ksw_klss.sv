// =============================================================================
// rp_cmd_ksw_klss.sv : key groups and sums of a decomposed key
// =============================================================================

module rp_cmd_ksw_klss
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input  logic              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions use the reset as a disable
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_cmd_ksw_step_e  step_i,
    input  logic              fire_i,
    /* verilator lint_off UNUSEDSIGNAL */  // fields of the job, the program values and the loops in part
    input  rp_cmd_job_t       job_i,
    input  rp_cmd_ksw_par_t   par_i,
    input  rp_cmd_ksw_loop_t  loop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_cmd_klss_loop_t klss_o,
    output logic              rntt_last_o,       // last digit of the position's transforms
    output logic              t_last_o,          // last T limb of the key group
    output logic              group_zero_o,      // a position of the first key group
    output logic              positions_done_o,  // every key group has had its positions
    output logic              block_last_p_o,    // the block of the last P group
    output logic              block_final_o      // the block of the last key group
);

  localparam int unsigned LW = RP_CMD_LEVEL_W;
  localparam int unsigned EW = RP_EVT_W;
  localparam int unsigned RW = RP_ROW_W;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  // digits and the transforms of R in the first key group
  logic [     RW-1:0]         digit_dst_q;
  logic [     LW-1:0]         rntt_member_q;
  logic [     RW-1:0]         rntt_rows_q;
  logic [     EW-1:0]         rntt_wait_q;

  // positions: key group i, P groups first, then T limb t
  logic [     LW-1:0]         group_q;
  logic [     LW-1:0]         t_q;
  logic [     RW-1:0]         t_rows_q;
  logic [     RW-1:0]         at_rows_q;
  logic                       positions_done_q;
  logic [        1:0][EW-1:0] ip_end_q;  // last BOP_IP of a group, by group parity
  logic [        1:0][EW-1:0] ext_end_q;  // BOP_EXT h = 1 of a group, by group parity

  // conversion block of key group b
  logic [     LW-1:0]         block_q;
  logic [     LW-1:0]         block_first_q;
  logic [     RW-1:0]         block_e_rows_q;
  logic [RP_ADDR_W-1:0]       block_addr_q;
  logic [     RW-1:0]         block_at_q;
  logic [        1:0][EW-1:0] block_ext_q;

  // sums: the BOP_EXT of the Q group of each limb
  logic [     EW-1:0]         q_first_ext_q;  // h = 0 of Q group 0
  logic [     EW-1:0]         q_last_ext_q;  // h = 0 of the last key group
  logic [     EW-1:0]         sum_wait_q;
  logic [     LW-1:0]         sum_member_q;
  logic [     LW-1:0]         sum_group_q;

  // ---------------------------------------------------------------------------
  // Block values
  // ---------------------------------------------------------------------------

  logic                       block_p;
  logic                       block_last_p;
  logic                       block_final;
  logic [     LW-1:0]         block_targets;
  logic [RP_TBL_IDX_W-1:0]    block_words;
  logic                       t_last;
  logic                       sum_limb_last;

  assign block_p       = block_q < par_i.p_groups;
  assign block_last_p  = (block_q + LW'(1)) == par_i.p_groups;
  assign block_final   = (block_q + LW'(1)) == par_i.groups;
  assign block_targets = block_last_p ? par_i.last_p : ((block_final && !block_p) ? par_i.last_q : par_i.beta);
  assign block_words   = block_last_p ? par_i.group_words_p :
                         ((block_final && !block_p) ? par_i.group_words_q : par_i.group_words);
  assign t_last        = (t_q + LW'(1)) == par_i.tprimes;
  assign sum_limb_last = (loop_i.inner + LW'(1)) == job_i.level;

  // ---------------------------------------------------------------------------
  // Updates
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (step_i == KSW_SETUP) begin
      digit_dst_q      <= par_i.row_r;
      rntt_member_q    <= '0;
      rntt_rows_q      <= par_i.row_r;
      rntt_wait_q      <= EW'(2);
      group_q          <= '0;
      t_q              <= '0;
      t_rows_q         <= '0;
      at_rows_q        <= par_i.row_a;
      positions_done_q <= 1'b0;
      block_q          <= '0;
      block_first_q    <= job_i.q_count;
      block_e_rows_q   <= par_i.level_rows;
      block_addr_q     <= par_i.group_table;
      block_at_q       <= par_i.row_a;
    end

    unique case (step_i)
      KSW_DIGIT: begin
        if (fire_i) digit_dst_q <= digit_dst_q + par_i.t_rows;
      end

      // digit a of the first group's limb t waits for its BOP_EXT, the
      // (2 a + 2)-th conversion of the command
      KSW_RNTT: begin
        if (fire_i) begin
          rntt_member_q <= rntt_member_q + LW'(1);
          rntt_rows_q   <= rntt_rows_q + par_i.t_rows;
          rntt_wait_q   <= rntt_wait_q + EW'(2);
        end
      end

      KSW_PAIR: begin
        if (fire_i) begin
          rntt_member_q <= '0;
          rntt_wait_q   <= EW'(2);
          if (!t_last) begin
            t_q         <= t_q + LW'(1);
            t_rows_q    <= t_rows_q + par_i.limb_rows;
            rntt_rows_q <= par_i.row_r + t_rows_q + par_i.limb_rows;
          end else begin
            ip_end_q[group_q[0]] <= loop_i.bconv_count + EW'(1);
            group_q              <= group_q + LW'(1);
            t_q                  <= '0;
            t_rows_q             <= '0;
            rntt_rows_q          <= par_i.row_r;
            at_rows_q            <= group_q[0] ? par_i.row_a : par_i.row_a + (par_i.t_rows << 1);
            positions_done_q     <= (group_q + LW'(1)) == par_i.groups;
          end
        end
      end

      KSW_GEXT: begin
        if (fire_i) begin
          block_ext_q[loop_i.outer[0]] <= loop_i.bconv_count + EW'(1);
          if (!loop_i.outer[0]) begin
            if (block_q == par_i.p_groups) q_first_ext_q <= loop_i.bconv_count + EW'(1);
            if (block_final) q_last_ext_q <= loop_i.bconv_count + EW'(1);
          end else begin
            ext_end_q[block_q[0]] <= loop_i.bconv_count + EW'(1);
            block_q               <= block_q + LW'(1);
            block_first_q         <= block_last_p ? '0 : block_first_q + par_i.beta;
            block_e_rows_q        <= block_last_p ? '0 : block_e_rows_q + par_i.beta_rows;
            block_addr_q          <= block_addr_q + RP_ADDR_W'(par_i.group_stride);
            block_at_q            <= block_q[0] ? par_i.row_a : par_i.row_a + (par_i.t_rows << 1);
          end
        end
      end

      default: ;
    endcase

    // The Q groups' blocks lie 2 r' + 3 conversions apart, except the last,
    // which follows the block before it at once.
    if (step_i inside {KSW_ENTT, KSW_FUSED}) begin
      if (fire_i) begin
        if (sum_limb_last) begin
          sum_wait_q   <= q_first_ext_q;
          sum_member_q <= '0;
          sum_group_q  <= '0;
        end else if ((sum_member_q + LW'(1)) == par_i.beta) begin
          sum_wait_q   <= ((sum_group_q + LW'(2)) == (par_i.groups - par_i.p_groups)) ? q_last_ext_q :
                          sum_wait_q + par_i.block_gap;
          sum_member_q <= '0;
          sum_group_q  <= sum_group_q + LW'(1);
        end else begin
          sum_member_q <= sum_member_q + LW'(1);
        end
      end
    end else begin
      sum_wait_q   <= q_first_ext_q;
      sum_member_q <= '0;
      sum_group_q  <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    klss_o               = '0;
    klss_o.digit_dst     = digit_dst_q;
    klss_o.rntt_rows     = rntt_rows_q;
    klss_o.rntt_wait     = rntt_wait_q;
    klss_o.t             = t_q;
    klss_o.t_rows        = t_rows_q;
    klss_o.at_rows       = at_rows_q;
    klss_o.ip_wait_unit  = UNIT_NONE;
    klss_o.ip_wait_count = '0;
    if (group_q == '0) begin
      klss_o.ip_wait_unit  = UNIT_LANE;
      klss_o.ip_wait_count = loop_i.lane_count;
    end else if (group_q >= LW'(2) && t_q == '0) begin
      klss_o.ip_wait_unit  = UNIT_BCONV;
      klss_o.ip_wait_count = ext_end_q[group_q[0]];
    end
    klss_o.block_at      = block_at_q;
    klss_o.block_ip      = ip_end_q[block_q[0]];
    klss_o.block_first   = block_first_q;
    klss_o.block_targets = block_targets;
    klss_o.block_e_rows  = block_e_rows_q;
    klss_o.block_addr    = block_addr_q;
    klss_o.block_words   = block_words;
    klss_o.block_slot    = par_i.digits[0] ^ block_q[0];
    klss_o.block_ext     = block_ext_q;
    klss_o.sum_wait      = sum_wait_q;
  end

  assign rntt_last_o      = (rntt_member_q + LW'(1)) == par_i.digits;
  assign t_last_o         = t_last;
  assign group_zero_o     = group_q == '0;
  assign positions_done_o = positions_done_q;
  assign block_last_p_o   = block_last_p;
  assign block_final_o    = block_final;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The counts that the waits name, kept per key group apart from the
  // registers above.
  localparam int unsigned GROUPS_MAX = 128;
  localparam int unsigned GROUP_W = $clog2(GROUPS_MAX);

  logic [GROUPS_MAX-1:0][EW-1:0] ref_ip_end_q;
  logic [GROUPS_MAX-1:0][EW-1:0] ref_ext0_q;
  logic [GROUPS_MAX-1:0][EW-1:0] ref_ext1_q;
  logic [GROUPS_MAX-1:0]         ref_ext1_seen_q;
  logic [    RP_CMD_LEVEL_W-1:0] ref_digits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_ext1_seen_q <= '0;
      ref_digits_q    <= '0;
    end else if (step_i == KSW_SETUP) begin
      ref_ext1_seen_q <= '0;
      ref_digits_q    <= '0;
    end else if (fire_i) begin
      if (step_i == KSW_DIGIT) ref_digits_q <= ref_digits_q + LW'(1);
      if (step_i == KSW_PAIR && t_last) ref_ip_end_q[GROUP_W'(group_q)] <= loop_i.bconv_count + EW'(1);
      if (step_i == KSW_GEXT && !loop_i.outer[0]) ref_ext0_q[GROUP_W'(block_q)] <= loop_i.bconv_count + EW'(1);
      if (step_i == KSW_GEXT && loop_i.outer[0]) begin
        ref_ext1_q[GROUP_W'(block_q)]      <= loop_i.bconv_count + EW'(1);
        ref_ext1_seen_q[GROUP_W'(block_q)] <= 1'b1;
      end
    end
  end

  // digit a's conversion is the (2 a + 2)-th, after its NOP
  digit_conversions_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i == KSW_DIGIT && par_i.klss) |-> (loop_i.bconv_count == EW'(2) * EW'(ref_digits_q) + EW'(1)));
  rntt_after_digit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i == KSW_RNTT) |->
      (group_q == '0 && rntt_member_q < par_i.digits && ref_digits_q == par_i.digits &&
       rntt_wait_q == EW'(2) * EW'(rntt_member_q) + EW'(2) &&
       rntt_rows_q == par_i.row_r + RW'(rntt_member_q) * par_i.t_rows + t_rows_q));
  // AT buffer i mod 2 is written again only after group i - 2 has been extended
  at_buffer_reused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i == KSW_PAIR && group_q >= LW'(2) && t_q == '0) |->
      (ref_ext1_seen_q[GROUP_W'(group_q - LW'(2))] && klss_o.ip_wait_unit == UNIT_BCONV &&
       klss_o.ip_wait_count == ref_ext1_q[GROUP_W'(group_q - LW'(2))]));
  at_buffer_of_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i == KSW_PAIR) |->
      (group_q < par_i.groups && t_q < par_i.tprimes &&
       at_rows_q == par_i.row_a + (group_q[0] ? (par_i.t_rows << 1) : '0)));
  block_after_next_positions :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i inside {KSW_TINTT, KSW_GCSR, KSW_GNOP, KSW_GEXT}) |->
      (block_q < par_i.groups && (group_q > block_q + LW'(1) || positions_done_q) &&
       klss_o.block_ip == ref_ip_end_q[GROUP_W'(block_q)] &&
       block_at_q == par_i.row_a + (block_q[0] ? (par_i.t_rows << 1) : '0)));
  block_targets_in_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i inside {KSW_GCSR, KSW_GEXT}) |->
      (block_targets != '0 && block_targets <= par_i.beta &&
       (block_p ? (block_first_q >= job_i.q_count &&
                   32'(block_first_q) + 32'(block_targets) <= 32'(job_i.q_count) + 32'(job_i.p_count)) :
                  32'(block_first_q) + 32'(block_targets) <= 32'(job_i.level))));
  sums_of_q_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i inside {KSW_ENTT, KSW_FUSED} && par_i.beta != '0) |->
      (sum_wait_q == ref_ext0_q[GROUP_W'(par_i.p_groups + loop_i.inner / par_i.beta)] &&
       ref_ext1_seen_q[GROUP_W'(par_i.p_groups + loop_i.inner / par_i.beta)]));
  every_block_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i == KSW_ENTT || (step_i == KSW_FUSED && par_i.klss)) |->
      (positions_done_q && block_q == par_i.groups));
`endif

endmodule
