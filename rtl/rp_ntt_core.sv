// =============================================================================
// rp_ntt_core.sv : butterfly issue over the stages of a tile
// =============================================================================

module rp_ntt_core #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type lane_req_t = logic,
    parameter type lane_rsp_t = logic,
    localparam int unsigned RING = rp_ntt_pkg::twf_ring(CFG),
    localparam int unsigned RING_W = $clog2(RING),
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned WIDTH = CFG.word_bits,
    localparam int unsigned LOG_L = $clog2(CFG.lanes),
    localparam int unsigned HALF_W = CFG.lanes * CFG.word_bits,
    localparam int unsigned ADDR_W = rp_ntt_pkg::NTT_LOG_TILE
) (
    input logic clk_i,
    input logic rst_ni,
    // tile to compute
    input rp_ntt_pkg::ntt_tile_t tile_i,
    input logic tile_slot_i,
    input logic tile_ready_i,
    output logic tile_next_o,
    input rp_ntt_pkg::ntt_tile_t follow_tile_i,  // the tile after tile_i
    input logic follow_ready_i,
    input rp_ntt_pkg::ntt_entry_t [rp_ntt_pkg::NTT_QUEUE-1:0] entry_i,
    // twiddles
    input rp_ntt_pkg::ntt_qptr_t build_ptr_i,
    input logic [RING_W-1:0] build_words_i,
    input logic [rp_ntt_pkg::NTT_QUEUE-1:0][RING_W-1:0] base_i,
    output logic tw_re_o,  // read in the next cycle
    output logic [RING_W-1:0] tw_addr_o,
    output logic [LOG_L-1:0] tw_offset_o,
    output logic [LOG_L-1:0] tw_mask_o,
    output logic [2:0] tw_shift_o,
    input logic [LANES-1:0][WIDTH-1:0] tw_i,
    // local buffers
    output logic buf_re_o,
    output logic buf_rslot_o,
    output logic buf_rslot_load_o,
    output logic buf_rslot_next_o,
    output logic [1:0][ADDR_W-1:0] buf_raddr_o,
    output logic buf_we_o,
    output logic buf_wslot_o,
    output logic buf_we_next_o,
    output logic buf_wslot_next_o,
    output logic [1:0][ADDR_W-1:0] buf_waddr_o,
    output logic [1:0][HALF_W-1:0] buf_wdata_o,
    input logic [1:0][1:0][HALF_W-1:0] buf_rdata_i,
    // lanes
    output lane_req_t lane_req_o,
    input lane_rsp_t lane_rsp_i,
    // status
    output logic [1:0] slot_busy_o,
    output logic release_o,
    output logic row_tile_o,
    output rp_ntt_pkg::ntt_qptr_t group_first_o,  // limbs of the release or row tile
    output logic [3:0] group_count_o
);

  import rp_pkg::*;
  import rp_ntt_pkg::*;

  localparam int unsigned LOG_E = $clog2(RP_BANK_BITS / CFG.word_bits);
  localparam int unsigned LOG_RC = $clog2(2 * CFG.lanes);
  localparam int unsigned POS_W = 18;
  localparam twf_layouts_t LAYOUTS = twf_layouts(CFG);

  // ---------------------------------------------------------------------------
  // Operation sequence of a tile: stages outer, half-row pairs inner
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                  slot;
    logic [NTT_HALF_W-1:0] half_a;
    logic [NTT_HALF_W-1:0] half_b;
    logic [2:0]            shift;          // lane pair distance, log2, capped at LOG_L
    logic [2:0]            span;           // half-row distance, log2, when shift = LOG_L
    ntt_qptr_t             limb;
    logic [RING_W-1:0]     word;           // word of the limb table, after next_q
    logic [RING_W-1:0]     word_base;      // first word of the pass or row stage
    logic                  row_pass;
    logic [LOG_L-1:0]      offset;
    logic [LOG_L-1:0]      mask;
    logic                  inv;
    logic                  tile_end;
    logic                  release_limbs;
    ntt_qptr_t             first;
    logic [3:0]            count;
  } op_t;

  logic                        gen_active_q;
  /* verilator lint_off UNUSEDSIGNAL */  // compute uses part of the tile and shape
  ntt_tile_t                   gen_tile_q;
  ntt_shape_t                  gen_shape_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        gen_slot_q;
  logic       [           4:0] gen_stage_q;
  logic       [NTT_HALF_W-1:0] gen_op_q;
  twf_layout_t                 gen_layout_q;
  logic       [    RING_W-1:0] gen_row_word_q;  // first table word of the row stage
  logic       [           4:0] gen_level;
  logic       [    RING_W-1:0] gen_level_words;
  logic       [           4:0] gen_stages;
  logic       [NTT_HALF_W-1:0] gen_ops;
  logic                        gen_last;
  op_t                         gen_op;
  logic                        gen_step;
  logic                        gen_follow;
  logic                        gen_take;
  /* verilator lint_off UNUSEDSIGNAL */  // the generator keeps part of the tile
  ntt_tile_t                   take_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        take_slot;

  /* verilator lint_off UNUSEDSIGNAL */  // the span field travels in the tag from meta1 on
  op_t                         next_q;
  op_t                         op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        next_valid_q;
  logic                        op_valid_q;
  logic                        op_load;
  logic                        fire;

  always_comb begin
    logic [      4:0] log_d;
    logic [      4:0] log_block;
    logic [      4:0] log_groups;
    logic [      4:0] span;
    logic [POS_W-1:0] pos;
    logic [POS_W-1:0] index;
    logic [      4:0] log_mask;
    logic [      4:0] limb_half_w;
    logic [NTT_HALF_W-1:0] local_half;

    gen_stages = gen_tile_q.row_pass ? gen_shape_q.log_n2 : gen_shape_q.log_n1;
    gen_ops    = NTT_HALF_W'(gen_tile_q.count) << gen_shape_q.log_tile_rows;
    gen_last   = (gen_stage_q == gen_stages - 5'd1) && (gen_op_q == gen_ops - 1'b1);

    unique case ({
      gen_tile_q.row_pass, gen_tile_q.inv
    })
      2'b00:   log_d = gen_shape_q.log_n1 + 5'(LOG_E) - 5'd1 - gen_stage_q;
      2'b01:   log_d = 5'(LOG_E) + gen_stage_q;
      2'b10:   log_d = gen_shape_q.log_n2 - 5'd1 - gen_stage_q;
      default: log_d = gen_stage_q;
    endcase

    gen_op       = '0;
    gen_op.slot  = gen_slot_q;
    gen_op.inv   = gen_tile_q.inv;
    gen_op.first = gen_tile_q.first;
    gen_op.count = gen_tile_q.count;
    if (log_d < 5'(LOG_L)) begin
      span          = '0;
      gen_op.shift  = 3'(log_d);
      gen_op.half_a = {gen_op_q[NTT_HALF_W-2:0], 1'b0};
      gen_op.half_b = {gen_op_q[NTT_HALF_W-2:0], 1'b1};
    end else begin
      span = log_d - 5'(LOG_L);
      gen_op.shift = 3'(LOG_L);
      gen_op.half_a = ((gen_op_q >> span) << (span + 5'd1))
                    | (gen_op_q & ((NTT_HALF_W'(1) << span) - 1'b1));
      gen_op.half_b = gen_op.half_a | (NTT_HALF_W'(1) << span);
    end
    gen_op.span = 3'(span);

    // limb of the pair and the element position of its first half-row
    limb_half_w = gen_shape_q.log_tile_rows + 5'd1;
    gen_op.limb = gen_tile_q.first + ntt_qptr_t'(gen_op.half_a >> limb_half_w);
    pos         = (POS_W'(gen_tile_q.index) << (limb_half_w + 5'(LOG_L)))
                + ((POS_W'(gen_op.half_a) & ((POS_W'(1) << limb_half_w) - 1'b1)) << LOG_L);

    // twiddle index = groups + (position within the block >> log2(2d)), then a
    // lane-dependent part (i >> shift) & mask; the sum has no carries, so it
    // is written as an OR to keep an adder off the table word path
    log_block = gen_tile_q.row_pass ? gen_shape_q.log_n : gen_shape_q.log_n1 + 5'(LOG_E);
    log_groups = log_block - log_d - 5'd1;
    index      = (POS_W'(1) << log_groups)
               | ((pos & ((POS_W'(1) << log_block) - 1'b1)) >> (log_d + 5'd1));
    log_mask   = (5'(LOG_L) - 5'(gen_op.shift) < log_groups) ? 5'(LOG_L) - 5'(gen_op.shift)
                                                               : log_groups;
    gen_op.mask = LOG_L'((POS_W'(1) << log_mask) - 1'b1);
    gen_op.offset = index[LOG_L-1:0];

    // word of the limb table: a row tile has a slice of each level, the column
    // pass reads the column words
    local_half = gen_op.half_a & ((NTT_HALF_W'(1) << limb_half_w) - 1'b1);
    gen_level = log_groups;
    gen_op.row_pass = gen_tile_q.row_pass;
    if (gen_tile_q.row_pass) begin
      gen_op.word_base = gen_row_word_q;
      gen_op.word      = RING_W'(POS_W'(local_half) >> (log_d + 5'd1));
    end else begin
      gen_op.word_base = gen_tile_q.inv ? RING_W'(gen_layout_q.row_words) : '0;
      gen_op.word      = RING_W'(index >> LOG_L);
    end

    // words of this stage in the row tile, below low only the copy of word 0
    if (gen_tile_q.inv) begin
      gen_level_words = (gen_level >= 5'(LOG_L)) ? RING_W'(twf_level_words(gen_layout_q, gen_level))
                                                 : '0;
    end else if (gen_level >= 5'(LOG_L)) begin
      gen_level_words = RING_W'(twf_level_words(gen_layout_q, gen_level));
    end else begin
      gen_level_words = RING_W'(gen_level == 5'(LOG_L - 1));
    end

    gen_op.tile_end = gen_last;
    gen_op.release_limbs = gen_last && gen_tile_q.last;
  end

  // next_q holds the operation after op_q, so that its table address can be
  // summed a cycle before it moves into op_q
  // The following tile is taken with the last operation of a tile, so that the
  // issue runs on without a gap when that tile has already landed.
  assign op_load     = next_valid_q && (!op_valid_q || fire);
  assign gen_step    = gen_active_q && (!next_valid_q || op_load);
  assign tile_next_o = gen_step && gen_last;
  assign gen_follow  = tile_next_o && follow_ready_i;
  assign gen_take    = (!gen_active_q && tile_ready_i) || gen_follow;
  assign take_tile   = gen_active_q ? follow_tile_i : tile_i;
  assign take_slot   = gen_active_q ? !gen_slot_q : tile_slot_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_active_q <= 1'b0;
      gen_stage_q  <= '0;
      gen_op_q     <= '0;
      next_valid_q <= 1'b0;
      op_valid_q   <= 1'b0;
    end else begin
      if (!gen_active_q) begin
        if (tile_ready_i) begin
          gen_active_q <= 1'b1;
          gen_stage_q  <= '0;
          gen_op_q     <= '0;
        end
      end else if (gen_step) begin
        if (gen_last) begin
          gen_active_q <= follow_ready_i;
          gen_stage_q  <= '0;
          gen_op_q     <= '0;
        end else if (gen_op_q == gen_ops - 1'b1) begin
          gen_op_q    <= '0;
          gen_stage_q <= gen_stage_q + 5'd1;
        end else begin
          gen_op_q <= gen_op_q + 1'b1;
        end
      end
      if (gen_step) begin
        next_valid_q <= 1'b1;
      end else if (op_load) begin
        next_valid_q <= 1'b0;
      end
      if (op_load) begin
        op_valid_q <= 1'b1;
      end else if (fire) begin
        op_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_take) begin
      gen_tile_q     <= take_tile;
      gen_slot_q     <= take_slot;
      gen_shape_q    <= ntt_shape(take_tile.log_n, 5'(LOG_RC), 5'(LOG_E));
      gen_layout_q   <= LAYOUTS[take_tile.log_n];
      gen_row_word_q <= (take_tile.inv ? '0 : RING_W'(LAYOUTS[take_tile.log_n].col_words))
                      + RING_W'(32'(take_tile.index) * 32'(LAYOUTS[take_tile.log_n].tile_words));
    end else if (gen_step && !gen_last && (gen_op_q == gen_ops - 1'b1)) begin
      gen_row_word_q <= gen_row_word_q + gen_level_words;
    end
    if (gen_step) begin
      next_q <= gen_op;
    end
    if (op_load) begin
      op_q      <= next_q;
      op_q.word <= next_q.word_base + next_q.word;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: operands free and twiddle word built
  // ---------------------------------------------------------------------------

  logic       [1:0][2*NTT_TILE-1:0] pending_q;
  logic                             operands_free;
  logic                             twiddle_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // set and prime only
  ntt_entry_t                       op_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign op_entry = entry_i[op_q.limb[NTT_QUEUE_W-1:0]];
  assign operands_free = !pending_q[op_q.slot][op_q.half_a] && !pending_q[op_q.slot][op_q.half_b];
  assign twiddle_ready = ntt_before(
      op_q.limb, build_ptr_i
  ) || ((op_q.limb == build_ptr_i) && (op_q.word < build_words_i));
  assign fire = op_valid_q && operands_free && twiddle_ready;

  assign buf_re_o = fire;
  assign buf_rslot_o = op_q.slot;
  assign buf_rslot_load_o = op_load;
  assign buf_rslot_next_o = next_q.slot;
  always_comb begin
    buf_raddr_o               = '0;
    buf_raddr_o[^op_q.half_a] = op_q.half_a[NTT_HALF_W-1:1];
    buf_raddr_o[^op_q.half_b] = op_q.half_b[NTT_HALF_W-1:1];
  end

  // The table is read in every cycle that holds an operation, from address
  // registers that load with op_q, so that the read needs no cycle after
  // fire. A held operation reloads its address, because its limb base may be
  // set only after the operation was generated.
  function automatic logic [RING_W-1:0] ring_address(logic [RING_W-1:0] base,
                                                     logic [RING_W-1:0] word_base,
                                                     logic [RING_W-1:0] word);
    logic [RING_W+1:0] sum;
    sum = (RING_W + 2)'(base) + (RING_W + 2)'(word_base) + (RING_W + 2)'(word);
    return (32'(sum) >= RING) ? RING_W'(32'(sum) - RING) : RING_W'(sum);
  endfunction

  assign tw_re_o       = op_load || (op_valid_q && !fire);
  assign tw_addr_o     = op_load ? ring_address(base_i[next_q.limb[NTT_QUEUE_W-1:0]], next_q.word_base,
                                                next_q.word)
                                 : ring_address(base_i[op_q.limb[NTT_QUEUE_W-1:0]], '0, op_q.word);
  assign tw_offset_o   = op_q.offset;
  assign tw_mask_o     = op_q.mask;
  assign tw_shift_o    = op_q.shift;

  assign release_o     = fire && op_q.release_limbs;
  assign row_tile_o    = fire && op_q.tile_end && op_q.row_pass;
  assign group_first_o = op_q.first;
  assign group_count_o = op_q.count;

  // ---------------------------------------------------------------------------
  // Operand pipeline to the lanes
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                  valid;
    logic                  slot;
    logic                  parity_a;
    logic [NTT_HALF_W-1:0] half_a;
    logic [2:0]            shift;
    logic [2:0]            span;
    logic                  inv;
    logic [RP_SET_W-1:0]   set;
    logic [RP_PRIME_W-1:0] prime;
  } meta_t;

  meta_t                          meta1_q;
  meta_t                          meta2_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the bank parity is needed at the buffer only
  meta_t                          meta3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [2*LANES-1:0][WIDTH-1:0] window;
  logic  [  LANES-1:0][WIDTH-1:0] lane_a;
  logic  [  LANES-1:0][WIDTH-1:0] lane_b;
  logic  [  LANES-1:0][WIDTH-1:0] twiddle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta1_q <= '0;
      meta2_q <= '0;
      meta3_q <= '0;
    end else begin
      meta1_q.valid    <= fire;
      meta1_q.slot     <= op_q.slot;
      meta1_q.parity_a <= ^op_q.half_a;
      meta1_q.half_a   <= op_q.half_a;
      meta1_q.shift    <= op_q.shift;
      meta1_q.span     <= op_q.span;
      meta1_q.inv      <= op_q.inv;
      meta1_q.set      <= op_entry.set;
      meta1_q.prime    <= op_entry.prime;
      meta2_q          <= meta1_q;
      meta3_q          <= meta2_q;
    end
  end

  assign window = {
    buf_rdata_i[meta1_q.slot][!meta1_q.parity_a], buf_rdata_i[meta1_q.slot][meta1_q.parity_a]
  };

  always_ff @(posedge clk_i) begin
    twiddle_q <= tw_i;
  end

  // ---------------------------------------------------------------------------
  // Results back to the buffer
  // ---------------------------------------------------------------------------

  logic                             rsp_valid_q;
  logic [          15:0]            rsp_tag_q;
  logic                             wb_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // owner and spare bits of the tag
  logic [          15:0]            wb_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   2*LANES-1:0][WIDTH-1:0] wb_window;
  logic [NTT_HALF_W-1:0]            wb_half_a;
  logic [NTT_HALF_W-1:0]            wb_half_b;
  logic                             wb_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      wb_valid_q  <= 1'b0;
    end else begin
      rsp_valid_q <= lane_rsp_i.valid && lane_rsp_i.tag[15];
      wb_valid_q  <= rsp_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_tag_q <= lane_rsp_i.tag;
    wb_tag_q  <= rsp_tag_q;
  end

  rp_ntt_perm #(
      .WIDTH(WIDTH),
      .LANES(LANES)
  ) u_perm (
      .clk_i    (clk_i),
      .window_i (window),
      .gather_i (meta1_q.shift),
      .a_o      (lane_a),
      .b_o      (lane_b),
      .x_i      (lane_rsp_i.x),
      .y_i      (lane_rsp_i.y),
      .scatter_i(lane_rsp_i.tag[7:5]),
      .window_o (wb_window)
  );

  // tag: 15 ours, 14 slot, 13:8 first half-row, 7:5 shift, 4:2 span
  assign wb_slot = wb_tag_q[14];
  assign wb_half_a = wb_tag_q[13:8];
  assign wb_half_b = (wb_tag_q[7:5] == 3'(LOG_L)) ? wb_half_a | (NTT_HALF_W'(1) << wb_tag_q[4:2])
                                                   : wb_half_a | NTT_HALF_W'(1);

  assign buf_we_o = wb_valid_q;
  assign buf_wslot_o = wb_slot;
  assign buf_we_next_o = rsp_valid_q;
  assign buf_wslot_next_o = rsp_tag_q[14];
  always_comb begin
    buf_waddr_o             = '0;
    buf_wdata_o             = '0;
    buf_waddr_o[^wb_half_a] = wb_half_a[NTT_HALF_W-1:1];
    buf_waddr_o[^wb_half_b] = wb_half_b[NTT_HALF_W-1:1];
    buf_wdata_o[^wb_half_a] = wb_window[LANES-1:0];
    buf_wdata_o[^wb_half_b] = wb_window[2*LANES-1:LANES];
  end

  // ---------------------------------------------------------------------------
  // Lane request
  // ---------------------------------------------------------------------------

  always_comb begin
    lane_req_o       = '0;
    lane_req_o.valid = meta3_q.valid;
    lane_req_o.op    = meta3_q.inv ? LOP_GS : LOP_CT;
    lane_req_o.set   = meta3_q.set;
    lane_req_o.prime = meta3_q.prime;
    lane_req_o.tag   = {1'b1, meta3_q.slot, meta3_q.half_a, meta3_q.shift, meta3_q.span, 2'b00};
    lane_req_o.a     = lane_a;
    lane_req_o.b     = lane_b;
    lane_req_o.c     = twiddle_q;
  end

  // ---------------------------------------------------------------------------
  // Scoreboard of half-rows in flight
  // ---------------------------------------------------------------------------

  logic [1:0][7:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      outstanding_q <= '0;
    end else begin
      if (wb_valid_q) begin
        pending_q[wb_slot][wb_half_a] <= 1'b0;
        pending_q[wb_slot][wb_half_b] <= 1'b0;
      end
      if (fire) begin
        pending_q[op_q.slot][op_q.half_a] <= 1'b1;
        pending_q[op_q.slot][op_q.half_b] <= 1'b1;
      end
      for (int unsigned slot = 0; slot < 2; slot++) begin
        outstanding_q[slot] <= outstanding_q[slot]
                             + 8'(fire && (op_q.slot == 1'(slot)))
                             - 8'(wb_valid_q && (wb_slot == 1'(slot)));
      end
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_busy
    assign slot_busy_o[slot] = (outstanding_q[slot] != '0)
                             || (op_valid_q && (op_q.slot == 1'(slot)))
                             || (next_valid_q && (next_q.slot == 1'(slot)))
                             || (gen_active_q && (gen_slot_q == 1'(slot)));
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [RING_W-1:0] read_addr_q;

  always_ff @(posedge clk_i) begin
    read_addr_q <= tw_addr_o;
  end

  twiddle_never_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> twiddle_ready);
  no_double_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire |-> !pending_q[op_q.slot][op_q.half_a] && !pending_q[op_q.slot][op_q.half_b]);
  writeback_of_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_valid_q |-> pending_q[wb_slot][wb_half_a] && pending_q[wb_slot][wb_half_b]);
  pair_in_two_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_q |-> (^op_q.half_a) != (^op_q.half_b));
  pair_in_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gen_step |-> (32'(gen_op.half_b) < (32'(gen_op.count) << (gen_shape_q.log_tile_rows + 5'd1))))
  else
    $error(
        "pair %0d %0d count %0d rows 2^%0d",
        gen_op.half_a,
        gen_op.half_b,
        gen_op.count,
        gen_shape_q.log_tile_rows
    );
  twiddle_read_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire |-> (read_addr_q == ring_address(base_i[op_q.limb[NTT_QUEUE_W-1:0]], '0, op_q.word)));
  taken_slot_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gen_take |-> (outstanding_q[take_slot] == '0) && (pending_q[take_slot] == '0));
  follow_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gen_follow |=> gen_active_q && (gen_stage_q == '0) && (gen_op_q == '0));
  outstanding_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_valid_q |-> (outstanding_q[wb_slot] != '0));
  logic [RP_LANE_LAT-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[RP_LANE_LAT-2:0], lane_req_o.valid};
    end
  end

  lane_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lane_rsp_i.valid && lane_rsp_i.tag[15]) == issued_q[RP_LANE_LAT-1]);
`endif

endmodule
