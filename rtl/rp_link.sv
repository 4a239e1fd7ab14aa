// =============================================================================
// rp_link.sv : tile-to-tile ring link for partitioned sets
// =============================================================================

module rp_link
  import rp_pkg::*;
#(
    parameter rp_cfg_t CFG         = RP_CFG_W64_FULL,
    parameter type     link_flit_t = rp_link_flit_t,
    parameter type     spad_req_t  = logic,
    parameter type     spad_rsp_t  = logic
) (
    input  logic                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // the halt fields serve rp_cmd
    input  rp_link_cfg_t        cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_link_status_t     status_o,
    input  link_flit_t          rx_i,
    output logic                rx_credit_o,
    output link_flit_t          tx_o,
    input  logic                tx_credit_i,
    input  rp_link_open_t       open_i,
    output logic                open_ready_o,
    input  logic [RP_CTX-1:0]   abort_i,
    input  logic                uop_valid_i,
    input  rp_link_uop_t        uop_i,
    output logic                uop_ready_o,
    output rp_done_t            tx_done_o,
    output rp_err_t             tx_err_o,
    output rp_done_t            rx_done_o,
    output rp_err_t             rx_err_o,
    output spad_req_t           spad_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // rctx is implied by the order of reads
    input  spad_rsp_t           spad_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                busy_o
);

  localparam int unsigned FLITS = CFG.banks / 4;
  localparam int unsigned AW = rp_bank_aw(CFG);
  localparam int unsigned ROW_W = FLITS * RP_FLIT_W;
  localparam int unsigned PEERS = 1 << RP_TILE_W;
  localparam int unsigned HDR_W = $bits(rp_link_hdr_t);
  localparam int unsigned ORDINAL_W = 6;

  // Credit loop: a packet that starts here in cycle 0 lets a packet start on
  // its credit in cycle F + 8 at the earliest (test_credit_loop). An injection
  // needs two credits, so one packet every F + 1 cycles takes the slots of
  // one loop and one more.
  localparam int unsigned LOOP = FLITS + 8;
  localparam int unsigned SLOTS = (LOOP + FLITS) / (FLITS + 1) + 1;
  localparam int unsigned CREDIT_W = $clog2(SLOTS + 1);

  // A packet that goes on waits for the row write of the packet before it:
  // its stream and fill of F + 1 cycles, then at most one row read and its
  // own grant of the scratchpad, each within STARVE_CYCLES + ports - 1 = 15
  // cycles. It then waits at most F cycles for an injected packet to end.
  localparam int unsigned GRANT_BOUND = 15;
  localparam int unsigned FORWARD_BOUND = 2 * GRANT_BOUND + 2 * FLITS;

  typedef logic [RP_CTX_W-1:0] ctx_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  // ---------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------
  // The link is on while enabled on a ring of two or more and not down, and
  // the tile drives up while it is on. The link is live once up is also seen
  // from upstream. The tile goes down when up from upstream falls after it
  // was seen, or on a protocol error, and stays down until ENABLE is cleared.

  logic [ RP_TILE_W-1:0] tile_q;
  logic [RP_TILES_W-1:0] tiles_q;
  logic [ RP_TILE_W-1:0] downstream_q;
  logic                  enabled;
  logic                  on_q;
  logic                  seen_q;
  logic                  down_q;
  logic                  down_pulse_q;
  logic                  protocol_q;
  logic                  protocol;
  logic                  went_down;
  logic                  live;
  logic                  start;
  link_flit_t            rx_q;
  logic                  tx_credit_q;

  assign enabled   = cfg_i.enable && (cfg_i.tiles > RP_TILES_W'(1));
  assign live      = on_q && rx_q.up;
  assign start     = live && !seen_q;
  assign went_down = on_q && ((seen_q && !rx_q.up) || protocol);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q       <= '0;
      tiles_q      <= '0;
      downstream_q <= '0;
      on_q         <= 1'b0;
      seen_q       <= 1'b0;
      down_q       <= 1'b0;
      down_pulse_q <= 1'b0;
      protocol_q   <= 1'b0;
      rx_q         <= '0;
      tx_credit_q  <= 1'b0;
    end else begin
      tile_q       <= cfg_i.tile;
      tiles_q      <= cfg_i.tiles;
      downstream_q <= (RP_TILES_W'(cfg_i.tile) + 1'b1 >= cfg_i.tiles) ? '0 : cfg_i.tile + 1'b1;
      on_q         <= enabled && !down_q && !went_down;
      seen_q       <= on_q && !went_down && (seen_q || rx_q.up);
      down_q       <= enabled && (down_q || went_down);
      down_pulse_q <= went_down;
      protocol_q   <= live && protocol;
      rx_q         <= rx_i;
      tx_credit_q  <= tx_credit_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Credits of the downstream buffer
  // ---------------------------------------------------------------------------
  // A credit pulse counts in the cycle it is registered, so a start can use it
  // at once. Credits are held at 0 while the link is off.

  credit_t credits_q;
  credit_t credits;
  logic    fwd_start;
  logic    inj_start;

  assign credits = credits_q + credit_t'(tx_credit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else if (!on_q) begin
      credits_q <= '0;
    end else begin
      credits_q <= credits - credit_t'(fwd_start || inj_start);
    end
  end

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  logic                 open_take;
  logic                 ready_space;
  logic [RP_PSEQ_W-1:0] lookup_seq;
  logic                 lookup_hit;
  ctx_t                 lookup_ctx;
  logic [         15:0] lookup_tag;
  logic                 lookup_failed;
  logic [  RP_XCHG_W:0] lookup_xchgs;
  logic [  RP_XCHG-1:0] lookup_pend;
  logic [ RP_ROW_W-1:0] lookup_base;
  logic [ RP_ROW_W-1:0] lookup_rows;
  logic                 arrive;
  ctx_t                 arrive_ctx;
  logic [RP_XCHG_W-1:0] arrive_xchg;
  logic                 poison;
  ctx_t                 poison_ctx;
  logic                 ready_write;
  logic [RP_TILE_W-1:0] ready_src;
  logic [ORDINAL_W-1:0] query_ordinal;
  logic [    PEERS-1:0] query_peers;
  logic                 query_held;
  ctx_t                 tx_ctx;
  logic [RP_PSEQ_W-1:0] tx_seq;
  logic [         15:0] tx_tag;
  logic [ORDINAL_W-1:0] tx_ordinal;
  logic [   RP_CTX-1:0] tainted;
  logic [   RP_CTX-1:0] owed;
  logic                 uop_take;
  logic                 fwd_req;
  rp_link_hdr_t         fwd_hdr;
  logic [          4:0] fwd_flits;
  logic [RP_FLIT_W-1:0] fwd_data;
  logic                 inj_req;
  rp_link_hdr_t         inj_hdr;
  logic [          4:0] inj_flits;
  logic [RP_FLIT_W-1:0] inj_data;
  logic                 wr_valid;
  ctx_t                 wr_ctx;
  logic [       AW-1:0] wr_row;
  logic [    ROW_W-1:0] wr_data;
  logic                 wr_gnt;
  logic                 write_busy;
  logic                 rd_valid;
  ctx_t                 rd_ctx;
  logic [       AW-1:0] rd_row;
  logic                 rd_gnt;

  // an open while the link is off completes at once and queues no READY
  assign open_ready_o = !on_q || ready_space;
  assign open_take    = open_i.valid && open_ready_o;
  assign uop_take     = uop_valid_i && uop_ready_o;

  rp_link_ready u_ready (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (!on_q),
      .write_i        (ready_write && live),
      .write_src_i    (ready_src),
      .query_ordinal_i(query_ordinal),
      .query_peers_i  (query_peers),
      .query_held_o   (query_held)
  );

  rp_link_ctx u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .on_i           (on_q),
      .open_valid_i   (open_take),
      .open_i         (open_i),
      .lookup_seq_i   (lookup_seq),
      .lookup_hit_o   (lookup_hit),
      .lookup_ctx_o   (lookup_ctx),
      .lookup_tag_o   (lookup_tag),
      .lookup_failed_o(lookup_failed),
      .lookup_xchgs_o (lookup_xchgs),
      .lookup_pend_o  (lookup_pend),
      .lookup_base_o  (lookup_base),
      .lookup_rows_o  (lookup_rows),
      .arrive_i       (arrive && live),
      .arrive_ctx_i   (arrive_ctx),
      .arrive_xchg_i  (arrive_xchg),
      .poison_i       (poison && live),
      .poison_ctx_i   (poison_ctx),
      .ecc_i          (tx_err_o.valid),
      .ecc_ctx_i      (tx_err_o.ctx),
      .write_busy_i   (write_busy),
      .send_push_i    (uop_take),
      .send_push_ctx_i(uop_i.hdr.ctx),
      .send_done_i    (tx_done_o.valid),
      .send_done_ctx_i(tx_done_o.ctx),
      .tx_ctx_i       (tx_ctx),
      .tx_seq_o       (tx_seq),
      .tx_tag_o       (tx_tag),
      .tx_ordinal_o   (tx_ordinal),
      .tainted_o      (tainted),
      .owed_o         (owed),
      .rx_done_o      (rx_done_o),
      .rx_err_o       (rx_err_o)
  );

  rp_link_rx #(
      .CFG  (CFG),
      .SLOTS(SLOTS)
  ) u_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_i         (tile_q),
      .tiles_i        (tiles_q),
      .downstream_i   (downstream_q),
      .accept_i       (live),
      .start_i        (start),
      .flit_valid_i   (rx_q.valid),
      .flit_i         (rx_q.data),
      .credit_o       (rx_credit_o),
      .fwd_req_o      (fwd_req),
      .fwd_hdr_o      (fwd_hdr),
      .fwd_flits_o    (fwd_flits),
      .fwd_start_i    (fwd_start),
      .fwd_data_o     (fwd_data),
      .ready_write_o  (ready_write),
      .ready_src_o    (ready_src),
      .lookup_seq_o   (lookup_seq),
      .lookup_hit_i   (lookup_hit),
      .lookup_ctx_i   (lookup_ctx),
      .lookup_tag_i   (lookup_tag),
      .lookup_failed_i(lookup_failed),
      .lookup_xchgs_i (lookup_xchgs),
      .lookup_pend_i  (lookup_pend),
      .lookup_base_i  (lookup_base),
      .lookup_rows_i  (lookup_rows),
      .arrive_o       (arrive),
      .arrive_ctx_o   (arrive_ctx),
      .arrive_xchg_o  (arrive_xchg),
      .poison_o       (poison),
      .poison_ctx_o   (poison_ctx),
      .protocol_o     (protocol),
      .wr_valid_o     (wr_valid),
      .wr_ctx_o       (wr_ctx),
      .wr_row_o       (wr_row),
      .wr_data_o      (wr_data),
      .wr_gnt_i       (wr_gnt),
      .write_busy_o   (write_busy)
  );

  rp_link_tx #(
      .CFG(CFG)
  ) u_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_i         (tile_q),
      .tiles_i        (tiles_q),
      .on_i           (on_q),
      .live_i         (live),
      .ready_push_i   (open_take && on_q),
      .ready_seq_i    (open_i.seq),
      .ready_tag_i    (open_i.tag),
      .ready_space_o  (ready_space),
      .open_valid_i   (open_take),
      .open_ctx_i     (open_i.ctx),
      .uop_valid_i    (uop_valid_i),
      .uop_i          (uop_i),
      .uop_ready_o    (uop_ready_o),
      .ctx_o          (tx_ctx),
      .seq_i          (tx_seq),
      .tag_i          (tx_tag),
      .ordinal_i      (tx_ordinal),
      .tainted_i      (tainted),
      .abort_i        (abort_i),
      .owed_i         (owed),
      .query_ordinal_o(query_ordinal),
      .query_peers_o  (query_peers),
      .query_held_i   (query_held),
      .rd_valid_o     (rd_valid),
      .rd_ctx_o       (rd_ctx),
      .rd_row_o       (rd_row),
      .rd_gnt_i       (rd_gnt),
      .rvalid_i       (spad_rsp_i.rvalid),
      .rdata_i        (ROW_W'(spad_rsp_i.rdata)),
      .err_double_i   (spad_rsp_i.err_double),
      .inj_req_o      (inj_req),
      .inj_hdr_o      (inj_hdr),
      .inj_flits_o    (inj_flits),
      .inj_start_i    (inj_start),
      .inj_data_o     (inj_data),
      .tx_done_o      (tx_done_o),
      .tx_err_o       (tx_err_o)
  );

  // ---------------------------------------------------------------------------
  // Scratchpad request
  // ---------------------------------------------------------------------------
  // The row write of the input side and the row read of the send side each
  // stay in their own registers until granted. The port shows one of them and
  // keeps showing it until its grant; when neither is shown, the write goes
  // first. The write data stays in the row register of the input side.

  logic show_read_q;
  logic held_q;
  logic show_read;

  assign show_read = held_q ? show_read_q : !wr_valid;
  assign wr_gnt    = spad_rsp_i.gnt && !show_read;
  assign rd_gnt    = spad_rsp_i.gnt && show_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      show_read_q <= 1'b0;
      held_q      <= 1'b0;
    end else begin
      show_read_q <= show_read;
      held_q      <= spad_req_o.valid && !spad_rsp_i.gnt;
    end
  end

  always_comb begin
    spad_req_o       = '0;
    spad_req_o.valid = show_read ? rd_valid : wr_valid;
    spad_req_o.write = !show_read;
    spad_req_o.ctx   = show_read ? rd_ctx : wr_ctx;
    for (int unsigned bank = 0; bank < CFG.banks; bank++) begin
      spad_req_o.addr[bank]  = show_read ? rd_row : wr_row;
      spad_req_o.wdata[bank] = wr_data[bank*RP_BANK_BITS+:RP_BANK_BITS];
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // A forwarded packet needs one credit and an injected one two, and the
  // output must be idle. Forwarding goes first. The source of a packet
  // presents its header in the start cycle and data flit f in cycle f + 1
  // after it.

  logic       out_idle;
  logic [4:0] out_left_q;
  logic       out_inject_q;
  link_flit_t out_q;

  assign out_idle  = (out_left_q == '0);
  assign fwd_start = live && out_idle && fwd_req && (credits != '0);
  assign inj_start = live && out_idle && inj_req && !fwd_req && (credits >= credit_t'(2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_left_q   <= '0;
      out_inject_q <= 1'b0;
      out_q        <= '0;
    end else if (!live) begin
      out_left_q   <= '0;
      out_inject_q <= 1'b0;
      out_q        <= '0;
      out_q.up     <= on_q && !went_down;
    end else begin
      out_q.up <= !went_down;
      if (fwd_start || inj_start) begin
        out_left_q   <= fwd_start ? fwd_flits : inj_flits;
        out_inject_q <= inj_start;
        out_q.valid  <= 1'b1;
        out_q.data   <= RP_FLIT_W'(fwd_start ? fwd_hdr : inj_hdr);
      end else if (!out_idle) begin
        out_left_q  <= out_left_q - 1'b1;
        out_q.valid <= 1'b1;
        out_q.data  <= out_inject_q ? inj_data : fwd_data;
      end else begin
        out_q.valid <= 1'b0;
        out_q.data  <= '0;
      end
    end
  end

  assign tx_o = out_q;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  always_comb begin
    status_o          = '0;
    status_o.up       = live;
    status_o.down     = down_pulse_q;
    status_o.protocol = protocol_q;
    status_o.busy     = out_q.valid;
  end

  assign busy_o = out_q.valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  credits_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credits) <= SLOTS);

  start_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fwd_start -> (credits != '0)) && (inj_start -> (credits >= credit_t'(2))));

  one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({fwd_start, inj_start}));

  // the port keeps a request it shows until the grant
  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (spad_req_o.valid && !spad_rsp_i.gnt) |=> (spad_req_o.valid && $stable(spad_req_o.write)
                                                && $stable(spad_req_o.addr[0])));

  header_bits_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fwd_start || inj_start) |-> (RP_FLIT_W'(fwd_start ? fwd_hdr : inj_hdr) >> HDR_W) == '0);

  // quiet ports while the link is off
  quiet_when_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !on_q |=> (!tx_o.up && !tx_o.valid && !rx_credit_o && (credits_q == '0)));

  // a packet never pauses once started: the flits of a started packet follow
  // in every cycle
  no_pause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (live && !out_idle) |=> (!live || tx_o.valid));

  // forwarding bound: a decoded packet that goes on starts within the bound
  // of cycles in which a credit is held
  logic [7:0] forward_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_wait_q <= '0;
    end else if (!live || fwd_start || !u_rx.d2_valid_q || !u_rx.d2_fwd_q) begin
      forward_wait_q <= '0;
    end else if ((credits != '0) && (forward_wait_q != '1)) begin
      forward_wait_q <= forward_wait_q + 1'b1;
    end
  end

  forward_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(forward_wait_q) <= FORWARD_BOUND);
`endif

endmodule
