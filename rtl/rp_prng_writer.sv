// =============================================================================
// rp_prng_writer.sv : in-order chunk pick-up and window row writes
// =============================================================================

module rp_prng_writer #(
  parameter rp_pkg::rp_cfg_t CFG        = rp_pkg::RP_CFG_W64_FULL,
  parameter int unsigned     SLOTS      = 12,
  parameter int unsigned     SEQ_W      = 7,
  parameter type             spad_req_t = logic,
  parameter type             spad_rsp_t = logic
) (
  input  logic                                                             clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic                                                             rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                                             start_i,
  input  logic                                                             clear_i,
  input  logic [                                      rp_pkg::RP_CTX_W-1:0] ctx_i,
  input  logic [                                    rp_pkg::RP_LOG_N_W-1:0] log_n_i,
  input  logic [                                                       7:0] window_i,
  input  logic [                                      rp_pkg::RP_ROW_W-1:0] window_row_i,
  input  logic [                                                 SLOTS-1:0] full_i,
  /* verilator lint_off UNUSEDSIGNAL */  // a row of two chunks takes only complete ones
  input  logic [         SLOTS-1:0][$clog2(rp_pkg::RP_PRNG_CHUNK+1)-1:0] fill_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [                                    SLOTS-1:0][SEQ_W-1:0] seq_i,
  input  logic [SLOTS-1:0][rp_pkg::RP_PRNG_CHUNK-1:0][CFG.word_bits-1:0] chunk_i,
  output logic [                                                 SLOTS-1:0] release_o,
  output spad_req_t                                                        spad_req_o,
  /* verilator lint_off UNUSEDSIGNAL */  // a write port reads only the grant
  input  spad_rsp_t                                                        spad_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                                             done_o,
  output logic                                                             pending_o
);

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned WIDTH = CFG.word_bits;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned LOG_BANKS = rp_log_banks(CFG);
  localparam int unsigned ROW_COEFS = rp_row_coefs(CFG);
  localparam int unsigned LOG_ROW_COEFS = rp_clog2(ROW_COEFS);
  localparam int unsigned CHUNK = RP_PRNG_CHUNK;
  localparam int unsigned CHUNKS_PER_ROW = (ROW_COEFS > CHUNK) ? ROW_COEFS / CHUNK : 1;
  localparam int unsigned ROWS_PER_CHUNK = (ROW_COEFS < CHUNK) ? CHUNK / ROW_COEFS : 1;
  localparam int unsigned PART_W = (ROWS_PER_CHUNK > 1) ? rp_clog2(ROWS_PER_CHUNK) : 1;
  localparam int unsigned PART_COEFS = (ROW_COEFS < CHUNK) ? ROW_COEFS : CHUNK;
  localparam int unsigned LOG_WORD_COEFS = rp_clog2(rp_coef_per_word(CFG));
  localparam int unsigned BANK_AW = rp_bank_aw(CFG);
  localparam int unsigned ROW_W = RP_ROW_W;
  localparam int unsigned FILL_W = rp_clog2(CHUNK + 1);
  localparam bit EARLY = (ROWS_PER_CHUNK > 1);

  typedef logic [BANKS-1:0][RP_BANK_BITS-1:0] row_data_t;

  // ---------------------------------------------------------------------------
  // Stream geometry
  // ---------------------------------------------------------------------------

  logic [ROW_W-1:0]      rows_per_limb_q;
  logic [RP_LOG_N_W-1:0] log_w2_q;
  logic [          7:0]  window_q;
  logic [ROW_W-1:0]      window_row_q;
  logic [RP_CTX_W-1:0]   ctx_q;

  // log2 of the bank words of a matrix row
  function automatic logic [RP_LOG_N_W-1:0] log_w2_of(logic [RP_LOG_N_W-1:0] log_n);
    logic [RP_LOG_N_W-1:0] half;
    half = (log_n + 1'b1) >> 1;
    if (half < RP_LOG_N_W'(LOG_ROW_COEFS)) begin
      half = RP_LOG_N_W'(LOG_ROW_COEFS);
    end
    return half - RP_LOG_N_W'(LOG_WORD_COEFS);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_per_limb_q <= '0;
      log_w2_q        <= '0;
      window_q        <= '0;
      window_row_q    <= '0;
      ctx_q           <= '0;
    end else if (start_i) begin
      rows_per_limb_q <= ROW_W'(1) << (log_n_i - RP_LOG_N_W'(LOG_ROW_COEFS));
      log_w2_q        <= log_w2_of(log_n_i);
      window_q        <= window_i;
      window_row_q    <= window_row_i;
      ctx_q           <= ctx_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder pick-up
  // ---------------------------------------------------------------------------

  logic [SEQ_W-1:0]  head_seq_q;
  logic [PART_W-1:0] part_q;
  logic [ROW_W-1:0]  limb_row_q;
  logic [ROW_W-1:0]  slot_base_q;
  logic [      7:0]  slot_q;

  logic [CHUNKS_PER_ROW-1:0][SLOTS-1:0] hit;
  logic [CHUNKS_PER_ROW-1:0]            ready;
  logic                                 fetch;
  logic                                 part_last;
  logic                                 limb_last;

  logic             started_q;
  logic [SLOTS-1:0] sampled;

  // Once a stream is under way, the rows of a head chunk still being sampled
  // are taken as their words arrive, so a late chunk costs only the cycles by
  // which its last row is late. The last row waits for the complete chunk,
  // which releases the buffer. The first chunk of a stream is taken whole.
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      sampled[slot] = EARLY && started_q && !part_last
          && (fill_i[slot] >= FILL_W'((32'(part_q) + 1) * PART_COEFS));
    end
  end

  always_comb begin
    for (int unsigned part = 0; part < CHUNKS_PER_ROW; part++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        hit[part][slot] = (full_i[slot] || sampled[slot]) && (seq_i[slot] == head_seq_q + SEQ_W'(part));
      end
      ready[part] = |hit[part];
    end
  end

  logic      row_valid_q;
  row_data_t row_data_q;
  logic      row_last_q;
  logic [ROW_W-1:0] row_index_q;
  logic [BANK_AW-1:0] row_addr_q;
  logic      row_take;

  assign part_last = (part_q == PART_W'(ROWS_PER_CHUNK - 1));
  assign limb_last = (limb_row_q == rows_per_limb_q - 1'b1);
  assign fetch     = (&ready) && !clear_i && (!row_valid_q || row_take);

  always_comb begin
    release_o = '0;
    if (fetch && part_last) begin
      for (int unsigned part = 0; part < CHUNKS_PER_ROW; part++) begin
        release_o = release_o | hit[part];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (start_i || clear_i) begin
      started_q <= 1'b0;
    end else if (fetch) begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_seq_q  <= '0;
      part_q      <= '0;
      limb_row_q  <= '0;
      slot_base_q <= '0;
      slot_q      <= '0;
    end else if (start_i) begin
      head_seq_q  <= '0;
      part_q      <= '0;
      limb_row_q  <= '0;
      slot_base_q <= window_row_i;
      slot_q      <= '0;
    end else if (fetch) begin
      part_q <= part_last ? '0 : part_q + 1'b1;
      if (part_last) begin
        head_seq_q <= head_seq_q + SEQ_W'(CHUNKS_PER_ROW);
      end
      if (limb_last) begin
        limb_row_q <= '0;
        if (slot_q == window_q - 1'b1) begin
          slot_q      <= '0;
          slot_base_q <= window_row_q;
        end else begin
          slot_q      <= slot_q + 1'b1;
          slot_base_q <= slot_base_q + rows_per_limb_q;
        end
      end else begin
        limb_row_q <= limb_row_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row assembly
  // ---------------------------------------------------------------------------

  row_data_t picked;

  always_comb begin
    picked = '0;
    for (int unsigned part = 0; part < CHUNKS_PER_ROW; part++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int unsigned coef = 0; coef < PART_COEFS; coef++) begin
          if (hit[part][slot]) begin
            picked[(part*PART_COEFS+coef)*WIDTH/RP_BANK_BITS][((part*PART_COEFS+coef)*WIDTH)%RP_BANK_BITS+:WIDTH]
                |= chunk_i[slot][32'(part_q)*PART_COEFS+coef];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_last_q  <= 1'b0;
      row_index_q <= '0;
      row_addr_q  <= '0;
    end else if (clear_i) begin
      row_valid_q <= 1'b0;
    end else if (fetch) begin
      row_valid_q <= 1'b1;
      row_last_q  <= limb_last;
      row_index_q <= limb_row_q;
      row_addr_q  <= BANK_AW'(slot_base_q + limb_row_q);
    end else if (row_take) begin
      row_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      row_data_q <= picked;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank placement and request
  // ---------------------------------------------------------------------------

  logic [LOG_BANKS-1:0] mask;
  row_data_t            placed;

  // word w of sweep row r goes to bank w xor the sweep mask of r, one swap level per mask bit
  always_comb begin
    logic [ROW_W+LOG_BANKS-1:0] first_word;
    row_data_t                  level;
    first_word = (ROW_W + LOG_BANKS)'(row_index_q) << LOG_BANKS;
    mask       = LOG_BANKS'(first_word >> log_w2_q);
    level      = row_data_q;
    for (int unsigned bit_index = 0; bit_index < LOG_BANKS; bit_index++) begin
      row_data_t swapped;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        swapped[bank] = level[bank^(1<<bit_index)];
      end
      if (mask[bit_index]) begin
        level = swapped;
      end
    end
    placed = level;
  end

  logic      out_valid_q;
  logic      out_last_q;
  row_data_t out_data_q;
  logic [BANK_AW-1:0] out_addr_q;
  logic      granted;

  assign granted  = out_valid_q && spad_rsp_i.gnt;
  assign row_take = row_valid_q && (!out_valid_q || granted);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_addr_q  <= '0;
    end else if (row_take && !clear_i) begin
      out_valid_q <= 1'b1;
      out_last_q  <= row_last_q;
      out_addr_q  <= row_addr_q;
    end else if (granted) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_take) begin
      out_data_q <= placed;
    end
  end

  always_comb begin
    spad_req_o       = '0;
    spad_req_o.valid = out_valid_q;
    spad_req_o.write = 1'b1;
    spad_req_o.ctx   = ctx_q;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      spad_req_o.addr[bank]  = out_addr_q;
      spad_req_o.wdata[bank] = out_data_q[bank];
    end
  end

  assign done_o    = granted && out_last_q;
  assign pending_o = out_valid_q || row_valid_q;

`ifndef SYNTHESIS
  held_until_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_q && !spad_rsp_i.gnt) |=> (out_valid_q && $stable(out_addr_q) && $stable(out_data_q)));

  for (genvar part = 0; part < CHUNKS_PER_ROW; part++) begin : g_unique
    one_chunk_per_seq :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit[part]));
  end

  // rows of a limb-digit are granted once each, in order
  logic [ROW_W-1:0] granted_rows_q;
  logic [ROW_W-1:0] out_index_q;

  always_ff @(posedge clk_i) begin
    if (row_take) begin
      out_index_q <= row_index_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_rows_q <= '0;
    end else if (start_i || clear_i) begin
      granted_rows_q <= '0;
    end else if (granted) begin
      granted_rows_q <= out_last_q ? '0 : granted_rows_q + 1'b1;
    end
  end

  one_write_per_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (granted && !clear_i) |-> (granted_rows_q == out_index_q));

  last_row_of_limb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (granted && out_last_q && !clear_i) |-> (granted_rows_q == rows_per_limb_q - 1'b1));

  // a row of a chunk still being sampled holds sampled words only, and the
  // later rows of that chunk come from the same slot
  logic [SLOTS-1:0] head_slot_q;

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      head_slot_q <= hit[0];
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_sampled
    sampled_rows_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fetch && hit[0][slot] && !full_i[slot]) |->
        (EARLY && !part_last && (fill_i[slot] >= FILL_W'((32'(part_q) + 1) * PART_COEFS))));
  end

  head_stays_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fetch && part_q != '0 && !start_i) |-> (hit[0] == head_slot_q));

  window_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fetch && !start_i) |-> (slot_q < window_q));
`endif

endmodule
