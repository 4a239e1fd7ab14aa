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
  localparam int unsigned CREDIT_W = 9;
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

  function automatic logic [COUNT_W-1:0] smaller(logic [COUNT_W-1:0] left,
                                                 logic [COUNT_W-1:0] right);
    return (left < right) ? left : right;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream intake
  // ---------------------------------------------------------------------------

  logic                  active_q;
  logic [  RP_CTX_W-1:0] ctx_q;
  logic                  skip_q;
  logic [RP_LOG_N_W-1:0] log_n_q;
  logic [          31:0] digit_bytes_q;
  logic [   COUNT_W-1:0] p_count_q;
  logic [     POS_W-1:0] positions_q;
  logic [   COUNT_W-1:0] group_q;
  logic [           7:0] window_q;
  logic [  RP_ROW_W-1:0] window_row_q;
  logic [  OFFSET_W-1:0] p_offset_q;
  logic [  OFFSET_W-1:0] limb_bytes_q;
  logic [  RP_ROW_W-1:0] limb_rows_q;
  logic                  take;
  logic [   COUNT_W-1:0] first_size;
  logic [  OFFSET_W-1:0] first_p_offset;
  logic [  RP_CTX-1:0]   err_seen_q;

  assign uop_ready_o    = !active_q;
  assign take           = uop_valid_i && uop_ready_o;
  assign first_size     = smaller(uop_i.digits, uop_i.group);
  assign first_p_offset = OFFSET_W'(uop_i.key_level) << (uop_i.log_n + RP_LOG_N_W'(WORD_SHIFT));

  // ---------------------------------------------------------------------------
  // Walk over the limb-digits
  // ---------------------------------------------------------------------------
  // Digit by digit inside a position, position by position inside a group.
  // digit_addr_q points at the current digit of key limb 0, limb_offset_q
  // adds the key limb of the position.

  logic [   COUNT_W-1:0] digit_q;
  logic [   COUNT_W-1:0] size_q;
  logic [   COUNT_W-1:0] rest_q;
  logic [     POS_W-1:0] position_q;
  logic [ RP_ADDR_W-1:0] group_addr_q;
  logic [ RP_ADDR_W-1:0] digit_addr_q;
  logic [  OFFSET_W-1:0] limb_offset_q;
  logic [           7:0] slot_q;
  logic [  RP_ROW_W-1:0] slot_row_q;
  logic [  CREDIT_W-1:0] credit_q;
  logic                  skipping;
  logic                  out_free;
  logic                  issue;
  logic                  spend;
  logic                  last_digit;
  logic                  last_position;
  logic                  last_group;
  logic [   COUNT_W-1:0] next_size;
  logic [  CREDIT_W-1:0] credit_add;
  logic                  load_valid_q;
  rp_dma_uop_t           load_q;

  assign skipping      = skip_q || abort_i[ctx_q] || err_seen_q[ctx_q];
  assign out_free      = !load_valid_q || load_ready_i;
  assign issue         = active_q && out_free && (skipping || (credit_q != '0));
  assign spend         = issue && !skipping;
  assign last_digit    = (digit_q + 1'b1 == size_q);
  assign last_position = (position_q + 1'b1 == positions_q);
  assign last_group    = (rest_q == '0);
  assign next_size     = smaller(rest_q, group_q);
  // skipped inner products return credits while the stream skips; they are dropped to keep the bound
  assign credit_add    = (active_q && !skipping && credit_i.valid && (credit_i.ctx == ctx_q))
                       ? CREDIT_W'(credit_i.count) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      ctx_q         <= '0;
      skip_q        <= 1'b0;
      log_n_q       <= '0;
      digit_bytes_q <= '0;
      p_count_q     <= '0;
      positions_q   <= '0;
      group_q       <= '0;
      window_q      <= '0;
      window_row_q  <= '0;
      p_offset_q    <= '0;
      limb_bytes_q  <= '0;
      limb_rows_q   <= '0;
      digit_q       <= '0;
      size_q        <= '0;
      rest_q        <= '0;
      position_q    <= '0;
      group_addr_q  <= '0;
      digit_addr_q  <= '0;
      limb_offset_q <= '0;
      slot_q        <= '0;
      slot_row_q    <= '0;
      credit_q      <= '0;
    end else if (take) begin
      active_q      <= (uop_i.digits != '0) && ((uop_i.level + uop_i.p_count) != '0);
      ctx_q         <= uop_i.hdr.ctx;
      skip_q        <= uop_i.hdr.skip;
      log_n_q       <= uop_i.log_n;
      digit_bytes_q <= uop_i.digit_bytes;
      p_count_q     <= uop_i.p_count;
      positions_q   <= POS_W'(uop_i.level) + POS_W'(uop_i.p_count);
      group_q       <= uop_i.group;
      window_q      <= uop_i.window;
      window_row_q  <= uop_i.window_row;
      p_offset_q    <= first_p_offset;
      limb_bytes_q  <= OFFSET_W'(1) << (uop_i.log_n + RP_LOG_N_W'(WORD_SHIFT));
      limb_rows_q   <= RP_ROW_W'(1) << (uop_i.log_n - RP_LOG_N_W'(ROW_SHIFT));
      digit_q       <= '0;
      size_q        <= first_size;
      rest_q        <= uop_i.digits - first_size;
      position_q    <= '0;
      group_addr_q  <= uop_i.addr;
      digit_addr_q  <= uop_i.addr;
      limb_offset_q <= (uop_i.p_count != '0) ? first_p_offset : '0;
      slot_q        <= '0;
      slot_row_q    <= uop_i.window_row;
      credit_q      <= CREDIT_W'(uop_i.window);
    end else begin
      credit_q <= credit_q - CREDIT_W'(spend) + credit_add;

      if (issue) begin
        if (!last_digit) begin
          digit_q      <= digit_q + 1'b1;
          digit_addr_q <= add_offset(digit_addr_q, digit_bytes_q);
        end else if (!last_position) begin
          digit_q       <= '0;
          position_q    <= position_q + 1'b1;
          digit_addr_q  <= group_addr_q;
          limb_offset_q <= (position_q + 1'b1 == POS_W'(p_count_q)) ? '0
                         : limb_offset_q + limb_bytes_q;
        end else begin
          // the digit after the last one of a group starts the next group
          digit_q       <= '0;
          position_q    <= '0;
          group_addr_q  <= add_offset(digit_addr_q, digit_bytes_q);
          digit_addr_q  <= add_offset(digit_addr_q, digit_bytes_q);
          limb_offset_q <= (p_count_q != '0) ? p_offset_q : '0;
          size_q        <= next_size;
          rest_q        <= rest_q - next_size;
          active_q      <= !last_group;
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
      load_q.hdr.skip           <= skipping;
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
  assign busy_o = active_q || load_valid_q;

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

  credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q |-> credit_q <= CREDIT_W'(window_q));
  credit_spent_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spend |-> credit_q != '0);
  one_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !active_q && !issue);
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
