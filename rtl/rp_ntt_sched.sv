// =============================================================================
// rp_ntt_sched.sv : limb grouping and tile order of the passes
// =============================================================================

module rp_ntt_sched #(
    parameter  rp_pkg::rp_cfg_t CFG    = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned     RING_W = $clog2(rp_ntt_pkg::twf_ring(CFG))
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  rp_ntt_pkg::ntt_entry_t [rp_ntt_pkg::NTT_QUEUE-1:0] entry_i,
    input  rp_ntt_pkg::ntt_qptr_t                              tail_i,
    input  logic                                               incoming_i,
    output logic                                               skip_o,
    output rp_ntt_pkg::ntt_qptr_t                              skip_limb_o,
    input  rp_ntt_pkg::ntt_qptr_t                              build_ptr_i,
    input  logic                   [               RING_W-1:0] build_words_i,
    input  logic                                               want_i,
    output logic                                               push_o,
    output rp_ntt_pkg::ntt_tile_t                              tile_o
);

  import rp_pkg::*;
  import rp_ntt_pkg::*;

  localparam int unsigned LOG_E = $clog2(RP_BANK_BITS / CFG.word_bits);
  localparam int unsigned LOG_RC = $clog2(2 * CFG.lanes);
  localparam twf_layouts_t LAYOUTS = twf_layouts(CFG);

  // ---------------------------------------------------------------------------
  // Groups: consecutive independent limbs of one shape
  // ---------------------------------------------------------------------------
  // The first pass of the next group runs its first tile between the two
  // passes of the previous group, so the previous group's first-pass stores
  // drain while the lanes stay busy. That reorder needs the groups to touch
  // disjoint destination rows, and the later one to read none of the earlier
  // one's destination rows.

  typedef struct packed {
    ntt_qptr_t   first;
    logic [3:0]  count;
    logic [3:0]  limit;
    logic        inv;
    logic [4:0]  log_n;
    logic [7:0]  tiles;
    logic [7:0]  next;
    logic [16:0] src_lo;
    logic [16:0] src_hi;
    logic [16:0] dst_lo;
    logic [16:0] dst_hi;
  } group_t;

  typedef enum logic [1:0] {
    SCHED_FORM,
    SCHED_FIRST,
    SCHED_SECOND
  } sched_state_e;

  sched_state_e        state_q;
  group_t              cur_q;  // first pass in progress or forming
  logic                cur_valid_q;
  logic                forming_q;
  group_t              prev_q;  // first pass done, second pass to run
  logic                prev_valid_q;
  ntt_qptr_t           ptr_q;
  logic         [16:0] last_lo_q;  // rows written by the tile last pushed
  logic         [16:0] last_hi_q;
  ntt_qptr_t           last_first_q;  // its group and pass
  logic                last_second_q;

  /* verilator lint_off UNUSEDSIGNAL */  // grouping reads a few fields of each
  ntt_entry_t          entry;
  ntt_shape_t          shape;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                present;
  logic         [16:0] rows;
  logic         [16:0] src_lo;
  logic         [16:0] src_hi;
  logic         [16:0] dst_lo;
  logic         [16:0] dst_hi;
  logic                clash;
  logic                fits;

  function automatic logic overlap(logic [16:0] a_lo, logic [16:0] a_hi, logic [16:0] b_lo,
                                   logic [16:0] b_hi);
    return (a_lo < b_hi) && (b_lo < a_hi);
  endfunction

  always_comb begin
    entry = entry_i[ptr_q[NTT_QUEUE_W-1:0]];
    present = (ptr_q != tail_i);
    shape = ntt_shape(entry.log_n, 5'(LOG_RC), 5'(LOG_E));
    rows = 17'd1 << shape.log_rows;
    src_lo = 17'(entry.src);
    src_hi = 17'(entry.src) + rows;
    dst_lo = 17'(entry.dst);
    dst_hi = 17'(entry.dst) + rows;

    // destination rows of the groups that are not finished
    clash = (prev_valid_q && (overlap(src_lo, src_hi, prev_q.dst_lo, prev_q.dst_hi) ||
                              overlap(dst_lo, dst_hi, prev_q.dst_lo, prev_q.dst_hi))) ||
        (forming_q && (overlap(src_lo, src_hi, cur_q.dst_lo, cur_q.dst_hi) ||
                       overlap(dst_lo, dst_hi, cur_q.dst_lo, cur_q.dst_hi)));
    fits  = forming_q && (cur_q.count < cur_q.limit) && (entry.inv == cur_q.inv)
          && (entry.log_n == cur_q.log_n) && !entry.skip && !clash;
  end

  // ---------------------------------------------------------------------------
  // Tile output
  // ---------------------------------------------------------------------------

  logic   emit_first;
  logic   emit_second;
  /* verilator lint_off UNUSEDSIGNAL */  // the tile takes part of the group state
  group_t emit_group;
  /* verilator lint_on UNUSEDSIGNAL */

  // The first tile of a group goes ahead of the second pass of the previous
  // group only when the table words that it reads are built or nearly built.
  // A tile that waits longer on the factory holds the lanes for more than the
  // turn between the two passes costs, which is about 90 cycles. Passes of
  // fewer than DEFER_TILES tiles never defer: their tables take a few hundred
  // cycles, so a factory that looks far behind as the tile is scheduled has
  // mostly caught up by the time the tile issues.
  localparam int unsigned WAIT_WORDS = 64;
  localparam int unsigned DEFER_TILES = 8;

  logic             defer;
  logic             table_ready;
  logic             far_q;
  ntt_qptr_t        table_last;
  logic      [13:0] table_lead;
  logic      [13:0] build_limb_words;
  logic      [13:0] missing;

  assign table_last = cur_q.first + ntt_qptr_t'(cur_q.count - 4'd1);
  assign table_lead = 14'(cur_q.inv ? LAYOUTS[cur_q.log_n].tile_words
                                    : LAYOUTS[cur_q.log_n].col_words);
  assign build_limb_words = 14'(LAYOUTS[entry_i[build_ptr_i[NTT_QUEUE_W-1:0]].log_n].limb_words);
  assign table_ready = ntt_before(
      table_last, build_ptr_i
  ) || ((table_last == build_ptr_i) && (14'(build_words_i) >= table_lead));

  always_comb begin
    if (table_last == build_ptr_i) begin
      missing = table_lead - 14'(build_words_i);
    end else if (table_last == build_ptr_i + 1'b1) begin
      missing = build_limb_words - 14'(build_words_i) + table_lead;
    end else begin
      missing = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_q <= 1'b0;
    end else begin
      far_q <= !table_ready && (missing > 14'(WAIT_WORDS));
    end
  end

  assign defer = prev_valid_q && (cur_q.next == '0) && (cur_q.tiles >= 8'(DEFER_TILES))
               && !table_ready && far_q;

  assign emit_first = (state_q == SCHED_FIRST) && want_i && !defer;
  assign emit_second = (state_q == SCHED_SECOND) && want_i;
  assign emit_group = emit_second ? prev_q : cur_q;
  assign push_o = emit_first || emit_second;

  always_comb begin
    logic [16:0] read_lo;
    logic [16:0] read_hi;
    tile_o = '0;
    tile_o.second = emit_second;
    tile_o.row_pass = emit_second ? !emit_group.inv : emit_group.inv;
    tile_o.inv = emit_group.inv;
    tile_o.last = emit_second && (emit_group.next == emit_group.tiles - 8'd1);
    tile_o.last_first = !emit_second && (emit_group.next == emit_group.tiles - 8'd1);
    tile_o.log_n = emit_group.log_n;
    tile_o.first = emit_group.first;
    tile_o.count = emit_group.count;
    tile_o.index = emit_group.next;
    read_lo = emit_second ? emit_group.dst_lo : emit_group.src_lo;
    read_hi = emit_second ? emit_group.dst_hi : emit_group.src_hi;
    // tiles of one pass of one group touch disjoint words
    tile_o.hazard = overlap(read_lo, read_hi, last_lo_q, last_hi_q) &&
        !((emit_group.first == last_first_q) && (emit_second == last_second_q));
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  assign skip_o      = (state_q == SCHED_FORM) && !forming_q && present && entry.skip;
  assign skip_limb_o = ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SCHED_FORM;
      cur_q         <= '0;
      cur_valid_q   <= 1'b0;
      forming_q     <= 1'b0;
      prev_q        <= '0;
      prev_valid_q  <= 1'b0;
      ptr_q         <= '0;
      last_lo_q     <= '0;
      last_hi_q     <= '0;
      last_first_q  <= '0;
      last_second_q <= 1'b0;
    end else begin
      if (push_o) begin
        last_first_q  <= emit_group.first;
        last_second_q <= emit_second;
      end
      unique case (state_q)
        SCHED_FORM: begin
          if (!forming_q) begin
            if (present && entry.skip) begin
              ptr_q <= ptr_q + 1'b1;
            end else if (present && !clash) begin
              forming_q    <= 1'b1;
              cur_valid_q  <= 1'b1;
              cur_q.first  <= ptr_q;
              cur_q.count  <= 4'd1;
              cur_q.limit  <= 4'd1 << shape.log_limbs;
              cur_q.inv    <= entry.inv;
              cur_q.log_n  <= entry.log_n;
              cur_q.tiles  <= 8'd1 << shape.log_tiles;
              cur_q.next   <= '0;
              cur_q.src_lo <= src_lo;
              cur_q.src_hi <= src_hi;
              cur_q.dst_lo <= dst_lo;
              cur_q.dst_hi <= dst_hi;
              ptr_q        <= ptr_q + 1'b1;
            end else if (prev_valid_q && (present || want_i)) begin
              // the next limb depends on the previous group, or nothing else is queued
              state_q <= SCHED_SECOND;
            end
          end else if (present && fits) begin
            cur_q.count  <= cur_q.count + 4'd1;
            cur_q.src_lo <= (src_lo < cur_q.src_lo) ? src_lo : cur_q.src_lo;
            cur_q.src_hi <= (src_hi > cur_q.src_hi) ? src_hi : cur_q.src_hi;
            cur_q.dst_lo <= (dst_lo < cur_q.dst_lo) ? dst_lo : cur_q.dst_lo;
            cur_q.dst_hi <= (dst_hi > cur_q.dst_hi) ? dst_hi : cur_q.dst_hi;
            ptr_q        <= ptr_q + 1'b1;
          end else if (!present && incoming_i && (cur_q.count < cur_q.limit)) begin
            // one more limb is arriving this cycle
          end else begin
            forming_q <= 1'b0;
            state_q   <= SCHED_FIRST;
          end
        end
        SCHED_FIRST: begin
          if (defer) begin
            state_q <= SCHED_SECOND;
          end else if (emit_first) begin
            cur_q.next <= cur_q.next + 8'd1;
            last_lo_q  <= cur_q.dst_lo;
            last_hi_q  <= cur_q.dst_hi;
            if (prev_valid_q) begin
              state_q <= SCHED_SECOND;
            end else if (cur_q.next + 8'd1 == cur_q.tiles) begin
              prev_q       <= cur_q;
              prev_q.next  <= '0;
              prev_valid_q <= 1'b1;
              cur_valid_q  <= 1'b0;
              state_q      <= SCHED_FORM;
            end
          end
        end
        SCHED_SECOND: begin
          if (emit_second) begin
            prev_q.next <= prev_q.next + 8'd1;
            last_lo_q   <= prev_q.dst_lo;
            last_hi_q   <= prev_q.dst_hi;
            if (prev_q.next + 8'd1 == prev_q.tiles) begin
              prev_valid_q <= 1'b0;
              if (cur_valid_q && (cur_q.next == cur_q.tiles)) begin
                prev_q       <= cur_q;
                prev_q.next  <= '0;
                prev_valid_q <= 1'b1;
                cur_valid_q  <= 1'b0;
                state_q      <= SCHED_FORM;
              end else if (cur_valid_q) begin
                state_q <= SCHED_FIRST;
              end else begin
                state_q <= SCHED_FORM;
              end
            end
          end
        end
        default: state_q <= SCHED_FORM;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  group_in_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cur_valid_q |-> (cur_q.count <= cur_q.limit) && (cur_q.count != '0));
  second_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_second |-> prev_valid_q);
  deferred_group_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SCHED_FIRST) && defer |=> (state_q == SCHED_SECOND) && (cur_q.next == '0));
  first_pass_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit_first |-> cur_valid_q && !forming_q && (cur_q.next < cur_q.tiles));
`endif

endmodule
