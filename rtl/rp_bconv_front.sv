// =============================================================================
// rp_bconv_front.sv : pass intake, read issue and front control words
// =============================================================================

module rp_bconv_front #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type spad_rsp_t = logic,
    localparam int unsigned ROW_W = CFG.banks * rp_pkg::RP_BANK_BITS,
    localparam int unsigned F_LAST = rp_bconv_ctl_pkg::f_v_write(CFG.word_bits)
) (
    input  logic                                                     clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                     pass_valid_i,
    input  rp_bconv_pkg::rp_bconv_pass_t                             pass_i,
    output logic                                                     pass_ready_o,
    input  logic                              [                 2:0] back_block_i,
    input  logic                                                     claim_window_i,
    output logic                                                     valid_o,
    output logic                              [                 2:0] in_flight_o,
    output logic                                                     read_candidate_o,
    output logic                              [rp_pkg::RP_ROW_W-1:0] read_row_o,
    output logic                              [rp_pkg::RP_CTX_W-1:0] read_ctx_o,
    output rp_bconv_ctl_pkg::rp_bconv_read_t                         read_info_o,
    input  logic                                                     choose_read_i,
    input  logic                                                     read_granted_i,
    input  rp_bconv_ctl_pkg::rp_bconv_read_t                         req_info_i,
    output rp_bconv_ctl_pkg::rp_bconv_block_t [                 3:0] block_o,
    output rp_bconv_pkg::rp_bconv_const_req_t                        src_const_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // W32 uses the low half of each word
    input  rp_bconv_pkg::rp_bconv_src_const_t                        src_const_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // the grant and rctx are not read here
    input  spad_rsp_t                                                spad_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_pkg::rp_err_t                                          err_o,
    output logic                              [           ROW_W-1:0] row_data_o,
    output rp_bconv_ctl_pkg::rp_bconv_front_t [            F_LAST:0] front_o
);

  import rp_pkg::*;
  import rp_bconv_pkg::*;
  import rp_bconv_ctl_pkg::*;

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned LOG_ROW_COEFS = rp_clog2(rp_row_coefs(CFG));
  localparam int unsigned LAT = RP_SPAD_LAT;
  localparam int unsigned LIMBS = CFG.limbs_max;
  localparam int unsigned KEYS = 2 * rp_group_max(CFG);

  typedef logic [RP_ROW_W-1:0] row_t;
  typedef logic [RP_BCONV_IDX_W-1:0] index_t;

  typedef rp_bconv_block_t block_t;
  typedef rp_bconv_read_t read_info_t;

  // ---------------------------------------------------------------------------
  // Pass intake
  // ---------------------------------------------------------------------------

  rp_bconv_pass_t       pass_q;
  logic                 front_valid_q;
  row_t                 front_row_q;
  index_t               front_read_q;
  logic           [2:0] front_block_q;
  logic           [1:0] front_buffer_q;
  block_t         [3:0] block_q;
  logic           [2:0] in_flight;
  logic                 accept;
  logic           [3:0] limb_shift;
  index_t               read_count;
  row_t                 last_row;
  logic                 ip_mode;

  assign pass_ready_o = !front_valid_q;
  assign accept       = pass_valid_i && pass_ready_o;
  assign limb_shift   = 4'(pass_q.log_n - RP_LOG_N_W'(LOG_ROW_COEFS));
  assign ip_mode      = (pass_q.mode == BMODE_IP);
  assign last_row     = ~(row_t'('1) << limb_shift);

  // TQ and IFLOOR read one aux limb per target, ISK the m_sk limb
  always_comb begin
    unique case (pass_q.mode)
      BMODE_TQ, BMODE_IFLOOR: read_count = pass_q.src_count + pass_q.dst_count;
      BMODE_ISK:              read_count = pass_q.src_count + 1'b1;
      default:                read_count = pass_q.src_count;
    endcase
  end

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
  logic       read_last;
  logic       read_aux;
  logic       ip_read_last;
  row_t       read_row;
  read_info_t read_info;

  // A block takes its buffer once the block three ahead of it is released or
  // in its last CLAIM_AHEAD term cycles.
  assign in_flight = front_block_q - back_block_i;
  assign read_candidate = front_valid_q && ((front_read_q != '0) || (in_flight < 3'(BUFFERS))
      || ((in_flight == 3'(BUFFERS)) && claim_window_i));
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
    end else if (choose_read_i) begin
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
    end else if (choose_read_i && read_last) begin
      front_buffer_q <= (front_buffer_q == 2'(BUFFERS - 1)) ? '0 : front_buffer_q + 1'b1;
    end
  end

  assign valid_o          = front_valid_q;
  assign in_flight_o      = in_flight;
  assign read_candidate_o = read_candidate;
  assign read_row_o       = read_row;
  assign read_ctx_o       = pass_q.ctx;
  assign read_info_o      = read_info;

  // ---------------------------------------------------------------------------
  // Inner-product reads
  // ---------------------------------------------------------------------------

  rp_bconv_ip_read u_ip_read (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (accept),
      .start_row_i (pass_i.src_row),
      .step_i      (choose_read_i && ip_mode),
      .pass_i      (pass_q),
      .limb_shift_i(limb_shift),
      .row_o       (ip_row),
      .entry_o     (ip_entry),
      .key_o       (ip_key),
      .last_o      (ip_read_last)
  );

  always_ff @(posedge clk_i) begin
    if (choose_read_i && front_read_q == '0) begin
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
          lift_e: pass_q.lift_e,
          row: front_row_q,
          last: (front_row_q == last_row),
          tag: pass_q.tag,
          ctx: pass_q.ctx
      };
    end
  end

  assign block_o = block_q;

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
      read_pipe_q[0] <= read_granted_i ? req_info_i : '0;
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

  assign row_data_o = row_data_q;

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

  assign front_o = front;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  read_data_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_rsp_i.rvalid == returning.valid);

  pass_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |->
    (pass_i.src_count != '0) && (pass_i.dst_count != '0)
    && (32'(pass_i.src_count) + ((pass_i.mode inside {BMODE_TQ, BMODE_IFLOOR}) ? 32'(pass_i.dst_count) : 0)
        + ((pass_i.mode == BMODE_ISK) ? 1 : 0) <= LIMBS)
    && (32'(pass_i.dst_count) + 32'(pass_i.gap) <= LIMBS)
    && (pass_i.mode != BMODE_LIFT || pass_i.src_count == 1)
    && (pass_i.log_n >= RP_LOG_N_W'(LOG_ROW_COEFS)) && (32'(pass_i.log_n) <= CFG.log_n_max));

  integer_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (accept && integer_mode(
      pass_i.mode
  )) |-> (pass_i.gap == '0) &&
      (pass_i.mode != BMODE_ILIFT || (pass_i.lift_e >= 6'd16 && pass_i.lift_e <= 6'd32)));

  inner_product_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (accept && pass_i.mode == BMODE_IP) |->
    (32'(pass_i.src_count) <= KEYS / 2) && (pass_i.dst_count == 2) && (pass_i.gap == '0)
    && (pass_i.window != '0) && (pass_i.slot < pass_i.window)
    && (!pass_i.pair || (!pass_i.window[0] && !pass_i.slot[0] && 32'(pass_i.src_count) * 2 <= 32'(pass_i.window))));

  pair_only_in_inner_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (accept && pass_i.mode != BMODE_IP) |-> !pass_i.pair);

  claim_of_free_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (choose_read_i && front_read_q == '0) |-> (in_flight < 3'(BUFFERS)) || claim_window_i);

  // the inner product asks for target constants only
  no_source_constant_in_inner_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (read_pipe_q[0].valid && read_pipe_q[0].mode == BMODE_IP) |-> !src_const_req_o.valid);

  ip_reads_per_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (choose_read_i && ip_mode && read_last) |->
      32'(front_read_q) + 1 == 3 * 32'(pass_q.src_count) + (pass_q.partial ? 2 : 0));

  source_constant_once_per_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) src_const_req_o.valid |=> !src_const_req_o.valid);
`endif

endmodule
