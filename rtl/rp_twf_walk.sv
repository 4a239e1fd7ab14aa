// =============================================================================
// rp_twf_walk.sv : walk of the limb table in ring order
// =============================================================================

module rp_twf_walk #(
    parameter  rp_pkg::rp_cfg_t CFG    = rp_pkg::RP_CFG_W64_FULL,
    parameter  int unsigned     TILE_W = 8,
    localparam int unsigned     LOG_L  = $clog2(CFG.lanes),
    localparam int unsigned     A_W    = $clog2((32'd1 << CFG.log_n_max) / CFG.lanes)
) (
    input  logic                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable conditions sample the reset too
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                              handoff_i,
    input  logic                              step_i,
    input  logic                    [    4:0] log_n_i,
    input  logic                              inv_i,
    input  rp_ntt_pkg::twf_layout_t           layout_i,
    output logic                    [A_W-1:0] word_o,
    output logic                    [A_W-1:0] first_word_o
);

  import rp_ntt_pkg::*;

  // The walk steps past the first word at the handoff, where the bulk reads
  // that word, and past each later word as it is read. The A word of the new
  // position is registered a cycle later, two cycles before the next read.


  typedef enum logic [1:0] {
    WALK_COL,
    WALK_COPY,
    WALK_LEVEL
  } walk_kind_e;

  typedef struct packed {
    walk_kind_e             kind;
    logic [TILE_W-1:0]      tile;
    logic [4:0]             level;
    logic [TWF_COUNT_W-1:0] index;
  } walk_t;

  walk_t                 walk_q;
  walk_t                 walk_first;
  walk_t                 walk_current;
  walk_t                 walk_next;
  logic        [    4:0] walk_log_n_q;
  logic                  walk_inv_q;
  twf_layout_t           walk_layout_q;
  logic        [    4:0] walk_log_n;
  logic                  walk_inv;
  twf_layout_t           walk_layout;
  logic        [A_W-1:0] walk_word_q;
  logic        [A_W-1:0] walk_first_word;

  /* verilator lint_off UNUSEDSIGNAL */  // the knee of the layout only
  function automatic logic [A_W-1:0] a_word(walk_t walk, twf_layout_t layout);
    logic [A_W-1:0] tile_part;
    if (walk.kind != WALK_LEVEL) begin
      return (walk.kind == WALK_COL) ? A_W'(walk.index) : '0;
    end
    tile_part = (walk.level > layout.knee) ? A_W'(walk.tile) << (walk.level - layout.knee)
                                           : A_W'(walk.tile) >> (layout.knee - walk.level);
    return (A_W'(1) << (walk.level - 5'(LOG_L))) + tile_part + A_W'(walk.index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign walk_log_n   = handoff_i ? log_n_i : walk_log_n_q;
  assign walk_inv     = handoff_i ? inv_i : walk_inv_q;
  assign walk_layout  = handoff_i ? layout_i : walk_layout_q;
  assign walk_current = handoff_i ? walk_first : walk_q;

  always_comb begin
    walk_first       = '0;
    walk_first.kind  = inv_i ? WALK_LEVEL : WALK_COL;
    walk_first.level = log_n_i - 5'd1;
  end

  assign walk_first_word = inv_i ? A_W'(1) << (log_n_i - 5'(LOG_L) - 5'd1) : '0;

  always_comb begin
    logic [TWF_COUNT_W-1:0] length;
    logic                   tile_end;
    unique case (walk_current.kind)
      WALK_COL:  length = walk_layout.col_words;
      WALK_COPY: length = TWF_COUNT_W'(1);
      default:   length = twf_level_words(walk_layout, walk_current.level);
    endcase

    walk_next = walk_current;
    tile_end  = 1'b0;
    if (walk_current.index != length - 1'b1) begin
      walk_next.index = walk_current.index + 1'b1;
    end else begin
      walk_next.index = '0;
      if (!walk_inv) begin
        // column words, then each tile from the copy up through the levels
        if ((walk_current.kind == WALK_LEVEL) && (walk_current.level != walk_log_n - 5'd1)) begin
          walk_next.level = walk_current.level + 5'd1;
        end else begin
          if (walk_current.kind == WALK_LEVEL) begin
            walk_next.tile = walk_current.tile + 1'b1;
          end
          if ((walk_current.kind != WALK_COPY) && walk_layout.copy) begin
            walk_next.kind = WALK_COPY;
          end else begin
            walk_next.kind  = WALK_LEVEL;
            walk_next.level = walk_layout.low;
          end
        end
      end else begin
        // each tile down through the levels to the copy, then the column words
        if (walk_current.kind == WALK_LEVEL) begin
          if (walk_current.level != walk_layout.low) begin
            walk_next.level = walk_current.level - 5'd1;
          end else if (walk_layout.copy) begin
            walk_next.kind = WALK_COPY;
          end else begin
            tile_end = 1'b1;
          end
        end else if (walk_current.kind == WALK_COPY) begin
          tile_end = 1'b1;
        end
        if (tile_end) begin
          if (32'(walk_current.tile) != (32'd1 << walk_layout.log_tiles) - 1) begin
            walk_next.tile  = walk_current.tile + 1'b1;
            walk_next.kind  = WALK_LEVEL;
            walk_next.level = walk_log_n - 5'd1;
          end else begin
            walk_next.kind = WALK_COL;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= '0;
    end else if (handoff_i || step_i) begin
      walk_q <= walk_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handoff_i) begin
      walk_log_n_q  <= log_n_i;
      walk_inv_q    <= inv_i;
      walk_layout_q <= layout_i;
    end
    walk_word_q <= a_word(walk_q, walk_layout_q);
  end

  assign word_o       = walk_word_q;
  assign first_word_o = walk_first_word;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  walk_one_word_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (handoff_i || step_i) |=> !step_i);
  walk_word_in_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_i |-> (32'(walk_word_q) < (32'd1 << (walk_log_n_q - 5'(LOG_L)))));
`endif

endmodule
