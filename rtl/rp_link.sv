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

  // a forwarded packet waits at most for one read and one write grant of the
  // scratchpad (STARVE_CYCLES + ports - 1 = 15 each) and one injected packet
  localparam int unsigned GRANT_BOUND = 15;
  localparam int unsigned FORWARD_BOUND = 2 * GRANT_BOUND + FLITS + 6;

  typedef logic [RP_CTX_W-1:0] ctx_t;

  // ---------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------
  // The tile drives up while enabled on a ring of two or more, until it goes
  // down. It goes down when up from upstream falls after it was seen, and
  // stays down until ENABLE is cleared.

  logic [ RP_TILE_W-1:0] tile_q;
  logic [RP_TILES_W-1:0] tiles_q;
  logic [ RP_TILE_W-1:0] downstream_q;
  logic                  enabled;
  logic                  up_q;
  logic                  seen_q;
  logic                  down_q;
  logic                  down_pulse_q;
  logic                  went_down;
  logic                  live;
  link_flit_t            rx_q;
  logic                  tx_credit_q;

  assign enabled   = cfg_i.enable && (cfg_i.tiles > RP_TILES_W'(1));
  assign went_down = enabled && up_q && seen_q && !rx_q.up && !down_q;
  assign live      = up_q && rx_q.up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q       <= '0;
      tiles_q      <= '0;
      downstream_q <= '0;
      up_q         <= 1'b0;
      seen_q       <= 1'b0;
      down_q       <= 1'b0;
      down_pulse_q <= 1'b0;
      rx_q         <= '0;
      tx_credit_q  <= 1'b0;
    end else begin
      tile_q       <= cfg_i.tile;
      tiles_q      <= cfg_i.tiles;
      downstream_q <= (RP_TILES_W'(cfg_i.tile) + 1'b1 >= cfg_i.tiles) ? '0 : cfg_i.tile + 1'b1;
      up_q         <= enabled && !down_q && !went_down;
      seen_q       <= enabled && (seen_q || (up_q && rx_q.up));
      down_q       <= enabled && (down_q || went_down);
      down_pulse_q <= went_down;
      rx_q         <= rx_i;
      tx_credit_q  <= tx_credit_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // Two credits go back once the upstream tile is seen up, then one per freed
  // slot. Credits from downstream are kept while this tile drives up.

  logic       rx_free;
  logic [1:0] owed_credits_q;
  logic       credit_q;
  logic       seen_first;
  logic [1:0] credits_q;
  logic       fwd_start;
  logic       inj_start;

  assign seen_first = live && !seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_credits_q <= '0;
      credit_q       <= 1'b0;
      credits_q      <= '0;
    end else begin
      if (!live) begin
        owed_credits_q <= '0;
        credit_q       <= 1'b0;
      end else begin
        owed_credits_q <= owed_credits_q + (seen_first ? 2'd2 : 2'd0) + 2'(rx_free)
                          - 2'(owed_credits_q != '0);
        credit_q       <= (owed_credits_q != '0);
      end
      if (!up_q) begin
        credits_q <= '0;
      end else begin
        credits_q <= credits_q + 2'(tx_credit_q) - 2'(fwd_start || inj_start);
      end
    end
  end

  assign rx_credit_o = credit_q;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  logic                 open_take;
  logic                 ready_space;
  logic [RP_PSEQ_W-1:0] check_seq;
  logic                 check_failed;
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
  logic                 protocol;
  ctx_t                 protocol_ctx;
  logic                 failed;
  ctx_t                 failed_ctx;
  logic                 protocol_status;
  logic                 ready_write;
  logic [RP_TILE_W-1:0] ready_src;
  logic [RP_PSEQ_W-1:0] ready_seq;
  logic                 ready_failed;
  logic [RP_PSEQ_W-1:0] query_seq;
  logic [    PEERS-1:0] query_peers;
  logic                 query_held;
  ctx_t                 tx_ctx;
  logic [RP_PSEQ_W-1:0] tx_seq;
  logic [         15:0] tx_tag;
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
  logic                 wr_take;
  logic                 wr_gnt;
  logic                 write_busy;
  logic                 rd_valid;
  ctx_t                 rd_ctx;
  logic [       AW-1:0] rd_row;
  logic                 rd_take;
  logic                 rd_gnt;

  // an open without the link completes at once and queues no READY
  assign open_ready_o = !live || ready_space;
  assign open_take    = open_i.valid && open_ready_o;
  assign uop_take     = uop_valid_i && uop_ready_o;

  rp_link_ready u_ready (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (!live),
      .write_i       (ready_write),
      .write_src_i   (ready_src),
      .write_seq_i   (ready_seq),
      .write_failed_i(ready_failed),
      .query_seq_i   (query_seq),
      .query_peers_i (query_peers),
      .query_held_o  (query_held),
      .check_seq_i   (check_seq),
      .check_failed_o(check_failed)
  );

  rp_link_ctx u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (live),
      .open_valid_i   (open_take),
      .open_i         (open_i),
      .check_seq_o    (check_seq),
      .check_failed_i (check_failed),
      .lookup_seq_i   (lookup_seq),
      .lookup_hit_o   (lookup_hit),
      .lookup_ctx_o   (lookup_ctx),
      .lookup_tag_o   (lookup_tag),
      .lookup_failed_o(lookup_failed),
      .lookup_xchgs_o (lookup_xchgs),
      .lookup_pend_o  (lookup_pend),
      .lookup_base_o  (lookup_base),
      .lookup_rows_o  (lookup_rows),
      .arrive_i       (arrive),
      .arrive_ctx_i   (arrive_ctx),
      .arrive_xchg_i  (arrive_xchg),
      .poison_i       (poison),
      .poison_ctx_i   (poison_ctx),
      .protocol_i     (protocol),
      .protocol_ctx_i (protocol_ctx),
      .failed_i       (failed),
      .failed_ctx_i   (failed_ctx),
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
      .tainted_o      (tainted),
      .owed_o         (owed),
      .rx_done_o      (rx_done_o),
      .rx_err_o       (rx_err_o)
  );

  rp_link_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tile_i           (tile_q),
      .tiles_i          (tiles_q),
      .downstream_i     (downstream_q),
      .accept_i         (live),
      .flit_valid_i     (rx_q.valid),
      .flit_i           (rx_q.data),
      .free_o           (rx_free),
      .fwd_req_o        (fwd_req),
      .fwd_hdr_o        (fwd_hdr),
      .fwd_flits_o      (fwd_flits),
      .fwd_start_i      (fwd_start),
      .fwd_data_o       (fwd_data),
      .ready_write_o    (ready_write),
      .ready_src_o      (ready_src),
      .ready_seq_o      (ready_seq),
      .ready_failed_o   (ready_failed),
      .lookup_seq_o     (lookup_seq),
      .lookup_hit_i     (lookup_hit),
      .lookup_ctx_i     (lookup_ctx),
      .lookup_tag_i     (lookup_tag),
      .lookup_failed_i  (lookup_failed),
      .lookup_xchgs_i   (lookup_xchgs),
      .lookup_pend_i    (lookup_pend),
      .lookup_base_i    (lookup_base),
      .lookup_rows_i    (lookup_rows),
      .arrive_o         (arrive),
      .arrive_ctx_o     (arrive_ctx),
      .arrive_xchg_o    (arrive_xchg),
      .poison_o         (poison),
      .poison_ctx_o     (poison_ctx),
      .protocol_o       (protocol),
      .protocol_ctx_o   (protocol_ctx),
      .failed_o         (failed),
      .failed_ctx_o     (failed_ctx),
      .protocol_status_o(protocol_status),
      .wr_valid_o       (wr_valid),
      .wr_ctx_o         (wr_ctx),
      .wr_row_o         (wr_row),
      .wr_data_o        (wr_data),
      .wr_take_i        (wr_take),
      .wr_gnt_i         (wr_gnt),
      .write_busy_o     (write_busy)
  );

  rp_link_tx #(
      .CFG(CFG)
  ) u_tx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_i        (tile_q),
      .tiles_i       (tiles_q),
      .live_i        (live),
      .ready_push_i  (open_take && live),
      .ready_seq_i   (open_i.seq),
      .ready_tag_i   (open_i.tag),
      .ready_failed_i(open_i.failed),
      .ready_space_o (ready_space),
      .open_valid_i  (open_take),
      .open_ctx_i    (open_i.ctx),
      .uop_valid_i   (uop_valid_i),
      .uop_i         (uop_i),
      .uop_ready_o   (uop_ready_o),
      .ctx_o         (tx_ctx),
      .seq_i         (tx_seq),
      .tag_i         (tx_tag),
      .tainted_i     (tainted),
      .abort_i       (abort_i),
      .owed_i        (owed),
      .query_seq_o   (query_seq),
      .query_peers_o (query_peers),
      .query_held_i  (query_held),
      .rd_valid_o    (rd_valid),
      .rd_ctx_o      (rd_ctx),
      .rd_row_o      (rd_row),
      .rd_take_i     (rd_take),
      .rd_gnt_i      (rd_gnt),
      .rvalid_i      (spad_rsp_i.rvalid),
      .rdata_i       (ROW_W'(spad_rsp_i.rdata)),
      .err_double_i  (spad_rsp_i.err_double),
      .inj_req_o     (inj_req),
      .inj_hdr_o     (inj_hdr),
      .inj_flits_o   (inj_flits),
      .inj_start_i   (inj_start),
      .inj_data_o    (inj_data),
      .tx_done_o     (tx_done_o),
      .tx_err_o      (tx_err_o)
  );

  // ---------------------------------------------------------------------------
  // Scratchpad request
  // ---------------------------------------------------------------------------
  // One request register holds a row write or a row read until its grant.
  // When both wait, they take turns. The write data stays in the receive row
  // register until the grant, so it is not copied here.

  logic       req_valid_q;
  logic       req_write_q;
  ctx_t       req_ctx_q;
  logic [AW-1:0] req_row_q;
  logic       last_write_q;
  logic       req_load;
  logic       write_wants;
  logic       choose_write;
  logic       choose_read;

  assign req_load     = !req_valid_q || spad_rsp_i.gnt;
  assign write_wants  = wr_valid && !(req_valid_q && req_write_q && !spad_rsp_i.gnt);
  assign choose_write = req_load && write_wants && (!rd_valid || !last_write_q);
  assign choose_read  = req_load && rd_valid && !choose_write;
  assign wr_take      = choose_write;
  assign rd_take      = choose_read;
  assign wr_gnt       = spad_rsp_i.gnt && req_write_q;
  assign rd_gnt       = spad_rsp_i.gnt && !req_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_write_q  <= 1'b0;
      last_write_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= choose_write || choose_read;
      req_write_q <= choose_write;
      if (choose_write || choose_read) begin
        last_write_q <= choose_write;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (choose_write) begin
      req_ctx_q <= wr_ctx;
      req_row_q <= wr_row;
    end else if (choose_read) begin
      req_ctx_q <= rd_ctx;
      req_row_q <= rd_row;
    end
  end

  always_comb begin
    spad_req_o       = '0;
    spad_req_o.valid = req_valid_q;
    spad_req_o.write = req_write_q;
    spad_req_o.ctx   = req_ctx_q;
    for (int unsigned bank = 0; bank < CFG.banks; bank++) begin
      spad_req_o.addr[bank]  = req_row_q;
      spad_req_o.wdata[bank] = wr_data[bank*RP_BANK_BITS+:RP_BANK_BITS];
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // A forwarded packet needs one credit and an injected one two, and the
  // output must be idle. Forwarding goes first. The source presents the header
  // in the start cycle and data flit f in cycle f + 1 after it.

  logic       out_idle;
  logic [4:0] out_left_q;
  logic       out_inject_q;
  link_flit_t out_q;

  assign out_idle  = (out_left_q == '0);
  assign fwd_start = live && out_idle && fwd_req && (credits_q != '0);
  assign inj_start = live && out_idle && inj_req && !fwd_req && (credits_q == 2'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_left_q   <= '0;
      out_inject_q <= 1'b0;
      out_q        <= '0;
    end else if (!live) begin
      out_left_q   <= '0;
      out_inject_q <= 1'b0;
      out_q        <= '0;
      out_q.up     <= up_q && !went_down;
    end else begin
      out_q.up <= up_q && !went_down;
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
    status_o.protocol = protocol_status;
    status_o.busy     = out_q.valid;
  end

  assign busy_o = out_q.valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  credits_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (credits_q <= 2'd2) && !(tx_credit_q && (credits_q == 2'd2) && !(fwd_start || inj_start)));

  start_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fwd_start -> (credits_q != '0)) && (inj_start -> (credits_q == 2'd2)));

  owed_credits_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_credits_q <= 2'd2);

  one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({fwd_start, inj_start}));

  request_one_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(choose_write && choose_read));

  header_bits_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fwd_start || inj_start) |-> (RP_FLIT_W'(fwd_start ? fwd_hdr : inj_hdr) >> HDR_W) == '0);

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
    end else if ((credits_q != '0) && (forward_wait_q != '1)) begin
      forward_wait_q <= forward_wait_q + 1'b1;
    end
  end

  forward_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(forward_wait_q) <= FORWARD_BOUND);

  // READY table never overwritten while a send waits for the entry
  logic       waiting;
  logic [3:0] wait_slot;

  assign waiting   = (u_tx.seq_state_q == 2'd1) || (u_tx.seq_state_q == 2'd2);
  assign wait_slot = query_seq[3:0];

  ready_entry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ready_write && live && waiting && query_peers[ready_src] && (ready_seq[3:0] == wait_slot)
     && u_ready.valid_q[wait_slot][ready_src] && (u_ready.high_q[wait_slot][ready_src] == query_seq[4]))
    |-> (ready_seq[4] == query_seq[4]));
`endif

endmodule
