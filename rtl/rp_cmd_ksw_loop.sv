// =============================================================================
// rp_cmd_ksw_loop.sv : loop registers of the key-switching sequencer
// =============================================================================

module rp_cmd_ksw_loop
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions use the reset as a disable
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_cmd_ksw_step_e step_i,
    input  logic             fire_i,
    input  logic             advance_i,  // fired, or an own limb copied before
    input  rp_unit_e         unit_i,
    /* verilator lint_off UNUSEDSIGNAL */  // fields of the job and the program values in part
    input  rp_cmd_job_t      job_i,
    input  rp_cmd_ksw_par_t  par_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_cmd_ksw_loop_t loop_o,
    output logic             loop_last_o,
    output logic             member_last_o,  // last digit of the group
    output logic             copy_last_o,
    output logic             raise_last_o,  // last limb of a raised digit
    output logic             position_last_o,
    output logic             positions_done_o,
    output logic             group_last_o,
    output logic             moddown_here_o,  // the moddown pass follows this BOP_IP
    output logic             own_copied_o,
    output logic [RP_CMD_LEVEL_W-1:0] group_size_o,
    output logic [RP_EVT_W-1:0] key_count_o
);

  localparam int unsigned LW = RP_CMD_LEVEL_W;
  localparam int unsigned EW = RP_EVT_W;
  localparam int unsigned RW = RP_ROW_W;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic [       1:0]         outer_q;  // polynomial p or half h
  logic [    LW-1:0]         inner_q;  // limb
  logic [    RW-1:0]         inner_rows_q;
  logic [    EW-1:0]         lane_count_q;  // events emitted by this command
  logic [    EW-1:0]         bconv_count_q;
  logic [    EW-1:0]         auto_count_q;
  logic [    EW-1:0]         csr_count_q;
  logic [    EW-1:0]         key_count_q;  // limb-digits before this position
  logic [       8:0]         slot_q;

  // digits in command order
  logic [    LW-1:0]         digit_index_q;
  logic [    LW-1:0]         digit_first_q;
  logic [    LW-1:0]         digit_left_q;  // l - first
  logic [    RW-1:0]         digit_src_q;
  logic [RP_ADDR_W-1:0]      table_addr_q;
  logic [    EW-1:0]         digit_done_q;  // bconv count of the BOP_DIGIT two before
  logic                      digit_any_q;
  logic [    EW-1:0]         digit_last_q;  // bconv count of the last BOP_DIGIT
  logic                      digit_seen_q;

  // the group and its digit a
  logic [    LW-1:0]         group_first_q;
  logic [    LW-1:0]         group_size_q;
  logic [    EW-1:0]         group_base_q;
  logic                      group_first_one_q;
  logic                      group_last_q;
  logic [    RW-1:0]         group_src_q;  // R; hrot: digit G g' of r
  logic [    LW-1:0]         member_q;
  logic [    LW-1:0]         member_first_q;
  logic [    RW-1:0]         member_rows_q;  // R + a (l + k) limbs, plus the limb
  logic [    EW-1:0]         member_wait_q;

  // limb position in stream order; hoist: limb in natural order
  logic [    LW-1:0]         position_q;
  logic [    LW-1:0]         limb_q;
  logic [    LW-1:0]         prime_q;
  logic [    RW-1:0]         limb_rows_q;
  logic                      p_limb_q;
  logic                      positions_done_q;

  // ring of two positions, by the parity of the positions so far
  logic                      ring_half_q;
  logic [    RW-1:0]         ring_base_q;
  logic [    RW-1:0]         ring_dst_q;
  logic [       1:0]         ring_used_q;
  logic [       1:0][EW-1:0] ring_reader_q;

  // counts that later waits name
  logic [    EW-1:0]         ip_p_last_q;  // BOP_IP of position k - 1, last group
  logic [    EW-1:0]         ip_q_first_q;  // BOP_IP of position k, last group
  logic [    EW-1:0]         ip_wait_q;  // BOP_IP of Q limb i, last group
  logic [       1:0][EW-1:0] zintt_done_q;
  logic [       1:0][EW-1:0] ext_done_q;

  // ---------------------------------------------------------------------------
  // Loop bounds
  // ---------------------------------------------------------------------------

  logic [LW-1:0] inner_count;
  logic [   1:0] outer_count;
  logic          inner_last;
  logic          loop_last;

  always_comb begin
    inner_count = job_i.level;
    outer_count = 2'd2;
    unique case (step_i)
      KSW_AUTO_NTT, KSW_AUTO: outer_count = job_i.hrot ? job_i.polys - 2'd1 : job_i.polys;
      KSW_INTT: outer_count = 2'd1;
      KSW_ZINTT: inner_count = job_i.p_count;
      KSW_EXT, KSW_GEXT: inner_count = LW'(1);
      KSW_TINTT: inner_count = par_i.tprimes;
      default: ;
    endcase
    inner_last = (inner_q + LW'(1)) == inner_count;
    loop_last  = inner_last && ((outer_q + 2'd1) == outer_count);
  end

  // values of the limb position after this one
  logic          position_last;
  logic [LW-1:0] next_limb;
  logic [LW-1:0] next_prime;
  logic [RW-1:0] next_limb_rows;
  logic          next_p_limb;

  always_comb begin
    position_last = (position_q + LW'(1)) == par_i.limbs;
    if ((position_q + LW'(1)) == job_i.p_count) begin
      next_limb      = '0;
      next_prime     = '0;
      next_limb_rows = '0;
      next_p_limb    = 1'b0;
    end else begin
      next_limb      = limb_q + LW'(1);
      next_prime     = prime_q + LW'(1);
      next_limb_rows = limb_rows_q + par_i.limb_rows;
      next_p_limb    = p_limb_q;
    end
  end

  // group size and the own limbs of a digit
  logic [LW-1:0] digits_left;
  logic [LW-1:0] next_group_size;
  logic          member_in_digit;
  logic          member_last;
  logic [LW-1:0] digit_size;
  logic          digit_final;
  logic [   8:0] slot_sum;
  logic [   8:0] pair_sum;  // decomposed key: both halves in a window of 2 w
  logic [   8:0] pair_window;
  logic          raise_last;
  logic [RW-1:0] next_ring_base;

  assign digits_left = par_i.digits - digit_index_q;
  assign next_group_size = (digits_left < par_i.group) ? digits_left : par_i.group;
  assign digit_size = (digit_left_q < par_i.alpha) ? digit_left_q : par_i.alpha;
  assign digit_final = (digit_index_q + LW'(1)) == par_i.digits;
  assign member_in_digit = !p_limb_q && (limb_q >= member_first_q) &&
                           ({1'b0, limb_q} < ({1'b0, member_first_q} + {1'b0, par_i.alpha}));
  assign member_last = (member_q + LW'(1)) == group_size_q;
  assign slot_sum = slot_q + 9'(group_size_q);
  assign pair_sum = slot_q + (9'(group_size_q) << 1);
  assign pair_window = 9'(job_i.window) << 1;
  assign raise_last = p_limb_q && (limb_q + LW'(1)) == par_i.limbs;
  assign next_ring_base = ring_half_q ? par_i.row_r : par_i.row_r + par_i.ring_rows;
  assign own_copied_o = (step_i inside {KSW_LIMB, KSW_RAISE}) && member_in_digit && par_i.eval_flow;

  // copies of the own limbs of the group's digits, evaluation input
  logic [LW-1:0] copy_member_q;
  logic [LW-1:0] copy_first_q;  // first prime of the member digit
  logic [LW-1:0] copy_index_q;  // limb of x
  logic [RW-1:0] copy_src_q;
  logic [RW-1:0] copy_dst_q;
  logic [RW-1:0] copy_base_q;  // R + a (l + k) limbs
  logic [EW-1:0] copy_wait_q;
  logic [LW-1:0] copy_left;
  logic [LW-1:0] copy_size;
  logic          copy_member_last;

  assign copy_left        = job_i.level - copy_first_q;
  assign copy_size        = (copy_left < par_i.alpha) ? copy_left : par_i.alpha;
  assign copy_member_last = (copy_index_q + LW'(1)) == (copy_first_q + copy_size);

  // ---------------------------------------------------------------------------
  // Updates
  // ---------------------------------------------------------------------------

  // Wait of the fused step and of the inverse transforms of the accumulators:
  // the BOP_IP of Q limb i. Positions k + i are three bconv micro-operations
  // apart, five across the moddown pass that follows position k + e.
  logic [EW-1:0] ip_wait_next;

  assign ip_wait_next = inner_last ? ip_q_first_q :
                        ip_wait_q + ((inner_q == LW'(par_i.moddown_late)) ? EW'(5) : EW'(3));

  always_ff @(posedge clk_i) begin
    // counts of the command; the first digit and the first ring half
    if (step_i == KSW_SETUP) begin
      lane_count_q      <= '0;
      bconv_count_q     <= '0;
      auto_count_q      <= '0;
      csr_count_q       <= '0;
      key_count_q       <= '0;
      slot_q            <= '0;
      outer_q           <= '0;
      inner_q           <= '0;
      inner_rows_q      <= '0;
      digit_index_q     <= '0;
      digit_first_q     <= '0;
      digit_any_q       <= 1'b0;
      digit_seen_q      <= 1'b0;
      group_first_one_q <= 1'b1;
      digit_left_q      <= job_i.level;
      digit_src_q       <= par_i.eval_flow ? par_i.row_x : par_i.row_last;
      table_addr_q      <= par_i.table_addr;
      group_src_q       <= job_i.hrot ? job_i.origin[OPD_C] : par_i.row_r;
      ring_half_q       <= 1'b0;
      ring_base_q       <= par_i.row_r;
      ring_dst_q        <= par_i.row_r;
      ring_used_q       <= '0;
    end else if (fire_i) begin
      if (unit_i == UNIT_LANE) lane_count_q <= lane_count_q + EW'(1);
      if (unit_i == UNIT_BCONV) bconv_count_q <= bconv_count_q + EW'(1);
      if (unit_i == UNIT_AUTO) auto_count_q <= auto_count_q + EW'(1);
      if (unit_i == UNIT_CSR) csr_count_q <= csr_count_q + EW'(1);
    end

    // the (outer, inner) loops; the transform into X does not advance it
    if (fire_i && step_i inside {KSW_AUTO, KSW_INTT, KSW_ZINTT, KSW_EXT, KSW_FIX, KSW_FUSED, KSW_OUT,
                                 KSW_TINTT, KSW_GEXT, KSW_ENTT}) begin
      if (!inner_last) begin
        inner_q      <= inner_q + LW'(1);
        inner_rows_q <= inner_rows_q + par_i.limb_rows;
      end else begin
        inner_q      <= '0;
        inner_rows_q <= '0;
        outer_q      <= loop_last ? 2'd0 : outer_q + 2'd1;
      end
    end

    unique case (step_i)
      KSW_GROUP: begin
        copy_member_q <= '0;
        copy_first_q  <= digit_first_q;
        copy_index_q  <= digit_first_q;
        copy_src_q    <= par_i.row_last + (digit_src_q - par_i.row_x);
        copy_dst_q    <= par_i.row_r + (digit_src_q - par_i.row_x);
        copy_base_q   <= par_i.row_r;
        copy_wait_q   <= bconv_count_q + EW'(2);
        group_first_q <= digit_first_q;
        group_size_q  <= next_group_size;
        group_last_q  <= digits_left <= par_i.group;
        group_base_q  <= bconv_count_q;
        member_q      <= '0;
        member_rows_q <= par_i.row_r;
        // hrot takes its digits from r: the first position starts here
        if (job_i.hrot) begin
          digit_index_q    <= digit_index_q + next_group_size;
          position_q       <= '0;
          limb_q           <= job_i.level;
          prime_q          <= job_i.q_count;
          limb_rows_q      <= par_i.level_rows;
          p_limb_q         <= 1'b1;
          positions_done_q <= 1'b0;
          member_rows_q    <= group_src_q + par_i.level_rows;
        end
      end

      KSW_DIGIT: begin
        if (fire_i) begin
          digit_index_q <= digit_index_q + LW'(1);
          digit_first_q <= digit_first_q + par_i.alpha;
          digit_left_q  <= digit_left_q - digit_size;
          digit_src_q   <= digit_src_q + par_i.alpha_rows;
          table_addr_q  <= table_addr_q + RP_ADDR_W'(par_i.table_stride);
          digit_done_q  <= digit_last_q;
          digit_any_q   <= digit_seen_q;
          digit_last_q  <= bconv_count_q + EW'(1);
          digit_seen_q  <= 1'b1;
          if (member_last) begin
            member_q       <= '0;
            member_first_q <= group_first_q;
            member_wait_q  <= group_base_q + EW'(2);
            if (job_i.hoist) begin
              // hoist: limb 0 of digit 0
              limb_q        <= '0;
              prime_q       <= '0;
              limb_rows_q   <= '0;
              p_limb_q      <= 1'b0;
              member_rows_q <= par_i.row_r;
            end else begin
              // first position: P prime 0, natural limb l
              position_q       <= '0;
              limb_q           <= job_i.level;
              prime_q          <= job_i.q_count;
              limb_rows_q      <= par_i.level_rows;
              p_limb_q         <= 1'b1;
              positions_done_q <= 1'b0;
              member_rows_q    <= par_i.row_r + par_i.level_rows;
            end
          end else begin
            member_q      <= member_q + LW'(1);
            member_rows_q <= member_rows_q + par_i.raised_rows;
          end
        end
      end

      KSW_LIMB: begin
        if (advance_i) begin
          member_q       <= member_q + LW'(1);
          member_first_q <= member_first_q + par_i.alpha;
          member_rows_q  <= member_rows_q + par_i.raised_rows;
          member_wait_q  <= member_wait_q + EW'(2);
        end
      end

      // Digit j lies at r + j (l + k) limbs, so the next limb of r is one
      // limb further whether the limb ends its digit or not.
      KSW_RAISE: begin
        if (advance_i) begin
          member_rows_q <= member_rows_q + par_i.limb_rows;
          if (raise_last) begin
            member_q       <= member_q + LW'(1);
            member_first_q <= member_first_q + par_i.alpha;
            member_wait_q  <= member_wait_q + EW'(2);
            limb_q         <= '0;
            prime_q        <= '0;
            limb_rows_q    <= '0;
            p_limb_q       <= 1'b0;
          end else if ((limb_q + LW'(1)) == job_i.level) begin
            limb_q      <= job_i.level;
            prime_q     <= job_i.q_count;
            limb_rows_q <= limb_rows_q + par_i.limb_rows;
            p_limb_q    <= 1'b1;
          end else begin
            limb_q      <= limb_q + LW'(1);
            prime_q     <= prime_q + LW'(1);
            limb_rows_q <= limb_rows_q + par_i.limb_rows;
          end
        end
      end

      KSW_RING: begin
        if (fire_i) begin
          member_q      <= member_q + LW'(1);
          member_rows_q <= member_rows_q + par_i.raised_rows;
          ring_dst_q    <= ring_dst_q + par_i.limb_rows;
        end
      end

      KSW_IP: begin
        if (fire_i) begin
          key_count_q <= key_count_q + EW'(group_size_q);
          slot_q      <= (slot_sum >= 9'(job_i.window)) ? slot_sum - 9'(job_i.window) : slot_sum;
          if (group_last_q && (position_q + LW'(1)) == job_i.p_count) begin
            ip_p_last_q <= bconv_count_q + EW'(1);
          end
          if (group_last_q && position_q == job_i.p_count) begin
            ip_q_first_q <= bconv_count_q + EW'(1);
          end
          position_q       <= position_q + LW'(1);
          limb_q           <= next_limb;
          prime_q          <= next_prime;
          limb_rows_q      <= next_limb_rows;
          p_limb_q         <= next_p_limb;
          positions_done_q <= position_last;
          member_q         <= '0;
          member_first_q   <= group_first_q;
          member_rows_q    <= group_src_q + next_limb_rows;
          member_wait_q    <= group_base_q + EW'(2);
          if (position_last) begin
            group_first_one_q <= 1'b0;
            if (job_i.hrot) group_src_q <= group_src_q + par_i.group_rows;
          end
          ring_reader_q[ring_half_q] <= bconv_count_q + EW'(1);
          ring_used_q[ring_half_q]   <= 1'b1;
          ring_half_q                <= !ring_half_q;
          ring_base_q                <= next_ring_base;
          ring_dst_q                 <= next_ring_base;
        end
      end

      // decomposed key: 2 d limb-digits per position, and the slot of a group
      // block's constants is free again after its second extension
      KSW_PAIR: begin
        if (fire_i) begin
          key_count_q <= key_count_q + (EW'(group_size_q) << 1);
          slot_q      <= (pair_sum >= pair_window) ? pair_sum - pair_window : pair_sum;
        end
      end

      KSW_GEXT: begin
        if (fire_i && outer_q[0]) begin
          digit_done_q <= digit_last_q;
          digit_any_q  <= digit_seen_q;
          digit_last_q <= bconv_count_q + EW'(1);
          digit_seen_q <= 1'b1;
        end
      end

      KSW_COPY: begin
        if (fire_i) begin
          if (!copy_member_last) begin
            copy_index_q <= copy_index_q + LW'(1);
            copy_src_q   <= copy_src_q + par_i.limb_rows;
            copy_dst_q   <= copy_dst_q + par_i.limb_rows;
          end else begin
            copy_member_q <= copy_member_q + LW'(1);
            copy_first_q  <= copy_first_q + par_i.alpha;
            copy_index_q  <= copy_first_q + par_i.alpha;
            copy_src_q    <= copy_src_q + par_i.limb_rows;
            copy_dst_q    <= copy_base_q + par_i.raised_rows + copy_src_q + par_i.limb_rows - par_i.row_last;
            copy_base_q   <= copy_base_q + par_i.raised_rows;
            copy_wait_q   <= copy_wait_q + EW'(2);
          end
        end
      end

      KSW_ZINTT: begin
        if (fire_i && inner_last) zintt_done_q[outer_q[0]] <= lane_count_q + EW'(1);
      end

      KSW_EXT: begin
        if (fire_i) ext_done_q[outer_q[0]] <= bconv_count_q + EW'(1);
        ip_wait_q <= ip_q_first_q;
      end

      KSW_FIX, KSW_FUSED: begin
        if (fire_i) begin
          ip_wait_q <= ip_wait_next;
        end
      end

      default: ;
    endcase

    // the group that ends with its last position enters the fix-up with
    // the wait of Q limb 0
    if (step_i == KSW_IP && fire_i && position_last) begin
      ip_wait_q <= (group_last_q && position_q == job_i.p_count) ? bconv_count_q + EW'(1) :
                   ip_q_first_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    loop_o                 = '0;
    loop_o.step            = step_i;
    loop_o.outer           = outer_q;
    loop_o.inner           = inner_q;
    loop_o.inner_rows      = inner_rows_q;
    loop_o.lane_count      = lane_count_q;
    loop_o.bconv_count     = bconv_count_q;
    loop_o.auto_count      = auto_count_q;
    loop_o.csr_count       = csr_count_q;
    loop_o.key_count       = key_count_q;
    loop_o.key_next        = key_count_q + (par_i.klss ? EW'(group_size_q) << 1 : EW'(group_size_q));
    loop_o.slot            = slot_q[7:0];
    loop_o.digit_first     = digit_first_q;
    loop_o.digit_size      = digit_size;
    loop_o.digit_final     = digit_final;
    loop_o.digit_src       = digit_src_q;
    loop_o.table_addr      = table_addr_q;
    loop_o.digit_done      = digit_done_q;
    loop_o.digit_any       = digit_any_q;
    loop_o.digit_slot      = digit_index_q[0];
    loop_o.group_size      = group_size_q;
    loop_o.group_first     = group_first_one_q;
    loop_o.member_rows     = member_rows_q;
    loop_o.member_wait     = member_wait_q;
    loop_o.member_in_digit = member_in_digit;
    loop_o.copy_prime      = copy_index_q;
    loop_o.copy_src        = copy_src_q;
    loop_o.copy_dst        = copy_dst_q;
    loop_o.copy_wait       = copy_wait_q;
    loop_o.prime           = prime_q;
    loop_o.limb_rows       = limb_rows_q;
    loop_o.ring_dst        = ring_dst_q;
    loop_o.ring_reused     = ring_used_q[ring_half_q];
    loop_o.ring_reader     = ring_reader_q[ring_half_q];
    loop_o.ip_src          = par_i.ring ? ring_base_q : group_src_q + limb_rows_q;
    loop_o.ip_step         = par_i.ring ? par_i.limb_rows : par_i.raised_rows;
    loop_o.ip_p_last       = ip_p_last_q;
    loop_o.ip_wait         = ip_wait_q;
    loop_o.zintt_done      = zintt_done_q;
    loop_o.ext_done        = ext_done_q;
  end

  assign loop_last_o      = loop_last;
  assign member_last_o    = member_last;
  assign copy_last_o      = copy_member_last && ((copy_member_q + LW'(1)) == group_size_q);
  assign raise_last_o     = raise_last;
  assign position_last_o  = position_last;
  assign positions_done_o = positions_done_q;
  assign group_last_o     = group_last_q;
  assign moddown_here_o   = group_last_q && position_q == (job_i.p_count + LW'(par_i.moddown_late));
  assign group_size_o     = group_size_q;
  assign key_count_o      = key_count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The last two BOP_IP counts, kept apart from the ring registers: a ring
  // half is written again only after the BOP_IP two positions back.
  logic [EW-1:0] ip_last_q;
  logic [EW-1:0] ip_before_q;
  logic [   1:0] ip_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ip_seen_q <= '0;
    end else if (step_i == KSW_SETUP) begin
      ip_seen_q <= '0;
    end else if (fire_i && step_i == KSW_IP) begin
      ip_last_q   <= bconv_count_q + EW'(1);
      ip_before_q <= ip_last_q;
      if (ip_seen_q != 2'd2) ip_seen_q <= ip_seen_q + 2'd1;
    end
  end

  ring_after_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i == KSW_RING) |->
      ((ip_seen_q == 2'd2) ? (ring_used_q[ring_half_q] && ring_reader_q[ring_half_q] == ip_before_q) :
                             !ring_used_q[ring_half_q]));
  ring_slot_in_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i == KSW_RING) |->
      (member_q < group_size_q && 8'(group_size_q) <= job_i.group &&
       ring_dst_q == ring_base_q + RW'(member_q) * par_i.limb_rows &&
       ring_base_q == par_i.row_r + (ring_half_q ? par_i.ring_rows : '0)));
  ring_only_hrot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i == KSW_RING) |-> (job_i.hrot && par_i.ring));
  raise_only_hoist :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i == KSW_RAISE) |-> (job_i.hoist && member_q < group_size_q &&
                               member_rows_q == par_i.row_r + RW'(member_q) * par_i.raised_rows + limb_rows_q));
  pair_only_klss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i inside {KSW_PAIR, KSW_RNTT, KSW_TINTT, KSW_GCSR, KSW_GNOP, KSW_GEXT, KSW_ENTT}) |->
      (par_i.klss && !job_i.hoist && !job_i.hrot));
  pair_slot_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i == KSW_PAIR) |-> (slot_q < pair_window && (9'(group_size_q) << 1) <= pair_window &&
                              group_size_q == par_i.digits));
  hrot_digits_from_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_i.hrot && step_i == KSW_IP) |->
      (digit_index_q <= par_i.digits && group_size_q != '0 &&
       group_src_q + RW'(group_size_q) * par_i.raised_rows <=
         job_i.origin[OPD_C] + RW'(par_i.digits) * par_i.raised_rows));
`endif

endmodule
