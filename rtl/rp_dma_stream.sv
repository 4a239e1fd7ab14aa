// =============================================================================
// rp_dma_stream.sv : key stream to limb loads under window credits
// =============================================================================

module rp_dma_stream
  import rp_pkg::*;
#(
    parameter rp_cfg_t CFG = RP_CFG_W64_FULL
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  uop_valid_i,
    // the set, the seed and q_count serve the regenerated half and the inner product
    /* verilator lint_off UNUSEDSIGNAL */
    input  rp_stream_uop_t        uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  uop_ready_o,
    input  rp_credit_t            credit_i,
    input  logic           [RP_CTX-1:0] abort_i,
    output logic                  load_valid_o,
    output rp_dma_uop_t           load_o,
    input  logic                  load_ready_i,
    input  rp_err_t               err_i,
    output rp_err_t               err_o,
    output logic           [RP_CTX-1:0] kill_o,
    output logic                  busy_o
);

  localparam int unsigned WORD_SHIFT = rp_clog2(CFG.word_bits / 8);
  localparam int unsigned ROW_SHIFT = rp_clog2(rp_row_coefs(CFG));
  localparam int unsigned COUNT_W = RP_PRIME_W + 1;
  localparam int unsigned POS_W = COUNT_W + 1;
  localparam int unsigned OFFSET_W = 32;

  // Address plus a 32-bit offset. The upper half is incremented beside the
  // lower add and selected by its carry, so no 64-bit carry chain is built.
  function automatic logic [RP_ADDR_W-1:0] add_offset(logic [RP_ADDR_W-1:0] addr,
                                                      logic [OFFSET_W-1:0] offset);
    logic [OFFSET_W:0] low;
    logic [RP_ADDR_W-OFFSET_W-1:0] high;
    low  = {1'b0, addr[OFFSET_W-1:0]} + {1'b0, offset};
    high = low[OFFSET_W] ? addr[RP_ADDR_W-1:OFFSET_W] + 1'b1 : addr[RP_ADDR_W-1:OFFSET_W];
    return {high, low[OFFSET_W-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Stream intake
  // ---------------------------------------------------------------------------

  logic                  active;
  logic [  RP_CTX_W-1:0] ctx_q;
  logic                  skip_q;
  logic [RP_LOG_N_W-1:0] log_n_q;
  logic [          31:0] digit_bytes_q;
  logic [   COUNT_W-1:0] p_count_q;
  logic [           7:0] window_q;
  logic [  RP_ROW_W-1:0] window_row_q;
  logic [  OFFSET_W-1:0] p_offset_q;
  logic [  OFFSET_W-1:0] limb_bytes_q;
  logic [  RP_ROW_W-1:0] limb_rows_q;
  logic                  take;
  logic [     POS_W-1:0] positions;
  logic [  OFFSET_W-1:0] first_p_offset;
  logic [  RP_CTX-1:0]   err_seen_q;

  assign uop_ready_o    = !active;
  assign take           = uop_valid_i && uop_ready_o;
  assign positions      = POS_W'(uop_i.level) + POS_W'(uop_i.p_count);
  assign first_p_offset = OFFSET_W'(uop_i.key_level) << (uop_i.log_n + RP_LOG_N_W'(WORD_SHIFT));

  // ---------------------------------------------------------------------------
  // Walk over the limb-digits
  // ---------------------------------------------------------------------------
  // digit_addr_q points at the current digit of key limb 0, limb_offset_q
  // adds the key limb of the position.

  logic                  skipping;
  logic                  skip_rest;
  logic                  credit;
  logic [     POS_W-1:0] position;
  logic                  last_digit;
  logic                  last_position;
  logic                  last_group;
  logic [ RP_ADDR_W-1:0] group_addr_q;
  logic [ RP_ADDR_W-1:0] digit_addr_q;
  logic [  OFFSET_W-1:0] limb_offset_q;
  logic [           7:0] slot_q;
  logic [  RP_ROW_W-1:0] slot_row_q;
  logic                  out_free;
  logic                  issue;
  logic                  spend;
  logic                  load_valid_q;
  rp_dma_uop_t           load_q;

  assign skipping      = skip_q || abort_i[ctx_q] || err_seen_q[ctx_q];
  assign out_free      = !load_valid_q || load_ready_i;
  assign issue         = active && out_free && (skip_rest || credit);
  assign spend         = issue && !skip_rest;

  rp_key_walk u_walk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (take),
    .ctx_i          (uop_i.hdr.ctx),
    .digits_i       (uop_i.digits),
    .group_i        (uop_i.group),
    .positions_i    (positions),
    .window_i       (uop_i.window),
    .skip_i         (skipping),
    .spend_i        (spend),
    .step_i         (issue),
    .active_o       (active),
    .skipping_o     (skip_rest),
    .credit_o       (credit),
    /* verilator lint_off PINCONNECTEMPTY */  // the addresses follow the digit
    .digit_o        (),
    /* verilator lint_on PINCONNECTEMPTY */
    .position_o     (position),
    .last_digit_o   (last_digit),
    .last_position_o(last_position),
    .last_group_o   (last_group),
    .credit_valid_i (credit_i.valid),
    .credit_ctx_i   (credit_i.ctx),
    .credit_count_i (credit_i.count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q         <= '0;
      skip_q        <= 1'b0;
      log_n_q       <= '0;
      digit_bytes_q <= '0;
      p_count_q     <= '0;
      window_q      <= '0;
      window_row_q  <= '0;
      p_offset_q    <= '0;
      limb_bytes_q  <= '0;
      limb_rows_q   <= '0;
      group_addr_q  <= '0;
      digit_addr_q  <= '0;
      limb_offset_q <= '0;
      slot_q        <= '0;
      slot_row_q    <= '0;
    end else if (take) begin
      ctx_q         <= uop_i.hdr.ctx;
      skip_q        <= uop_i.hdr.skip;
      log_n_q       <= uop_i.log_n;
      digit_bytes_q <= uop_i.digit_bytes;
      p_count_q     <= uop_i.p_count;
      window_q      <= uop_i.window;
      window_row_q  <= uop_i.window_row;
      p_offset_q    <= first_p_offset;
      limb_bytes_q  <= OFFSET_W'(1) << (uop_i.log_n + RP_LOG_N_W'(WORD_SHIFT));
      limb_rows_q   <= RP_ROW_W'(1) << (uop_i.log_n - RP_LOG_N_W'(ROW_SHIFT));
      group_addr_q  <= uop_i.addr;
      digit_addr_q  <= uop_i.addr;
      limb_offset_q <= (uop_i.p_count != '0) ? first_p_offset : '0;
      slot_q        <= '0;
      slot_row_q    <= uop_i.window_row;
    end else if (issue) begin
      if (!last_digit) begin
        digit_addr_q <= add_offset(digit_addr_q, digit_bytes_q);
      end else if (!last_position) begin
        digit_addr_q  <= group_addr_q;
        limb_offset_q <= (position + 1'b1 == POS_W'(p_count_q)) ? '0 : limb_offset_q + limb_bytes_q;
      end else begin
        // the digit after the last one of a group starts the next group
        group_addr_q  <= add_offset(digit_addr_q, digit_bytes_q);
        digit_addr_q  <= add_offset(digit_addr_q, digit_bytes_q);
        limb_offset_q <= (p_count_q != '0) ? p_offset_q : '0;
      end

      if (slot_q + 1'b1 == window_q) begin
        slot_q     <= '0;
        slot_row_q <= window_row_q;
      end else begin
        slot_q     <= slot_q + 1'b1;
        slot_row_q <= slot_row_q + limb_rows_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Limb loads to the port
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
      load_q       <= '0;
    end else if (issue) begin
      load_valid_q              <= 1'b1;
      load_q.hdr.ctx            <= ctx_q;
      load_q.hdr.skip           <= skip_rest;
      load_q.hdr.wait_unit      <= UNIT_NONE;
      load_q.hdr.wait_count     <= '0;
      load_q.write              <= 1'b0;
      load_q.addr               <= add_offset(digit_addr_q, limb_offset_q);
      load_q.row                <= slot_row_q;
      load_q.log_n              <= log_n_q;
    end else if (load_ready_i) begin
      load_valid_q <= 1'b0;
    end
  end

  // a load that waits at the port when its context fails goes as a skip
  always_comb begin
    load_o          = load_q;
    load_o.hdr.skip = load_q.hdr.skip || abort_i[load_q.hdr.ctx];
  end

  assign load_valid_o = load_valid_q;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  // Only the first read error of a context is passed on. Its loads still in
  // the port are aborted from then on, ahead of the abort from the command
  // unit.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_seen_q <= '0;
    end else begin
      if (err_i.valid) begin
        err_seen_q[err_i.ctx] <= 1'b1;
      end
      if (take) begin
        err_seen_q[uop_i.hdr.ctx] <= 1'b0;
      end
    end
  end

  always_comb begin
    err_o       = err_i;
    err_o.valid = err_i.valid && !err_seen_q[err_i.ctx];
  end

  assign kill_o = abort_i | err_seen_q;
  assign busy_o = active || load_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [15:0] issued_q;
  logic [15:0] stream_size_q;

  // limb-digits handed to the port for the running stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q      <= '0;
      stream_size_q <= '0;
    end else if (take) begin
      issued_q      <= '0;
      stream_size_q <= 16'(uop_i.digits) * (16'(uop_i.level) + 16'(uop_i.p_count));
    end else if (issue) begin
      issued_q <= issued_q + 1'b1;
    end
  end

  one_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !active && !issue);
  stream_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && last_digit && last_position && last_group |-> issued_q + 1'b1 == stream_size_q);
  stream_not_over :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> issued_q < stream_size_q);
  stream_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> uop_i.window != '0 && uop_i.group != '0 && uop_i.addr[5:0] == '0
             && uop_i.digit_bytes[5:0] == '0
             && uop_i.log_n >= RP_LOG_N_W'(RP_LOG_N_MIN)
             && uop_i.log_n <= RP_LOG_N_W'(CFG.log_n_max));
  load_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_valid_o && !load_ready_i |=> load_valid_o && $stable(
      load_o.addr
  ) && $stable(
      load_o.row
  ) && $stable(
      load_o.hdr.ctx
  ));
`endif

endmodule
