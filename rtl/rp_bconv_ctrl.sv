// =============================================================================
// rp_bconv_ctrl.sv : conversion array control around the columns
// =============================================================================

module rp_bconv_ctrl #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type spad_req_t = logic,
    parameter type spad_rsp_t = logic,
    localparam int unsigned WIDTH = CFG.word_bits,
    localparam int unsigned HALF = CFG.lanes * WIDTH,
    localparam int unsigned ROW_W = CFG.banks * rp_pkg::RP_BANK_BITS,
    localparam int unsigned F_LAST = rp_bconv_ctl_pkg::f_v_write(WIDTH),
    localparam int unsigned S_LAST = rp_bconv_ctl_pkg::s_out(WIDTH)
) (
    input  logic                                          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                          pass_valid_i,
    input  rp_bconv_pkg::rp_bconv_pass_t                  pass_i,
    output logic                                          pass_ready_o,
    output rp_bconv_pkg::rp_bconv_const_req_t             src_const_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // W32 uses the low half of each word
    input  rp_bconv_pkg::rp_bconv_src_const_t             src_const_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_bconv_pkg::rp_bconv_const_req_t             dst_const_req_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rp_bconv_pkg::rp_bconv_dst_const_t             dst_const_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_bconv_pkg::rp_bconv_const_req_t             mac_const_req_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                              [     63:0] mac_const_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output spad_req_t                                     spad_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // rctx is implied by the order of reads
    input  spad_rsp_t                                     spad_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_pkg::rp_done_t                              done_o,
    output rp_pkg::rp_err_t                               err_o,
    output logic                                          busy_o,
    output rp_bconv_ctl_pkg::rp_bconv_front_t [ F_LAST:0] front_o,
    output rp_bconv_ctl_pkg::rp_bconv_back_t  [ S_LAST:0] back_o,
    output logic                              [ROW_W-1:0] row_data_o,
    input  logic                              [ HALF-1:0] y_wdata_i,
    output logic                              [ HALF-1:0] y_rdata_o,
    output logic                              [ HALF-1:0] key_rdata_o,
    output logic                              [WIDTH-1:0] const_o,
    output logic                              [WIDTH-1:0] const_neg_o,
    output logic                              [WIDTH-1:0] const_side_o,
    output logic                              [WIDTH-1:0] const_extra_o,
    input  logic                              [ HALF-1:0] results_i
);

  import rp_pkg::*;
  import rp_bconv_pkg::*;
  import rp_bconv_ctl_pkg::*;

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned AW = rp_bank_aw(CFG);
  localparam int unsigned LIMBS = CFG.limbs_max;
  localparam int unsigned LOG_LIMBS = rp_clog2(LIMBS);
  localparam int unsigned Y_ROWS = 2 * BUFFERS * LIMBS;
  localparam int unsigned KEYS = 2 * rp_group_max(CFG);
  localparam int unsigned LOG_KEYS = rp_clog2(KEYS);
  localparam int unsigned KEY_ROWS = 2 * BUFFERS * KEYS;

  // result rows cover the back-end latency at one target every two cycles
  localparam int unsigned RESULT_ROWS = 16;
  localparam int unsigned RESULT_W = 4;

  typedef logic [RP_ROW_W-1:0] row_t;
  typedef logic [RP_BCONV_IDX_W-1:0] index_t;

  typedef rp_bconv_block_t block_t;
  typedef rp_bconv_meta_t slot_meta_t;
  typedef rp_bconv_read_t read_info_t;

  // The front may claim a buffer while the terms of its previous block have
  // at most this many cycles left: its first write comes later than the
  // last read of the terms.
  localparam int unsigned CLAIM_AHEAD = 10;

  // y buffer read data is registered once on its way to the operand stage
  if (S_OPERAND != 2) begin : g_const_lat_check
    $error("rp_bconv_ctrl: the y buffer read expects constants two cycles after the request");
  end

  // ---------------------------------------------------------------------------
  // Pass intake and read issue
  // ---------------------------------------------------------------------------

  logic                           front_valid;
  logic            [         2:0] in_flight;
  logic                           read_candidate;
  /* verilator lint_off UNUSEDSIGNAL */  // rows past the bank depth do not exist
  row_t                           read_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [RP_CTX_W-1:0] read_ctx;
  read_info_t                     read_info;
  logic                           choose_read;
  logic                           read_granted;
  read_info_t                     req_info_q;
  block_t          [         3:0] block_q;
  logic            [         2:0] back_block;
  logic                           claim_window;
  logic            [         3:0] full;
  rp_bconv_front_t [    F_LAST:0] front;
  logic            [   ROW_W-1:0] row_data;

  rp_bconv_front #(
      .CFG       (CFG),
      .spad_rsp_t(spad_rsp_t)
  ) u_front (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pass_valid_i    (pass_valid_i),
      .pass_i          (pass_i),
      .pass_ready_o    (pass_ready_o),
      .back_block_i    (back_block),
      .claim_window_i  (claim_window),
      .valid_o         (front_valid),
      .in_flight_o     (in_flight),
      .read_candidate_o(read_candidate),
      .read_row_o      (read_row),
      .read_ctx_o      (read_ctx),
      .read_info_o     (read_info),
      .choose_read_i   (choose_read),
      .read_granted_i  (read_granted),
      .req_info_i      (req_info_q),
      .block_o         (block_q),
      .src_const_req_o (src_const_req_o),
      .src_const_i     (src_const_i),
      .spad_rsp_i      (spad_rsp_i),
      .err_o           (err_o),
      .row_data_o      (row_data),
      .front_o         (front)
  );

  // ---------------------------------------------------------------------------
  // Scratchpad request
  // ---------------------------------------------------------------------------

  // Result writes go first. A read is never chosen in the cycle another read
  // is granted, so read data returns at most every other cycle and each
  // column takes both of its coefficients through one multiplier.
  logic                                  req_write_q;
  logic       [            RP_CTX_W-1:0] req_ctx_q;
  logic                                  req_last_q;
  logic                                  granted;
  logic                                  write_candidate;
  logic                                  choose_write;
  logic       [              RESULT_W:0] result_used_q;
  logic       [              RESULT_W:0] result_ready_q;
  logic       [            RESULT_W-1:0] result_read_q;
  slot_meta_t                            slot_meta_q     [RESULT_ROWS];
  logic       [BANKS*RP_BANK_BITS/2-1:0] result_low;
  logic       [BANKS*RP_BANK_BITS/2-1:0] result_high;
  logic                                  result_re;
  logic       [            RESULT_W-1:0] result_raddr;

  assign read_granted    = granted && !req_write_q;
  assign write_candidate = (result_ready_q != '0);

  rp_spad_req_reg #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .info_t    (read_info_t),
      .ENTRIES   (RESULT_ROWS)
  ) u_request (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .gnt_i            (spad_rsp_i.gnt),
      .write_candidate_i(write_candidate),
      .write_entry_i    (result_read_q),
      .write_ctx_i      (slot_meta_q[result_read_q].ctx),
      .write_addr_i     (AW'(slot_meta_q[result_read_q].row)),
      .write_last_i     (slot_meta_q[result_read_q].last),
      .read_candidate_i (read_candidate && !read_granted),
      .read_ctx_i       (read_ctx),
      .read_addr_i      (AW'(read_row)),
      .read_info_i      (read_info),
      .wdata_i          ({result_high, result_low}),
      .granted_o        (granted),
      .choose_write_o   (choose_write),
      .choose_read_o    (choose_read),
      /* verilator lint_off PINCONNECTEMPTY */  // completion follows the write and last bits
      .valid_o          (),
      .write_o          (req_write_q),
      .ctx_o            (req_ctx_q),
      .last_o           (req_last_q),
      .info_o           (req_info_q),
      .write_entry_o    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .buffer_re_o      (result_re),
      .buffer_raddr_o   (result_raddr),
      .spad_req_o       (spad_req_o)
  );

  // ---------------------------------------------------------------------------
  // Term sequencer
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */  // the y and key buffers read the counts and the mode
  block_t                        issue_block;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [         1:0] back_buffer;
  logic           [         1:0] issue_index;
  logic           [         1:0] issue_buffer;
  logic                          channel;
  logic                          claim;
  index_t                        target;
  index_t                        term;
  logic                          high;
  rp_bconv_term_e                term_kind;
  logic                          target_start;
  logic                          issue;
  rp_bconv_back_t                back_in;
  rp_bconv_back_t [    S_LAST:0] back;
  logic                          meta_we;
  logic           [RESULT_W-1:0] meta_slot;
  slot_meta_t                    meta;

  rp_bconv_term #(
      .RESULT_ROWS(RESULT_ROWS),
      .CLAIM_AHEAD(CLAIM_AHEAD)
  ) u_term (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .block_i        (block_q),
      .front_last_i   (front[F_LAST]),
      .front_z_i      (front[F_Z]),
      .back_lift_i    (back[v_ready_stage(BMODE_ILIFT, WIDTH)]),
      .back_sk_i      (back[v_ready_stage(BMODE_ISK, WIDTH)]),
      .result_used_i  (result_used_q),
      .issue_o        (issue),
      .target_start_o (target_start),
      .high_o         (high),
      .block_o        (back_block),
      .buffer_o       (back_buffer),
      .issue_index_o  (issue_index),
      .issue_buffer_o (issue_buffer),
      .channel_o      (channel),
      .claim_o        (claim),
      .issue_block_o  (issue_block),
      .term_o         (term),
      .target_o       (target),
      .term_kind_o    (term_kind),
      .back_o         (back_in),
      .full_o         (full),
      .claim_window_o (claim_window),
      .meta_we_o      (meta_we),
      .meta_slot_o    (meta_slot),
      .meta_o         (meta),
      .dst_const_req_o(dst_const_req_o),
      .mac_const_req_o(mac_const_req_o)
  );

  always_ff @(posedge clk_i) begin
    if (meta_we) begin
      slot_meta_q[meta_slot] <= meta;
    end
  end

  // ---------------------------------------------------------------------------
  // Back pipeline control and shared operands
  // ---------------------------------------------------------------------------

  rp_bconv_back_t                  back_q              [1:S_LAST];
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads the fields it needs
  rp_bconv_back_t                  at_operand;
  /* verilator lint_on UNUSEDSIGNAL */
  rp_bconv_dst_const_t             target_q_const;
  logic                [WIDTH-1:0] mac_hold_q;
  logic                [WIDTH-1:0] operand_const;
  logic                [WIDTH-1:0] operand_const_neg;
  logic                [WIDTH-1:0] operand_const_side;
  logic                [WIDTH-1:0] operand_const_extra;

  assign at_operand = back[S_OPERAND];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= S_LAST; stage++) begin
        back_q[stage] <= '0;
      end
    end else begin
      back_q[1] <= back_in;
      for (int unsigned stage = 2; stage <= S_LAST; stage++) begin
        back_q[stage] <= back_q[stage-1];
      end
      back_q[S_ACC].prime <= target_q_const.prime;
      back_q[S_ACC].qinv  <= target_q_const.qinv;
    end
  end

  always_comb begin
    back[0] = back_in;
    for (int unsigned stage = 1; stage <= S_LAST; stage++) begin
      back[stage] = back_q[stage];
    end
  end

  always_ff @(posedge clk_i) begin
    if (at_operand.valid && at_operand.first && !at_operand.high) begin
      target_q_const <= dst_const_i;
    end
    if (at_operand.valid && !at_operand.high && at_operand.term == TERM_SRC) begin
      mac_hold_q <= mac_const_i[WIDTH-1:0];
    end
  end

  always_comb begin
    unique case (at_operand.term)
      TERM_SRC: operand_const = at_operand.high ? mac_hold_q : mac_const_i[WIDTH-1:0];
      TERM_AUX: operand_const = target_q_const.aux[WIDTH-1:0];
      default:  operand_const = target_q_const.corr[WIDTH-1:0];
    endcase
  end

  // corr_b of the first term, which arrives with it
  assign operand_const_side = at_operand.high ? target_q_const.corr[WIDTH-1:0] : dst_const_i.corr[WIDTH-1:0];

  // aux_b, added to the v term of an integer target when v < 0
  assign operand_const_extra = target_q_const.aux[WIDTH-1:0];

  rp_lane_add #(
      .WIDTH(WIDTH)
  ) u_corr_neg (
      .a_i    (target_q_const.prime[WIDTH-1:0]),
      .b_i    (~target_q_const.corr[WIDTH-1:0]),
      .carry_i(1'b1),
      .sum_o  (operand_const_neg)
  );

  // ---------------------------------------------------------------------------
  // y buffer
  // ---------------------------------------------------------------------------

  localparam int unsigned Y_AW = rp_clog2(Y_ROWS);

  logic   [Y_AW-1:0] y_waddr;
  logic   [Y_AW-1:0] y_raddr;
  logic              y_re;
  logic   [HALF-1:0] y_wdata;
  logic   [HALF-1:0] y_rdata;
  /* verilator lint_off UNUSEDSIGNAL */  // entries past the configuration's primes are not used
  index_t            y_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign y_waddr = {front[F_Z].buffer, front[F_Z].entry[LOG_LIMBS-1:0], front[F_Z].high};
  assign y_entry = (term_kind == TERM_AUX) ? index_t'(issue_block.src_count + target) : term;
  assign y_raddr = {issue_buffer, y_entry[LOG_LIMBS-1:0], high};
  assign y_re    = issue && (term_kind inside {TERM_SRC, TERM_AUX});

  rp_ram_1r1w #(
      .DEPTH(Y_ROWS),
      .WIDTH(HALF)
  ) u_y_ram (
      .clk_i  (clk_i),
      .we_i   (front[F_Z].valid && !front[F_Z].key),
      .waddr_i(y_waddr),
      .wdata_i(y_wdata),
      .re_i   (y_re),
      .raddr_i(y_raddr),
      .rdata_o(y_rdata)
  );

  // ---------------------------------------------------------------------------
  // Key buffer
  // ---------------------------------------------------------------------------

  // Key rows of BMODE_IP take the place of the broadcast MAC constant, so
  // they need a buffer of their own that is read beside the digit in y.
  localparam int unsigned KEY_AW = rp_clog2(KEY_ROWS);

  logic   [KEY_AW-1:0] key_waddr;
  logic   [KEY_AW-1:0] key_raddr;
  logic                key_re;
  logic   [  HALF-1:0] key_rdata;
  /* verilator lint_off UNUSEDSIGNAL */  // entries past the largest group are not used
  index_t              key_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign key_waddr = {front[F_Z].buffer, front[F_Z].entry[LOG_KEYS-1:0], front[F_Z].high};
  assign key_entry = target[0] ? index_t'(issue_block.src_count + term) : term;
  assign key_raddr = {issue_buffer, key_entry[LOG_KEYS-1:0], high};
  assign key_re    = issue && (term_kind == TERM_SRC) && (issue_block.mode == BMODE_IP);

  rp_ram_1r1w #(
      .DEPTH(KEY_ROWS),
      .WIDTH(HALF)
  ) u_key_ram (
      .clk_i  (clk_i),
      .we_i   (front[F_Z].valid && front[F_Z].key),
      .waddr_i(key_waddr),
      .wdata_i(y_wdata),
      .re_i   (key_re),
      .raddr_i(key_raddr),
      .rdata_o(key_rdata)
  );

  // ---------------------------------------------------------------------------
  // Columns
  // ---------------------------------------------------------------------------

  logic [HALF-1:0] results;

  assign front_o       = front;
  assign back_o        = back;
  assign row_data_o    = row_data;
  assign y_wdata       = y_wdata_i;
  assign y_rdata_o     = y_rdata;
  assign key_rdata_o   = key_rdata;
  assign const_o       = operand_const;
  assign const_neg_o   = operand_const_neg;
  assign const_side_o  = operand_const_side;
  assign const_extra_o = operand_const_extra;
  assign results       = results_i;

  // ---------------------------------------------------------------------------
  // Result rows
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  rp_bconv_back_t at_out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign at_out = back[S_LAST];

  rp_bconv_result #(
      .ROWS(RESULT_ROWS),
      .HALF(HALF)
  ) u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .claim_i    (claim),
      .write_i    (at_out.valid && at_out.last && !at_out.channel),
      .high_i     (at_out.high),
      .write_row_i(RESULT_W'(at_out.slot)),
      .wdata_i    (results),
      .drain_i    (choose_write),
      .release_i  (granted && req_write_q),
      .re_i       (result_re),
      .raddr_i    (result_raddr),
      .low_o      (result_low),
      .high_o     (result_high),
      .used_o     (result_used_q),
      .ready_o    (result_ready_q),
      .read_row_o (result_read_q)
  );

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  rp_done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q.valid <= granted && req_write_q && req_last_q;
      done_q.ctx   <= req_ctx_q;
    end
  end

  assign done_o = done_q;
  assign busy_o = front_valid || (in_flight != '0) || (result_used_q != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  reads_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_granted |=> !read_granted);

  front_into_open_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front[0].valid |-> !full[front[0].block] && (3'(2'(front[0].block - back_block[1:0])) <= in_flight));

  // the estimate of a block is written before the block is handed to the terms
  estimate_before_terms :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (front[F_LAST].valid && has_estimate(
      front[F_LAST].mode
  )) |-> !full[front[F_LAST].block]);

  lift_before_terms :
  assert property (@(posedge clk_i) disable iff (!rst_ni) front[F_Z].valid |-> !full[front[F_Z].block]);

  // no y or v write reaches a buffer whose earlier block the terms still read
  buffer_write_after_last_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front[F_Z].valid |-> !(full[back_block[1:0]] && back_block[1:0] != front[F_Z].block
                           && back_buffer == front[F_Z].buffer));

  buffer_read_before_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (front[F_Z].valid && back[S_OPERAND].valid && back[S_OPERAND].buffer == front[F_Z].buffer)
    |-> back[S_OPERAND].block == front[F_Z].block);

  v_write_after_last_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (front[F_LAST].valid && has_estimate(
      front[F_LAST].mode
  ) && back[S_OPERAND].valid && back[S_OPERAND].buffer == front[F_LAST].buffer) |->
      back[S_OPERAND].block == front[F_LAST].block);

  // the blocks in flight hold distinct buffers, taken in turn
  buffers_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(read_info.buffer) < BUFFERS) && (32'(in_flight) <= BUFFERS + 1)
    && (32'(read_info.buffer) == (32'(back_buffer) + 32'(in_flight)) % BUFFERS));

  // Each y and key entry is read by the block that wrote it before it is
  // written again, unless the read falls in the cycle of the write.
  logic [  Y_ROWS-1:0] y_unread_q;
  logic [KEY_ROWS-1:0] key_unread_q;
  logic [         1:0] y_owner_q    [  Y_ROWS];
  logic [         1:0] key_owner_q  [KEY_ROWS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_unread_q   <= '0;
      key_unread_q <= '0;
    end else begin
      if (y_re) begin
        y_unread_q[y_raddr] <= 1'b0;
      end
      if (key_re) begin
        key_unread_q[key_raddr] <= 1'b0;
      end
      if (front[F_Z].valid && !front[F_Z].key) begin
        y_unread_q[y_waddr] <= 1'b1;
        y_owner_q[y_waddr]  <= front[F_Z].block;
      end
      if (front[F_Z].valid && front[F_Z].key) begin
        key_unread_q[key_waddr] <= 1'b1;
        key_owner_q[key_waddr]  <= front[F_Z].block;
      end
    end
  end

  y_entry_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (front[F_Z].valid && !front[F_Z].key) |-> !y_unread_q[y_waddr] || (y_re && y_raddr == y_waddr));

  key_entry_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (front[F_Z].valid && front[F_Z].key) |-> !key_unread_q[key_waddr] || (key_re && key_raddr == key_waddr));

  y_read_of_own_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    y_re |-> y_owner_q[y_raddr] == issue_index);

  key_read_of_own_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_re |-> key_unread_q[key_raddr] && (key_owner_q[key_raddr] == issue_index));

  // every row of an inner product is stored only, keys in the key buffer
  inner_product_rows_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (front[F_Z].valid && front[F_Z].mode == BMODE_IP) |-> front[F_Z].aux
    && (front[F_Z].key ? (32'(front[F_Z].entry) < KEYS) : (32'(front[F_Z].entry) < LIMBS)));

  key_rows_of_inner_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front[F_Z].valid && front[F_Z].key |-> front[F_Z].mode == BMODE_IP);

  key_read_of_issued_digit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_re |-> (term < issue_block.src_count) && (target < index_t'(2)));

  // The channel's v of each column is written, for the block that reads it,
  // before a stored target of that block takes it as its v term. A stale v
  // of the buffer's earlier block carries another block number.
  localparam int unsigned V_LIFT = S_RED + 1;
  localparam int unsigned V_SK = S_LAST;

  /* verilator lint_off UNUSEDSIGNAL */  // the v writes read the fields they need
  rp_bconv_back_t       at_lift_v;
  rp_bconv_back_t       at_sk_v;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [1:0] v_owner_q [BUFFERS][2];
  logic                 v_set_q   [BUFFERS][2];

  assign at_lift_v = back[V_LIFT];
  assign at_sk_v   = back[V_SK];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
        v_set_q[buffer] <= '{default: 1'b0};
      end
    end else begin
      if (at_lift_v.valid && at_lift_v.channel && at_lift_v.last && at_lift_v.mode == BMODE_ILIFT) begin
        v_set_q[at_lift_v.buffer][at_lift_v.high]   <= 1'b1;
        v_owner_q[at_lift_v.buffer][at_lift_v.high] <= at_lift_v.block;
      end
      if (at_sk_v.valid && at_sk_v.channel && at_sk_v.last && at_sk_v.mode == BMODE_ISK) begin
        v_set_q[at_sk_v.buffer][at_sk_v.high]   <= 1'b1;
        v_owner_q[at_sk_v.buffer][at_sk_v.high] <= at_sk_v.block;
      end
    end
  end

  channel_v_written_before_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (at_operand.valid && rp_bconv_has_channel(
      at_operand.mode
  ) && at_operand.term == TERM_VLO) |-> v_set_q[at_operand.buffer][at_operand.high] &&
      (v_owner_q[at_operand.buffer][at_operand.high] == at_operand.block));

  channel_v_writes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (at_lift_v.valid && at_lift_v.channel && at_lift_v.last && at_lift_v.mode == BMODE_ILIFT)
    |-> !(at_sk_v.valid && at_sk_v.channel && at_sk_v.last && at_sk_v.mode == BMODE_ISK
          && at_sk_v.buffer == at_lift_v.buffer));

  // channel sums are reduced into v, never written as a result row
  channel_without_result_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && channel) |-> !meta_we && !claim);

  result_row_of_stored_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim |-> issue && target_start);

  busy_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pass_valid_i && pass_ready_o) |=> busy_o);
`endif

endmodule
