// =============================================================================
// link_harness.sv : receive side of the tile link unit
// =============================================================================

module link_harness
  import rp_pkg::*;
#(
  parameter int unsigned GRANT_WAIT = 4
) (
  input logic                 clk,
  input logic                 on,
  input logic                 send,
  input logic [RP_FLIT_W-1:0] flit,
  input logic                 fwd_start,
  input logic                 wr_gnt
);

  localparam rp_cfg_t     CFG   = RP_CFG_W32_LAYOUT;
  localparam int unsigned FLITS = CFG.banks / 4;
  localparam int unsigned LOOP  = FLITS + 8;
  localparam int unsigned SLOTS = (LOOP + FLITS) / (FLITS + 1) + 1;
  localparam int unsigned AW    = rp_bank_aw(CFG);
  localparam int unsigned ROW_W = FLITS * RP_FLIT_W;

  typedef logic [7:0] count_t;

  // ---------------------------------------------------------------------------
  // Reset and link state
  // ---------------------------------------------------------------------------
  // The link is live while on is held and no protocol error has been seen,
  // as in rp_link; a protocol error keeps it off until on falls.

  logic rst_n;
  logic started_q = 1'b0;
  logic accept_q;
  logic down_q;
  logic start;
  logic live_q;
  logic protocol;

  assign rst_n = started_q;
  assign start = accept_q && !live_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      accept_q <= 1'b0;
      down_q   <= 1'b0;
      live_q   <= 1'b0;
    end else begin
      accept_q <= on && !down_q && !(accept_q && protocol);
      down_q   <= on && (down_q || (accept_q && protocol));
      live_q   <= accept_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Fixed answers of the contexts and of the ring
  // ---------------------------------------------------------------------------

  (* anyconst *) logic [RP_TILE_W-1:0]  tile;
  (* anyconst *) logic [RP_TILES_W-1:0] tiles;
  (* anyconst *) logic [RP_TILE_W-1:0]  downstream;
  (* anyconst *) logic                  lookup_hit;
  (* anyconst *) logic [RP_CTX_W-1:0]   lookup_ctx;
  (* anyconst *) logic [15:0]           lookup_tag;
  (* anyconst *) logic                  lookup_failed;
  (* anyconst *) logic [RP_XCHG_W:0]    lookup_xchgs;
  (* anyconst *) logic [RP_XCHG-1:0]    lookup_pend;
  (* anyconst *) logic [RP_ROW_W-1:0]   lookup_base;
  (* anyconst *) logic [RP_ROW_W-1:0]   lookup_rows;

  // ---------------------------------------------------------------------------
  // Upstream sender
  // ---------------------------------------------------------------------------
  // A packet starts only on a held credit, and its data flits follow without
  // a gap. The credits come back from the unit's pulses.

  logic                 credit;
  logic [4:0]           left_q;
  count_t               up_credits_q;
  logic                 header_sent;
  logic                 flit_valid;
  rp_link_hdr_t         header;

  assign header      = rp_link_hdr_t'(flit[$bits(rp_link_hdr_t)-1:0]);
  assign header_sent = accept_q && (left_q == '0) && send && (up_credits_q != '0);
  assign flit_valid  = accept_q && ((left_q != '0) || header_sent);

  always_ff @(posedge clk) begin
    if (!rst_n || !accept_q) begin
      left_q       <= '0;
      up_credits_q <= '0;
    end else begin
      if (header_sent) begin
        left_q <= header.flits;
      end else if (left_q != '0) begin
        left_q <= left_q - 1'b1;
      end
      up_credits_q <= up_credits_q + count_t'(credit) - count_t'(header_sent);
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  logic                 fwd_req;
  rp_link_hdr_t         fwd_hdr;
  logic [4:0]           fwd_flits;
  logic [RP_FLIT_W-1:0] fwd_data;
  logic                 ready_write;
  logic [RP_TILE_W-1:0] ready_src;
  logic [RP_PSEQ_W-1:0] lookup_seq;
  logic                 arrive;
  logic [RP_CTX_W-1:0]  arrive_ctx;
  logic [RP_XCHG_W-1:0] arrive_xchg;
  logic                 poison;
  logic [RP_CTX_W-1:0]  poison_ctx;
  logic                 wr_valid;
  logic [RP_CTX_W-1:0]  wr_ctx;
  logic [AW-1:0]        wr_row;
  logic [ROW_W-1:0]     wr_data;
  logic                 write_busy;

  rp_link_rx #(
    .CFG  (CFG),
    .SLOTS(SLOTS)
  ) u_rx (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .tile_i         (tile),
    .tiles_i        (tiles),
    .downstream_i   (downstream),
    .accept_i       (accept_q),
    .start_i        (start),
    .flit_valid_i   (flit_valid),
    .flit_i         (flit),
    .credit_o       (credit),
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

  // ---------------------------------------------------------------------------
  // Rules of the output and the scratchpad port
  // ---------------------------------------------------------------------------
  // A forward starts only when requested. A write is granted only while it
  // is shown, and within GRANT_WAIT cycles of the first.

  count_t wr_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !wr_valid || wr_gnt) begin
      wr_wait_q <= '0;
    end else begin
      wr_wait_q <= wr_wait_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!fwd_start || fwd_req);
      assume (!wr_gnt || wr_valid);
      assume (!wr_valid || wr_gnt || (wr_wait_q < count_t'(GRANT_WAIT - 1)));
    end
  end

  // ---------------------------------------------------------------------------
  // Proved properties
  // ---------------------------------------------------------------------------
  // The properties of the unit's own assertions are proved with these: no
  // header without a free slot, the ledger of forwards, writes and frees, and
  // the fill time of the row register.

  logic started_link_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !accept_q) begin
      started_link_q <= 1'b0;
    end else begin
      started_link_q <= 1'b1;
    end
  end

  // the upstream never holds more credits than the buffer has slots
  credits_within_buffer :
  assert property (@(posedge clk) !rst_n || (up_credits_q <= count_t'(SLOTS)));

  // held upstream, owed, in flight and in use add up to the buffer
  credits_conserved :
  assert property (@(posedge clk) !rst_n || !accept_q || !started_link_q
                   || (up_credits_q + count_t'(u_rx.owed_q) + count_t'($countones(u_rx.full_q))
                       + count_t'(credit) == count_t'(SLOTS)));

  // a packet that goes on waits for the forward request only behind the
  // stream and the row write of the packet before it
  count_t forward_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !accept_q || !u_rx.d2_valid_q || !u_rx.d2_fwd_q || fwd_req) begin
      forward_wait_q <= '0;
    end else begin
      forward_wait_q <= forward_wait_q + 1'b1;
    end
  end

  forward_requested_in_bound :
  assert property (@(posedge clk) !rst_n || (forward_wait_q <= count_t'(FLITS + GRANT_WAIT - 1)));

  // a header arrives only into a free slot, and its data into its own slot
  no_flit_without_slot :
  assert property (@(posedge clk) !rst_n || !u_rx.header_in || !u_rx.full_q[u_rx.tail_q]);

  data_flits_stored :
  assert property (@(posedge clk) !rst_n || !u_rx.data_in
                   || ((32'(u_rx.arr_index_q) < FLITS) && u_rx.full_q[u_rx.arr_slot_q]));

  owed_bounded :
  assert property (@(posedge clk) !rst_n || (32'(u_rx.owed_q) <= SLOTS));

  // the row register fills within F + 1 cycles of its take
  count_t filling_q;

  always_ff @(posedge clk) begin
    if (!rst_n || (u_rx.row_state_q != 2'd1)) begin
      filling_q <= '0;
    end else begin
      filling_q <= filling_q + 1'b1;
    end
  end

  filling_bounded :
  assert property (@(posedge clk) !rst_n || (32'(filling_q) <= FLITS + 1));

  // Ledger of the packets between arrival and free, as in the unit: each slot
  // keeps its arrival number and what its decode asked for. A forward and a
  // row write happen once per packet that needs them, in arrival order, and
  // a slot frees in arrival order only after both.
  localparam int unsigned SEQ_W = $clog2(SLOTS) + 2;

  typedef logic [SEQ_W-1:0] seq_t;

  seq_t             arrived_q;
  seq_t             freed_q;
  seq_t         [SLOTS-1:0] slot_seq_q;
  rp_link_hdr_t [SLOTS-1:0] slot_hdr_q;
  logic [SLOTS-1:0] need_fwd_q;
  logic [SLOTS-1:0] need_wr_q;
  logic [SLOTS-1:0] fwd_done_q;
  logic [SLOTS-1:0] wr_done_q;
  logic             fwd_take;
  logic             fwd_order_ok;
  logic             wr_order_ok;

  assign fwd_take = u_rx.d2_take && u_rx.d2_fwd_q;

  always_comb begin
    fwd_order_ok = 1'b1;
    wr_order_ok  = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (u_rx.full_q[slot]
          && (seq_t'(slot_seq_q[slot] - freed_q) < seq_t'(slot_seq_q[u_rx.d2_slot_q] - freed_q))
          && need_fwd_q[slot] && !fwd_done_q[slot]) begin
        fwd_order_ok = 1'b0;
      end
      if (u_rx.full_q[slot]
          && (seq_t'(slot_seq_q[slot] - freed_q) < seq_t'(slot_seq_q[u_rx.row_slot_q] - freed_q))
          && need_wr_q[slot] && !wr_done_q[slot]) begin
        wr_order_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !accept_q) begin
      arrived_q  <= '0;
      freed_q    <= '0;
      fwd_done_q <= '0;
      wr_done_q  <= '0;
    end else begin
      if (u_rx.header_in) begin
        arrived_q                   <= arrived_q + 1'b1;
        fwd_done_q[u_rx.tail_q]     <= 1'b0;
        wr_done_q[u_rx.tail_q]      <= 1'b0;
      end
      if (fwd_take) begin
        fwd_done_q[u_rx.d2_slot_q]  <= 1'b1;
      end
      if (u_rx.row_done) begin
        wr_done_q[u_rx.row_slot_q]  <= 1'b1;
      end
      if (u_rx.free) begin
        freed_q <= freed_q + 1'b1;
      end
    end
    if (u_rx.header_in) begin
      slot_seq_q[u_rx.tail_q] <= arrived_q;
      slot_hdr_q[u_rx.tail_q] <= header;
    end
    if (u_rx.d1_move) begin
      need_fwd_q[u_rx.d1_slot_q] <= u_rx.goes_on && !u_rx.protocol;
      need_wr_q[u_rx.d1_slot_q]  <= u_rx.write && !u_rx.protocol;
    end
  end

  forward_once_in_order :
  assert property (@(posedge clk) !rst_n || !accept_q || !fwd_take
                   || (need_fwd_q[u_rx.d2_slot_q] && !fwd_done_q[u_rx.d2_slot_q]
                       && u_rx.full_q[u_rx.d2_slot_q] && fwd_order_ok));

  write_once_in_order :
  assert property (@(posedge clk) !rst_n || !accept_q || !u_rx.row_done
                   || (need_wr_q[u_rx.row_slot_q] && !wr_done_q[u_rx.row_slot_q]
                       && u_rx.full_q[u_rx.row_slot_q] && wr_order_ok));

  free_in_order_after_both :
  assert property (@(posedge clk) !rst_n || !accept_q || !u_rx.free
                   || ((slot_seq_q[u_rx.head_q] == freed_q)
                       && (!need_fwd_q[u_rx.head_q] || fwd_done_q[u_rx.head_q])
                       && (!need_wr_q[u_rx.head_q] || wr_done_q[u_rx.head_q])));

  slots_match_count :
  assert property (@(posedge clk) !rst_n || !accept_q
                   || (32'(seq_t'(arrived_q - freed_q)) == $countones(u_rx.full_q)));

  // the forward carries the header that arrived in its slot
  forward_of_own_header :
  assert property (@(posedge clk) !rst_n || !accept_q || !fwd_take
                   || (fwd_hdr == slot_hdr_q[u_rx.d2_slot_q]));

  // ---------------------------------------------------------------------------
  // Reached states
  // ---------------------------------------------------------------------------

  buffer_full :
  cover property (@(posedge clk) rst_n && accept_q && (u_rx.full_q == '1));

  forward_behind_write :
  cover property (@(posedge clk) rst_n && (forward_wait_q == count_t'(FLITS + GRANT_WAIT - 1)));

endmodule
