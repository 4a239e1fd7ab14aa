// =============================================================================
// tb_link.sv : ring of link units with scratchpad models
// =============================================================================

`include "rp_typedef.svh"

module tb_link #(
  parameter int unsigned CFG_SEL = 2,
  parameter int unsigned TILES = 3,
  localparam rp_pkg::rp_cfg_t CFG = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                    (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                    (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                     rp_pkg::RP_CFG_W32_LAYOUT,
  localparam int unsigned FLITS = CFG.banks / 4,
  localparam int unsigned ROW_W = CFG.banks * rp_pkg::RP_BANK_BITS,
  localparam int unsigned MODEL_ROWS = 1024,
  localparam int unsigned GRANT_BOUND = 14
) (
  input  logic                                      clk_i,
  input  logic [TILES-1:0]                          rst_ni,
  input  logic [TILES-1:0]                          enable_i,
  input  logic [TILES-1:0][6:0]                     count_i,
  input  logic [15:0]                               seq_base_i,
  input  rp_pkg::rp_link_open_t [TILES-1:0]         open_i,
  output logic [TILES-1:0]                          open_ready_o,
  input  logic [TILES-1:0][rp_pkg::RP_CTX-1:0]      abort_i,
  input  logic [TILES-1:0]                          uop_valid_i,
  input  rp_pkg::rp_link_uop_t [TILES-1:0]          uop_i,
  output logic [TILES-1:0]                          uop_ready_o,
  output rp_pkg::rp_done_t [TILES-1:0]              tx_done_o,
  output rp_pkg::rp_err_t [TILES-1:0]               tx_err_o,
  output rp_pkg::rp_done_t [TILES-1:0]              rx_done_o,
  output rp_pkg::rp_err_t [TILES-1:0]               rx_err_o,
  output rp_pkg::rp_link_status_t [TILES-1:0]       status_o,
  output logic [TILES-1:0]                          busy_o,
  // ring wires, and a flit put on one tile's input in place of its upstream
  output rp_pkg::rp_link_flit_t [TILES-1:0]         ring_tx_o,
  output logic [TILES-1:0]                          ring_credit_o,
  input  logic                                      poke_valid_i,
  input  logic [7:0]                                poke_tile_i,
  input  logic [rp_pkg::RP_FLIT_W-1:0]              poke_data_i,
  // scratchpad models
  input  logic [6:0]                                stall_percent_i,
  input  logic [TILES-1:0]                          hold_i,
  input  logic [TILES-1:0]                          ecc_valid_i,
  input  logic [TILES-1:0][15:0]                    ecc_row_i,
  output logic [TILES-1:0][31:0]                    writes_o,
  output logic [TILES-1:0][31:0]                    reads_o,
  output logic [TILES-1:0][31:0]                    flits_o,
  output logic [7:0]                                row_flits_o,
  output logic [7:0]                                tiles_o,
  output logic [15:0]                               model_rows_o
);

  import rp_pkg::*;

  `RP_SPAD_TYPEDEFS(CFG)

  assign row_flits_o  = 8'(FLITS);
  assign tiles_o      = 8'(TILES);
  assign model_rows_o = 16'(MODEL_ROWS);

  rp_link_flit_t [TILES-1:0] tx;
  logic          [TILES-1:0] rx_credit;

  assign ring_tx_o     = tx;
  assign ring_credit_o = rx_credit;

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    localparam int unsigned UP = (tile + TILES - 1) % TILES;
    localparam int unsigned DOWN = (tile + 1) % TILES;

    rp_link_cfg_t  cfg;
    spad_req_t     req;
    spad_rsp_t     rsp;
    rp_link_flit_t rx;

    always_comb begin
      rx = tx[UP];
      if (poke_valid_i && (32'(poke_tile_i) == tile)) begin
        rx.valid = 1'b1;
        rx.data  = poke_data_i;
      end
    end

    always_comb begin
      cfg          = '0;
      cfg.tile     = RP_TILE_W'(tile);
      cfg.tiles    = count_i[tile];
      cfg.enable   = enable_i[tile];
      cfg.seq_base = seq_base_i;
    end

    rp_link #(
        .CFG       (CFG),
        .spad_req_t(spad_req_t),
        .spad_rsp_t(spad_rsp_t)
    ) u_link (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni[tile]),
        .cfg_i       (cfg),
        .status_o    (status_o[tile]),
        .rx_i        (rx),
        .rx_credit_o (rx_credit[tile]),
        .tx_o        (tx[tile]),
        .tx_credit_i (rx_credit[DOWN]),
        .open_i      (open_i[tile]),
        .open_ready_o(open_ready_o[tile]),
        .abort_i     (abort_i[tile]),
        .uop_valid_i (uop_valid_i[tile]),
        .uop_i       (uop_i[tile]),
        .uop_ready_o (uop_ready_o[tile]),
        .tx_done_o   (tx_done_o[tile]),
        .tx_err_o    (tx_err_o[tile]),
        .rx_done_o   (rx_done_o[tile]),
        .rx_err_o    (rx_err_o[tile]),
        .spad_req_o  (req),
        .spad_rsp_i  (rsp),
        .busy_o      (busy_o[tile])
    );

    // -------------------------------------------------------------------------
    // Scratchpad model
    // -------------------------------------------------------------------------
    // Grants are refused at random, at most GRANT_BOUND times in a row, or
    // all the time while hold_i is set. Read data follows the grant by
    // RP_SPAD_LAT cycles; a read of the ECC row is uncorrectable.

    logic [ROW_W-1:0] mem[MODEL_ROWS];
    logic             stall_q;
    logic [4:0]       refused_q;
    logic             gnt;
    logic [15:0]      row;
    spad_rsp_t        pipe_q[RP_SPAD_LAT];
    spad_rsp_t        granted;

    assign row = 16'(req.addr[0]);
    assign gnt = rst_ni[tile] && req.valid && !hold_i[tile] && (!stall_q || (32'(refused_q) >= GRANT_BOUND));

    always_ff @(posedge clk_i) begin
      stall_q <= ($urandom_range(0, 99) < 32'(stall_percent_i));
    end

    always_comb begin
      granted            = '0;
      granted.rvalid     = gnt && !req.write;
      granted.rctx       = req.ctx;
      granted.rdata      = mem[row[$clog2(MODEL_ROWS)-1:0]];
      granted.err_double = gnt && !req.write && ecc_valid_i[tile] && (row == ecc_row_i[tile]);
    end

    always_ff @(posedge clk_i or negedge rst_ni[tile]) begin
      if (!rst_ni[tile]) begin
        for (int unsigned stage = 0; stage < RP_SPAD_LAT; stage++) begin
          pipe_q[stage] <= '0;
        end
        refused_q       <= '0;
        writes_o[tile]  <= '0;
        reads_o[tile]   <= '0;
        flits_o[tile]   <= '0;
      end else begin
        pipe_q[0] <= granted;
        for (int unsigned stage = 1; stage < RP_SPAD_LAT; stage++) begin
          pipe_q[stage] <= pipe_q[stage-1];
        end
        refused_q <= (req.valid && !gnt) ? refused_q + 1'b1 : '0;
        if (gnt && req.write) begin
          writes_o[tile] <= writes_o[tile] + 1'b1;
        end
        if (gnt && !req.write) begin
          reads_o[tile] <= reads_o[tile] + 1'b1;
        end
        if (tx[tile].valid) begin
          flits_o[tile] <= flits_o[tile] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (gnt && req.write) begin
        mem[row[$clog2(MODEL_ROWS)-1:0]] <= req.wdata;
      end
    end

    always_comb begin
      rsp     = pipe_q[RP_SPAD_LAT-1];
      rsp.gnt = gnt;
    end

`ifndef SYNTHESIS
    one_row_per_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni[tile])
      req.valid |-> ((req.addr == {CFG.banks{req.addr[0]}}) && (32'(row) < MODEL_ROWS)));

    // A refused request comes back valid with the same write, ctx and address, and a write with the
    // same data, as rp_spad requires. The check compares registered copies, because Verilator 5.052
    // gives $past and $stable of a signal declared in a generate block the value of iteration 0.
    logic      waiting_q;
    logic      unstable_q;
    spad_req_t held_req_q;

    always_ff @(posedge clk_i or negedge rst_ni[tile]) begin
      if (!rst_ni[tile]) begin
        waiting_q  <= 1'b0;
        unstable_q <= 1'b0;
      end else begin
        waiting_q  <= req.valid && !gnt;
        unstable_q <= waiting_q && (!req.valid
            || (req.write !== held_req_q.write)
            || (req.ctx !== held_req_q.ctx)
            || (req.addr !== held_req_q.addr)
            || (req.write && (req.wdata !== held_req_q.wdata)));
      end
    end

    always_ff @(posedge clk_i) begin
      held_req_q <= req;
    end

    request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni[tile]) !unstable_q);

    write_data_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni[tile])
      (req.valid && req.write) |-> !$isunknown(req.wdata));

    // credits: never more than two packets of this tile in its downstream buffer
    reset_quiet :
    assert property (@(posedge clk_i) !rst_ni[tile] |-> (!tx[tile].up && !tx[tile].valid && !rx_credit[tile]));

    // ENABLE reaches the ports two registers later
    logic [1:0] disabled_q;

    always_ff @(posedge clk_i) begin
      disabled_q <= {disabled_q[0], !enable_i[tile]};
    end

    disabled_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni[tile])
      (!enable_i[tile] && (disabled_q == 2'b11)) |-> (!tx[tile].up && !tx[tile].valid && !rx_credit[tile]));
`endif
  end

endmodule
