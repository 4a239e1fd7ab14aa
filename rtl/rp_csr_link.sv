// =============================================================================
// rp_csr_link.sv : tile link registers
// =============================================================================

module rp_csr_link (
    input  logic                                        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                        wr_i,
    input  logic                 [rp_pkg::RP_LITE_ADDR_W-1:0] wr_addr_i,
    input  logic                 [rp_pkg::RP_LITE_DATA_W-1:0] wr_mask_i,
    input  logic                 [rp_pkg::RP_LITE_DATA_W-1:0] wr_ones_i,
    input  logic                                        halt_at_en_i,
    input  logic                 [rp_pkg::RP_LITE_ADDR_W-1:0] rd_addr_i,
    output logic                                        rd_hit_o,
    output logic                 [rp_pkg::RP_LITE_DATA_W-1:0] rd_data_o,
    /* verilator lint_off UNUSEDSIGNAL */  // busy is counted through the performance events
    input  rp_pkg::rp_link_status_t                     status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [     rp_pkg::RP_PSEQ_W-1:0] seq_next_i,
    output rp_pkg::rp_link_cfg_t                        cfg_o,
    output logic                                        event_o
);

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam int unsigned AW = RP_LITE_ADDR_W;

  localparam logic [AW-1:0] REG_TILE = 12'h100;
  localparam logic [AW-1:0] REG_LINK_CTRL = 12'h104;
  localparam logic [AW-1:0] REG_LINK_STATUS = 12'h108;
  localparam logic [AW-1:0] REG_SEQ_BASE = 12'h10C;
  localparam logic [AW-1:0] REG_SEQ_NEXT = 12'h110;
  localparam logic [AW-1:0] REG_HALT_AT = 12'h114;

  localparam int unsigned TILE_INDEX_LSB = 0;
  localparam int unsigned TILE_COUNT_LSB = 8;
  localparam int unsigned STATUS_UP = 0;
  localparam int unsigned STATUS_DOWN = 1;
  localparam int unsigned STATUS_PROTOCOL = 2;
  localparam int unsigned TILES_MAX = 64;

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------

  logic wr_tile;
  logic wr_link_ctrl;
  logic wr_link_status;
  logic wr_seq_base;
  logic wr_halt_at;

  assign wr_tile        = wr_i && (wr_addr_i == REG_TILE);
  assign wr_link_ctrl   = wr_i && (wr_addr_i == REG_LINK_CTRL);
  assign wr_link_status = wr_i && (wr_addr_i == REG_LINK_STATUS);
  assign wr_seq_base    = wr_i && (wr_addr_i == REG_SEQ_BASE);
  assign wr_halt_at     = wr_i && (wr_addr_i == REG_HALT_AT);

  logic [ RP_TILE_W-1:0] tile_q;
  logic [RP_TILES_W-1:0] tiles_q;
  logic                  enable_q;
  logic [ RP_PSEQ_W-1:0] seq_base_q;
  logic [          31:0] halt_at_q;

  // TILE is frozen while the link is enabled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q     <= '0;
      tiles_q    <= '0;
      enable_q   <= 1'b0;
      seq_base_q <= '0;
      halt_at_q  <= '0;
    end else begin
      if (wr_tile && !enable_q) begin
        tile_q  <= (tile_q & ~wr_mask_i[TILE_INDEX_LSB+:RP_TILE_W])
                 | wr_ones_i[TILE_INDEX_LSB+:RP_TILE_W];
        tiles_q <= (tiles_q & ~wr_mask_i[TILE_COUNT_LSB+:RP_TILES_W])
                 | wr_ones_i[TILE_COUNT_LSB+:RP_TILES_W];
      end
      if (wr_link_ctrl) begin
        enable_q <= (enable_q & ~wr_mask_i[0]) | wr_ones_i[0];
      end
      if (wr_seq_base) begin
        seq_base_q <= (seq_base_q & ~wr_mask_i[RP_PSEQ_W-1:0]) | wr_ones_i[RP_PSEQ_W-1:0];
      end
      if (wr_halt_at) begin
        halt_at_q <= (halt_at_q & ~wr_mask_i) | wr_ones_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Link status
  // ---------------------------------------------------------------------------

  // An event wins over a clear in the same cycle.
  logic down_q;
  logic protocol_q;
  logic down_clear;
  logic protocol_clear;

  assign down_clear     = wr_link_status && wr_ones_i[STATUS_DOWN];
  assign protocol_clear = wr_link_status && wr_ones_i[STATUS_PROTOCOL];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q     <= 1'b0;
      protocol_q <= 1'b0;
    end else begin
      down_q     <= status_i.down || (down_q && !down_clear);
      protocol_q <= status_i.protocol || (protocol_q && !protocol_clear);
    end
  end

  assign event_o = status_i.down || status_i.protocol;

  // A count above 64 acts as 64 and reads back as written.
  always_comb begin
    cfg_o            = '0;
    cfg_o.tile       = tile_q;
    cfg_o.tiles      = (tiles_q > RP_TILES_W'(TILES_MAX)) ? RP_TILES_W'(TILES_MAX) : tiles_q;
    cfg_o.enable     = enable_q;
    cfg_o.seq_base   = seq_base_q;
    cfg_o.halt_at_en = halt_at_en_i;
    cfg_o.halt_at    = halt_at_q;
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  always_comb begin
    rd_hit_o  = 1'b1;
    rd_data_o = '0;
    unique case (rd_addr_i)
      REG_TILE: begin
        rd_data_o[TILE_INDEX_LSB+:RP_TILE_W]  = tile_q;
        rd_data_o[TILE_COUNT_LSB+:RP_TILES_W] = tiles_q;
      end
      REG_LINK_CTRL: rd_data_o[0] = enable_q;
      REG_LINK_STATUS: begin
        rd_data_o[STATUS_UP]       = status_i.up;
        rd_data_o[STATUS_DOWN]     = down_q;
        rd_data_o[STATUS_PROTOCOL] = protocol_q;
      end
      REG_SEQ_BASE: rd_data_o[RP_PSEQ_W-1:0] = seq_base_q;
      REG_SEQ_NEXT: rd_data_o[RP_PSEQ_W-1:0] = seq_next_i;
      REG_HALT_AT:  rd_data_o = halt_at_q;
      default:      rd_hit_o = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  tile_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_q |=> $stable(tile_q) && $stable(tiles_q));

  event_sets_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_i.down |=> down_q);

  protocol_sets_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_i.protocol |=> protocol_q);
`endif

endmodule
