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
    input  logic                              [ HALF-1:0] results_i
);

  import rp_pkg::*;
  import rp_bconv_pkg::*;
  import rp_bconv_ctl_pkg::*;

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned AW = rp_bank_aw(CFG);
  localparam int unsigned LOG_ROW_COEFS = rp_clog2(rp_row_coefs(CFG));
  localparam int unsigned LAT = RP_SPAD_LAT;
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

  // a granted read, until its data returns
  typedef struct packed {
    logic                valid;
    logic                aux;
    logic                key;
    rp_bconv_mode_e      mode;
    logic [1:0]          block;
    logic [1:0]          buffer;
    index_t              entry;
    logic                first;
    logic                last_src;
    logic                block_last;
    logic                tag;
    logic [RP_CTX_W-1:0] ctx;
  } read_info_t;

  // The front may claim a buffer while the terms of its previous block have
  // at most this many cycles left: its first write comes later than the
  // last read of the terms.
  localparam int unsigned CLAIM_AHEAD = 10;

  // y buffer read data is registered once on its way to the operand stage
  if (S_OPERAND != 2) begin : g_const_lat_check
    $error("rp_bconv_ctrl: the y buffer read expects constants two cycles after the request");
  end

  // ---------------------------------------------------------------------------
  // Pass intake
  // ---------------------------------------------------------------------------

  rp_bconv_pass_t       pass_q;
  logic                 front_valid_q;
  row_t                 front_row_q;
  index_t               front_read_q;
  logic           [2:0] front_block_q;
  logic           [1:0] front_buffer_q;
  logic           [3:0] full;
  block_t         [3:0] block_q;
  logic           [2:0] in_flight;
  logic                 claim_window;
  logic                 accept;
  logic           [3:0] limb_shift;
  index_t               read_count;
  row_t                 last_row;
  logic                 ip_mode;

  assign pass_ready_o = !front_valid_q;
  assign accept       = pass_valid_i && pass_ready_o;
  assign limb_shift   = 4'(pass_q.log_n - RP_LOG_N_W'(LOG_ROW_COEFS));
  assign read_count   = pass_q.src_count + ((pass_q.mode == BMODE_TQ) ? pass_q.dst_count : '0);
  assign ip_mode      = (pass_q.mode == BMODE_IP);
  assign last_row     = ~(row_t'('1) << limb_shift);

  always_ff @(posedge clk_i) begin
    if (accept) begin
      pass_q <= pass_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------

  row_t       ip_row;
  index_t     ip_entry;
  logic       ip_key;
  logic       read_candidate;
  logic       choose_read;
  logic       read_last;
  logic       read_aux;
  logic       ip_read_last;
  /* verilator lint_off UNUSEDSIGNAL */  // rows past the bank depth do not exist
  row_t       read_row;
  /* verilator lint_on UNUSEDSIGNAL */
  read_info_t read_info;

  // A block takes its buffer once the block three ahead of it is released or
  // in its last CLAIM_AHEAD term cycles.
  assign read_candidate = front_valid_q && ((front_read_q != '0) || (in_flight < 3'(BUFFERS))
      || ((in_flight == 3'(BUFFERS)) && claim_window));
  assign read_last = ip_mode ? ip_read_last : (front_read_q == read_count - 1'b1);
  assign read_aux = (front_read_q >= pass_q.src_count);

  always_comb begin
    if (ip_mode) begin
      read_row = ip_row + front_row_q;
    end else if (read_aux) begin
      read_row = pass_q.aux_row + (row_t'(index_t'(front_read_q - pass_q.src_count)) << limb_shift) + front_row_q;
    end else begin
      read_row = pass_q.src_row + (row_t'(front_read_q) << limb_shift) + front_row_q;
    end
    read_info = '{
        valid: 1'b1,
        aux: read_aux || ip_mode,
        key: ip_mode && ip_key,
        mode: pass_q.mode,
        block: front_block_q[1:0],
        buffer: front_buffer_q,
        entry: ip_mode ? ip_entry : front_read_q,
        first: (front_read_q == '0),
        last_src: (front_read_q == pass_q.src_count - 1'b1),
        block_last: read_last,
        tag: pass_q.tag,
        ctx: pass_q.ctx
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_valid_q <= 1'b0;
      front_row_q   <= '0;
      front_read_q  <= '0;
      front_block_q <= '0;
    end else if (accept) begin
      front_valid_q <= 1'b1;
      front_row_q   <= '0;
      front_read_q  <= '0;
    end else if (choose_read) begin
      if (read_last) begin
        front_read_q  <= '0;
        front_row_q   <= front_row_q + 1'b1;
        front_block_q <= front_block_q + 1'b1;
        if (front_row_q == last_row) begin
          front_valid_q <= 1'b0;
        end
      end else begin
        front_read_q <= front_read_q + 1'b1;
      end
    end
  end

  // buffers are taken in turn, block number mod BUFFERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_buffer_q <= '0;
    end else if (choose_read && read_last) begin
      front_buffer_q <= (front_buffer_q == 2'(BUFFERS - 1)) ? '0 : front_buffer_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Inner-product reads
  // ---------------------------------------------------------------------------

  rp_bconv_ip_read u_ip_read (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (accept),
      .start_row_i (pass_i.src_row),
      .step_i      (choose_read && ip_mode),
      .pass_i      (pass_q),
      .limb_shift_i(limb_shift),
      .row_o       (ip_row),
      .entry_o     (ip_entry),
      .key_o       (ip_key),
      .last_o      (ip_read_last)
  );

  always_ff @(posedge clk_i) begin
    if (choose_read && front_read_q == '0) begin
      block_q[front_block_q[1:0]] <= '{
          mode: pass_q.mode,
          src_count: pass_q.src_count,
          dst_count: pass_q.dst_count,
          dst_row: pass_q.dst_row,
          dst2_row: pass_q.dst2_row,
          gap_at: pass_q.gap_at,
          gap: pass_q.gap,
          partial: pass_q.partial,
          limb_shift: limb_shift,
          row: front_row_q,
          last: (front_row_q == last_row),
          tag: pass_q.tag,
          ctx: pass_q.ctx
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Scratchpad request
  // ---------------------------------------------------------------------------

  // Result writes go first. A read is never chosen in the cycle another read
  // is granted, so read data returns at most every other cycle and each
  // column takes both of its coefficients through one multiplier.
  logic                                  req_write_q;
  logic       [            RP_CTX_W-1:0] req_ctx_q;
  logic                                  req_last_q;
  read_info_t                            req_info_q;
  logic                                  granted;
  logic                                  read_granted;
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
      .read_ctx_i       (pass_q.ctx),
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
  // Read data and source constants
  // ---------------------------------------------------------------------------

  // Read data returns exactly LAT cycles after the grant. The source constants
  // are asked for one cycle after the grant and arrive a cycle before the data.
  read_info_t                                   read_pipe_q [LAT];
  read_info_t                                   returning;
  /* verilator lint_off UNUSEDSIGNAL */  // tag and ctx are not used past the error check
  read_info_t                                   arrive_q;
  /* verilator lint_on UNUSEDSIGNAL */
  rp_bconv_src_const_t                          src_const_q;
  logic                [BANKS*RP_BANK_BITS-1:0] row_data_q;
  logic                [                   1:0] err_seen_q;
  rp_err_t                                      err_q;

  assign returning = read_pipe_q[LAT-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < LAT; stage++) begin
        read_pipe_q[stage] <= '0;
      end
      arrive_q   <= '0;
      err_q      <= '0;
      err_seen_q <= '0;
    end else begin
      read_pipe_q[0] <= read_granted ? req_info_q : '0;
      for (int unsigned stage = 1; stage < LAT; stage++) begin
        read_pipe_q[stage] <= read_pipe_q[stage-1];
      end
      arrive_q <= returning;
      err_q    <= '0;
      if (accept) begin
        err_seen_q[pass_i.tag] <= 1'b0;
      end
      if (returning.valid && spad_rsp_i.err_double && !err_seen_q[returning.tag]) begin
        err_q.valid               <= 1'b1;
        err_q.ctx                 <= returning.ctx;
        err_q.code                <= ERR_ECC;
        err_seen_q[returning.tag] <= 1'b1;
      end
    end
  end

  assign err_o = err_q;

  always_comb begin
    src_const_req_o       = '0;
    src_const_req_o.valid = read_pipe_q[0].valid && !read_pipe_q[0].aux;
    src_const_req_o.tag   = read_pipe_q[0].tag;
    src_const_req_o.src   = read_pipe_q[0].entry;
  end

  always_ff @(posedge clk_i) begin
    if (read_pipe_q[RP_BCONV_CONST_LAT].valid) begin
      src_const_q <= src_const_i;
    end
    if (returning.valid) begin
      row_data_q <= spad_rsp_i.rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Front pipeline control
  // ---------------------------------------------------------------------------

  // The first coefficient of every column enters one cycle after the data,
  // the second one cycle later with the constants of the first.
  rp_bconv_front_t            front_in;
  rp_bconv_front_t            front_q  [1:F_LAST];
  rp_bconv_front_t [F_LAST:0] front;

  always_comb begin
    front_in = '0;
    if (arrive_q.valid) begin
      front_in.valid      = 1'b1;
      front_in.aux        = arrive_q.aux;
      front_in.key        = arrive_q.key;
      front_in.mode       = arrive_q.mode;
      front_in.block      = arrive_q.block;
      front_in.buffer     = arrive_q.buffer;
      front_in.entry      = ENTRY_W'(arrive_q.entry);
      front_in.first      = arrive_q.first;
      front_in.last_src   = arrive_q.last_src;
      front_in.block_last = arrive_q.block_last;
      front_in.prime      = src_const_q.prime;
      front_in.qinv       = src_const_q.qinv;
      front_in.ymul       = src_const_q.ymul;
      front_in.est        = src_const_q.est;
    end else if (front_q[1].valid && !front_q[1].high) begin
      front_in      = front_q[1];
      front_in.high = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= F_LAST; stage++) begin
        front_q[stage] <= '0;
      end
    end else begin
      front_q[1] <= front_in;
      for (int unsigned stage = 2; stage <= F_LAST; stage++) begin
        front_q[stage] <= front_q[stage-1];
      end
    end
  end

  always_comb begin
    front[0] = front_in;
    for (int unsigned stage = 1; stage <= F_LAST; stage++) begin
      front[stage] = front_q[stage];
    end
  end

  // ---------------------------------------------------------------------------
  // Term sequencer
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */  // the y and key buffers read the counts and the mode
  block_t                        issue_block;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [         2:0] back_block;
  logic           [         1:0] back_buffer;
  index_t                        target;
  index_t                        term;
  logic                          high;
  rp_bconv_term_e                term_kind;
  logic                          target_start;
  logic                          issue;
  rp_bconv_back_t                back_in;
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
      .result_used_i  (result_used_q),
      .issue_o        (issue),
      .target_start_o (target_start),
      .high_o         (high),
      .block_o        (back_block),
      .buffer_o       (back_buffer),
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

  assign in_flight = front_block_q - back_block;

  always_ff @(posedge clk_i) begin
    if (meta_we) begin
      slot_meta_q[meta_slot] <= meta;
    end
  end

  // ---------------------------------------------------------------------------
  // Back pipeline control and shared operands
  // ---------------------------------------------------------------------------

  rp_bconv_back_t                  back_q             [1:S_LAST];
  rp_bconv_back_t      [ S_LAST:0] back;
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads the fields it needs
  rp_bconv_back_t                  at_operand;
  /* verilator lint_on UNUSEDSIGNAL */
  rp_bconv_dst_const_t             target_q_const;
  logic                [WIDTH-1:0] mac_hold_q;
  logic                [WIDTH-1:0] operand_const;
  logic                [WIDTH-1:0] operand_const_neg;
  logic                [WIDTH-1:0] operand_const_side;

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
  assign y_raddr = {back_buffer, y_entry[LOG_LIMBS-1:0], high};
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
  assign key_raddr = {back_buffer, key_entry[LOG_KEYS-1:0], high};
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

  assign front_o      = front;
  assign back_o       = back;
  assign row_data_o   = row_data_q;
  assign y_wdata      = y_wdata_i;
  assign y_rdata_o    = y_rdata;
  assign key_rdata_o  = key_rdata;
  assign const_o      = operand_const;
  assign const_neg_o  = operand_const_neg;
  assign const_side_o = operand_const_side;
  assign results      = results_i;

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
      .claim_i    (issue && target_start),
      .write_i    (at_out.valid && at_out.last),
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
  assign busy_o = front_valid_q || (in_flight != '0) || (result_used_q != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  read_data_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_rsp_i.rvalid == returning.valid);

  reads_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_granted |=> !read_granted);

  pass_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |->
    (pass_i.src_count != '0) && (pass_i.dst_count != '0)
    && (32'(pass_i.src_count) + ((pass_i.mode == BMODE_TQ) ? 32'(pass_i.dst_count) : 0) <= LIMBS)
    && (32'(pass_i.dst_count) + 32'(pass_i.gap) <= LIMBS)
    && (pass_i.mode != BMODE_LIFT || pass_i.src_count == 1)
    && (pass_i.log_n >= RP_LOG_N_W'(LOG_ROW_COEFS)) && (32'(pass_i.log_n) <= CFG.log_n_max));

  inner_product_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (accept && pass_i.mode == BMODE_IP) |->
    (32'(pass_i.src_count) <= KEYS / 2) && (pass_i.dst_count == 2) && (pass_i.gap == '0)
    && (pass_i.window != '0) && (pass_i.slot < pass_i.window));

  front_into_open_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_in.valid |-> !full[front_in.block] && (3'(2'(front_in.block - back_block[1:0])) <= in_flight));

  // the estimate of a block is written before the block is handed to the terms
  estimate_before_terms :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (front[F_LAST].valid && !(front[F_LAST].mode inside {BMODE_LIFT, BMODE_IP})) |-> !full[front[F_LAST].block]);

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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (front[F_LAST].valid && !(front[F_LAST].mode inside {BMODE_LIFT, BMODE_IP}) && back[S_OPERAND].valid
     && back[S_OPERAND].buffer == front[F_LAST].buffer) |-> back[S_OPERAND].block == front[F_LAST].block);

  // the blocks in flight hold distinct buffers, taken in turn
  buffers_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(front_buffer_q) < BUFFERS) && (32'(in_flight) <= BUFFERS + 1)
    && (32'(front_buffer_q) == (32'(back_buffer) + 32'(in_flight)) % BUFFERS));

  claim_of_free_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (choose_read && front_read_q == '0) |-> (in_flight < 3'(BUFFERS)) || claim_window);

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
    y_re |-> y_owner_q[y_raddr] == back_block[1:0]);

  key_read_of_own_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_re |-> key_unread_q[key_raddr] && (key_owner_q[key_raddr] == back_block[1:0]));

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

  // the inner product asks for target constants only
  no_source_constant_in_inner_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (read_pipe_q[0].valid && read_pipe_q[0].mode == BMODE_IP) |-> !src_const_req_o.valid);

  ip_reads_per_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (choose_read && ip_mode && read_last) |->
      32'(front_read_q) + 1 == 3 * 32'(pass_q.src_count) + (pass_q.partial ? 2 : 0));

  source_constant_once_per_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) src_const_req_o.valid |=> !src_const_req_o.valid);

  busy_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> busy_o);
`endif

endmodule
