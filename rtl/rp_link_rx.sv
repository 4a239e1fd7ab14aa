// =============================================================================
// rp_link_rx.sv : link input buffer, decode, row writes and forwarding
// =============================================================================

module rp_link_rx
  import rp_pkg::*;
#(
    parameter  rp_cfg_t     CFG     = RP_CFG_W64_FULL,
    parameter  int unsigned SLOTS   = 3,
    localparam int unsigned FLITS   = CFG.banks / 4,
    localparam int unsigned AW      = rp_bank_aw(CFG),
    localparam int unsigned ROW_W   = FLITS * RP_FLIT_W,
    localparam int unsigned SLOT_W  = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned COUNT_W = $clog2(SLOTS + 1)
) (
    input  logic                          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [RP_TILE_W-1:0] tile_i,
    input  logic         [RP_TILES_W-1:0] tiles_i,
    input  logic          [RP_TILE_W-1:0] downstream_i,
    input  logic                          accept_i,
    input  logic                          start_i,
    input  logic                          flit_valid_i,
    input  logic          [RP_FLIT_W-1:0] flit_i,
    output logic                          credit_o,
    output logic                          fwd_req_o,
    output rp_link_hdr_t                  fwd_hdr_o,
    output logic          [          4:0] fwd_flits_o,
    input  logic                          fwd_start_i,
    output logic          [RP_FLIT_W-1:0] fwd_data_o,
    output logic                          ready_write_o,
    output logic          [RP_TILE_W-1:0] ready_src_o,
    output logic          [RP_PSEQ_W-1:0] lookup_seq_o,
    input  logic                          lookup_hit_i,
    input  logic          [ RP_CTX_W-1:0] lookup_ctx_i,
    input  logic          [         15:0] lookup_tag_i,
    input  logic                          lookup_failed_i,
    input  logic          [  RP_XCHG_W:0] lookup_xchgs_i,
    input  logic          [  RP_XCHG-1:0] lookup_pend_i,
    input  logic          [ RP_ROW_W-1:0] lookup_base_i,
    input  logic          [ RP_ROW_W-1:0] lookup_rows_i,
    output logic                          arrive_o,
    output logic          [ RP_CTX_W-1:0] arrive_ctx_o,
    output logic          [RP_XCHG_W-1:0] arrive_xchg_o,
    output logic                          poison_o,
    output logic          [ RP_CTX_W-1:0] poison_ctx_o,
    output logic                          protocol_o,
    output logic                          wr_valid_o,
    output logic          [ RP_CTX_W-1:0] wr_ctx_o,
    output logic          [       AW-1:0] wr_row_o,
    output logic          [    ROW_W-1:0] wr_data_o,
    input  logic                          wr_gnt_i,
    output logic                          write_busy_o
);

  localparam int unsigned INDEX_W = (FLITS > 1) ? $clog2(FLITS) : 1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [RP_CTX_W-1:0] ctx_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    ROW_EMPTY   = 2'd0,
    ROW_FILLING = 2'd1,
    ROW_PENDING = 2'd2
  } row_state_e;

  if ((CFG.banks % 4) != 0 || FLITS > 31 || SLOTS < 2) begin : g_size_check
    $error("rp_link_rx: a row must be 1 to 31 flits and the buffer at least two packets");
  end

  function automatic slot_t next_slot(slot_t slot);
    return (32'(slot) == SLOTS - 1) ? '0 : slot + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Arrival
  // ---------------------------------------------------------------------------
  // A header whose flit count is neither 0 nor F is not stored: it is a
  // protocol error, and the tile is down from the next cycle on.

  rp_link_hdr_t                   hdr_q           [SLOTS];
  logic         [      SLOTS-1:0] full_q;
  logic         [      SLOTS-1:0] done_q;
  logic         [      SLOTS-1:0] count_q;
  ctx_t                           count_ctx_q     [SLOTS];
  logic         [RP_XCHG_W-1:0]   count_xchg_q    [SLOTS];
  slot_t                          tail_q;
  slot_t                          head_q;
  slot_t                          dec_q;
  count_t                         undecoded_q;
  slot_t                          arr_slot_q;
  logic         [            4:0] arr_left_q;
  logic         [            4:0] arr_index_q;
  logic                           header_seen;
  logic                           header_bad;
  logic                           header_in;
  logic                           data_in;
  rp_link_hdr_t                   header;

  assign header      = rp_link_hdr_t'(flit_i[$bits(rp_link_hdr_t)-1:0]);
  assign header_seen = accept_i && flit_valid_i && (arr_left_q == '0);
  assign header_bad  = (header.flits != '0) && (header.flits != 5'(FLITS));
  assign header_in   = header_seen && !header_bad;
  assign data_in     = accept_i && flit_valid_i && (arr_left_q != '0);

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  // D1 takes the oldest undecoded header, straight from the input when none
  // waits. D2 holds the decision until the stream takes the packet.

  logic                           d1_valid_q;
  slot_t                          d1_slot_q;
  rp_link_hdr_t                   d1_hdr_q;
  logic                           d1_load;
  logic                           d1_bypass;
  logic                           d1_move;

  logic                           d2_valid_q;
  slot_t                          d2_slot_q;
  rp_link_hdr_t                   d2_hdr_q;
  logic                           d2_fwd_q;
  logic                           d2_write_q;
  ctx_t                           d2_ctx_q;
  logic         [         AW-1:0] d2_row_q;
  logic         [            4:0] d2_flits_q;
  logic                           d2_take;

  assign d1_move   = accept_i && d1_valid_q && (!d2_valid_q || d2_take);
  assign d1_bypass = (undecoded_q == '0) && header_in;
  assign d1_load   = accept_i && ((undecoded_q != '0) || header_in) && (!d1_valid_q || d1_move);

  assign lookup_seq_o = d1_hdr_q.seq;

  logic          is_ready;
  logic          is_data;
  logic          well_formed;
  logic          for_us;
  logic          goes_on;
  logic          context_ok;
  logic          write;
  logic          last;
  logic          protocol;
  logic [AW-1:0] row;

  always_comb begin
    is_ready    = (d1_hdr_q.kind == LINK_READY);
    is_data     = (d1_hdr_q.kind == LINK_DATA);
    well_formed = (is_ready && (d1_hdr_q.flits == '0))
                  || (is_data && (d1_hdr_q.flits == (d1_hdr_q.poison ? 5'd0 : 5'(FLITS)))
                      && (d1_hdr_q.bcast || (RP_TILES_W'(d1_hdr_q.dst) < tiles_i)));
    well_formed = well_formed && (d1_hdr_q.src != tile_i) && (RP_TILES_W'(d1_hdr_q.src) < tiles_i);

    // every READY is a broadcast
    for_us      = well_formed && is_data && (d1_hdr_q.bcast || (d1_hdr_q.dst == tile_i));
    goes_on     = well_formed && ((is_ready || d1_hdr_q.bcast) ? (downstream_i != d1_hdr_q.src)
                                                                : (d1_hdr_q.dst != tile_i));

    context_ok  = lookup_hit_i && (lookup_tag_i == d1_hdr_q.tag)
                  && ({1'b0, d1_hdr_q.xchg} < lookup_xchgs_i) && lookup_pend_i[d1_hdr_q.xchg]
                  && (d1_hdr_q.index < lookup_rows_i);
    write       = for_us && context_ok && !d1_hdr_q.poison && !lookup_failed_i;
    last        = (d1_hdr_q.index == lookup_rows_i - 1'b1);
    protocol    = !well_formed || (for_us && !context_ok);
    row         = AW'(lookup_base_i + RP_ROW_W'(d1_hdr_q.xchg) * lookup_rows_i + d1_hdr_q.index);
  end

  // the tile goes down from the cycle after a protocol error, so nothing of
  // the discarded packet is acted on
  assign protocol_o = (d1_move && protocol) || (header_seen && header_bad);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_write_o <= 1'b0;
      poison_o      <= 1'b0;
    end else begin
      ready_write_o <= d1_move && well_formed && is_ready;
      poison_o      <= d1_move && for_us && context_ok && d1_hdr_q.poison;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d1_move) begin
      ready_src_o  <= d1_hdr_q.src;
      poison_ctx_o <= lookup_ctx_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else if (!accept_i) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      if (d1_load) begin
        d1_valid_q <= 1'b1;
      end else if (d1_move) begin
        d1_valid_q <= 1'b0;
      end
      if (d1_move) begin
        d2_valid_q <= !protocol;
      end else if (d2_take) begin
        d2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (d1_load) begin
      d1_slot_q <= d1_bypass ? tail_q : dec_q;
      d1_hdr_q  <= d1_bypass ? header : hdr_q[dec_q];
    end
    if (d1_move) begin
      d2_slot_q  <= d1_slot_q;
      d2_hdr_q   <= d1_hdr_q;
      d2_fwd_q   <= goes_on;
      d2_write_q <= write;
      d2_ctx_q   <= lookup_ctx_i;
      d2_row_q   <= row;
      d2_flits_q <= (goes_on || write) ? d1_hdr_q.flits : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  // The decoded packet at the head of the stream reads its data flits, one
  // per cycle, into the row register and to the output. Flit f is read at
  // least one cycle after it was written, and an upstream packet never
  // pauses, so a stream may start before the whole packet is in.

  row_state_e                              row_state_q;
  logic                                    row_stale_q;
  logic                                    row_free;
  logic       [          4:0]              iss_left_q;
  index_t                                  iss_index_q;
  slot_t                                   iss_slot_q;
  logic                                    cap_valid_q;
  index_t                                  cap_index_q;
  slot_t                                   cap_slot_q;
  logic                                    cap_write_q;
  logic                                    cap_last_q;
  logic                                    take_ok;
  logic                                    take_read;
  logic       [    FLITS-1:0]              read_en;
  slot_t                                   read_slot;
  logic       [    FLITS-1:0][RP_FLIT_W-1:0] rdata;
  logic       [    FLITS-1:0][RP_FLIT_W-1:0] row_q;
  ctx_t                                    row_ctx_q;
  logic       [       AW-1:0]              row_addr_q;
  slot_t                                   row_slot_q;
  logic                                    row_done;

  assign row_free  = (row_state_q == ROW_EMPTY) || ((row_state_q == ROW_PENDING) && wr_gnt_i);
  assign take_ok   = accept_i && d2_valid_q && (iss_left_q == '0) && (!d2_write_q || row_free);
  assign fwd_req_o = take_ok && d2_fwd_q;
  assign d2_take   = take_ok && (!d2_fwd_q || fwd_start_i);
  assign take_read = d2_take && (d2_flits_q != '0);
  assign read_slot = take_read ? d2_slot_q : iss_slot_q;

  always_comb begin
    for (int unsigned flit = 0; flit < FLITS; flit++) begin
      read_en[flit] = take_read ? (flit == 0) : ((iss_left_q != '0) && (32'(iss_index_q) == flit));
    end
  end

  for (genvar flit = 0; flit < FLITS; flit++) begin : g_buffer
    rp_ram_1r1w #(
        .DEPTH(SLOTS),
        .WIDTH(RP_FLIT_W)
    ) u_buffer (
        .clk_i  (clk_i),
        .we_i   (data_in && (32'(arr_index_q) == flit)),
        .waddr_i(arr_slot_q),
        .wdata_i(flit_i),
        .re_i   (read_en[flit]),
        .raddr_i(read_slot),
        .rdata_o(rdata[flit])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_left_q  <= '0;
      cap_valid_q <= 1'b0;
    end else if (!accept_i) begin
      iss_left_q  <= '0;
      cap_valid_q <= 1'b0;
    end else begin
      cap_valid_q <= |read_en;
      if (take_read) begin
        iss_left_q <= d2_flits_q - 1'b1;
      end else if (iss_left_q != '0) begin
        iss_left_q <= iss_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_read) begin
      iss_index_q <= index_t'(1);
      iss_slot_q  <= d2_slot_q;
      cap_index_q <= '0;
      cap_slot_q  <= d2_slot_q;
      cap_write_q <= d2_write_q;
      cap_last_q  <= (d2_flits_q == 5'd1);
    end else if (iss_left_q != '0) begin
      iss_index_q <= iss_index_q + 1'b1;
      cap_index_q <= iss_index_q;
      cap_last_q  <= (iss_left_q == 5'd1);
    end
    if (cap_valid_q && cap_write_q) begin
      row_q[cap_index_q] <= rdata[cap_index_q];
    end
  end

  assign fwd_data_o  = rdata[cap_index_q];
  assign fwd_hdr_o   = d2_hdr_q;
  assign fwd_flits_o = d2_flits_q;

  // ---------------------------------------------------------------------------
  // Row write
  // ---------------------------------------------------------------------------
  // The request is presented from the cycle after the last flit is captured
  // and held until its grant, also once the link is off, because the port
  // may already show it to the scratchpad. A write granted after the link
  // went off marks no slot.

  logic filled;

  assign filled       = cap_valid_q && cap_last_q && cap_write_q;
  assign wr_valid_o   = (row_state_q == ROW_PENDING);
  assign wr_ctx_o     = row_ctx_q;
  assign wr_row_o     = row_addr_q;
  assign wr_data_o    = row_q;
  assign write_busy_o = (row_state_q != ROW_EMPTY);
  assign row_done     = (row_state_q == ROW_PENDING) && wr_gnt_i && !row_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_state_q <= ROW_EMPTY;
      row_stale_q <= 1'b0;
    end else begin
      case (row_state_q)
        ROW_EMPTY: begin
          row_stale_q <= 1'b0;
          if (d2_take && d2_write_q) begin
            row_state_q <= ROW_FILLING;
          end
        end
        ROW_FILLING: begin
          if (!accept_i) begin
            row_state_q <= ROW_EMPTY;
          end else if (filled) begin
            row_state_q <= ROW_PENDING;
          end
        end
        default: begin
          if (!accept_i) begin
            row_stale_q <= 1'b1;
          end
          if (wr_gnt_i) begin
            row_state_q <= (d2_take && d2_write_q) ? ROW_FILLING : ROW_EMPTY;
            row_stale_q <= 1'b0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (d2_take && d2_write_q) begin
      row_ctx_q  <= d2_ctx_q;
      row_addr_q <= d2_row_q;
      row_slot_q <= d2_slot_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Slots and credits
  // ---------------------------------------------------------------------------
  // A slot frees in arrival order once its packet is written or discarded and
  // forwarded whole, and only then counts towards its exchange, so an exchange
  // is complete only once every earlier row of it has landed. Every slot is
  // given upstream as a credit once the link starts, and again as it frees.

  logic   stream_done;
  logic   free;
  logic   credit;
  count_t owed_q;

  assign stream_done = cap_valid_q && cap_last_q && !cap_write_q;
  assign free        = full_q[head_q] && done_q[head_q];
  assign credit      = (owed_q != '0) || free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q      <= '0;
      done_q      <= '0;
      tail_q      <= '0;
      head_q      <= '0;
      dec_q       <= '0;
      undecoded_q <= '0;
      arr_left_q  <= '0;
      arr_index_q <= '0;
      arr_slot_q  <= '0;
      owed_q      <= '0;
      credit_o    <= 1'b0;
      arrive_o    <= 1'b0;
    end else if (!accept_i) begin
      full_q      <= '0;
      done_q      <= '0;
      tail_q      <= '0;
      head_q      <= '0;
      dec_q       <= '0;
      undecoded_q <= '0;
      arr_left_q  <= '0;
      arr_index_q <= '0;
      owed_q      <= '0;
      credit_o    <= 1'b0;
      arrive_o    <= 1'b0;
    end else begin
      if (header_in) begin
        full_q[tail_q] <= 1'b1;
        tail_q         <= next_slot(tail_q);
        arr_slot_q     <= tail_q;
        arr_left_q     <= header.flits;
        arr_index_q    <= '0;
      end else if (data_in) begin
        arr_left_q  <= arr_left_q - 1'b1;
        arr_index_q <= arr_index_q + 1'b1;
      end
      if (d1_load) begin
        dec_q <= next_slot(dec_q);
      end
      undecoded_q <= undecoded_q + count_t'(header_in) - count_t'(d1_load);

      if (d1_move && protocol) begin
        done_q[d1_slot_q] <= 1'b1;
      end
      if (d2_take && (d2_flits_q == '0)) begin
        done_q[d2_slot_q] <= 1'b1;
      end
      if (stream_done) begin
        done_q[cap_slot_q] <= 1'b1;
      end
      if (row_done) begin
        done_q[row_slot_q] <= 1'b1;
      end
      if (free) begin
        full_q[head_q] <= 1'b0;
        done_q[head_q] <= 1'b0;
        head_q         <= next_slot(head_q);
      end

      owed_q   <= owed_q + (start_i ? count_t'(SLOTS) : '0) + count_t'(free) - count_t'(credit);
      credit_o <= credit;
      arrive_o <= free && count_q[head_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_in) begin
      hdr_q[tail_q] <= header;
    end
    if (d1_move) begin
      count_q[d1_slot_q]      <= for_us && context_ok && last;
      count_ctx_q[d1_slot_q]  <= lookup_ctx_i;
      count_xchg_q[d1_slot_q] <= d1_hdr_q.xchg;
    end
    if (free) begin
      arrive_ctx_o  <= count_ctx_q[head_q];
      arrive_xchg_o <= count_xchg_q[head_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // a packet arrives only into a free slot, which its credit promised
  no_flit_without_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_in |-> !full_q[tail_q]);

  data_flits_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_in |-> (32'(arr_index_q) < FLITS));

  // slots in use, credits owed upstream and credits held upstream add up to
  // the buffer, so the owed count never passes it
  owed_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(owed_q) <= SLOTS);

  undecoded_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(undecoded_q) <= SLOTS);

  // a flit is read only once it has arrived
  logic [4:0] read_index;

  assign read_index = take_read ? '0 : 5'(iss_index_q);

  read_after_arrival :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((|read_en) && (read_slot == arr_slot_q) && (arr_left_q != '0)) |-> (arr_index_q > read_index));

  stream_of_held_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|read_en) |-> full_q[read_slot]);

  row_written_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (d2_take && d2_write_q) |-> row_free);

  grant_of_presented_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_gnt_i |-> wr_valid_o);

  forward_start_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_start_i |-> fwd_req_o);

  // the row register fills within F + 1 cycles of its take, so a packet that
  // goes on waits for the stream and the row write of the one before it
  logic [5:0] filling_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= '0;
    end else begin
      filling_q <= (row_state_q == ROW_FILLING) ? filling_q + 1'b1 : '0;
    end
  end

  filling_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(filling_q) <= FLITS + 1);

  // Ledger of the packets between arrival and free: each slot keeps its
  // arrival number and what its decode asked for. A forward and a row write
  // happen once per packet that needs them, in arrival order, and a slot
  // frees in arrival order only after both.
  localparam int unsigned SEQ_W = SLOT_W + 2;

  typedef logic [SEQ_W-1:0] seq_t;

  seq_t             arrived_q;
  seq_t             freed_q;
  seq_t             slot_seq_q  [SLOTS];
  logic [SLOTS-1:0] need_fwd_q;
  logic [SLOTS-1:0] need_wr_q;
  logic [SLOTS-1:0] fwd_done_q;
  logic [SLOTS-1:0] wr_done_q;
  logic             fwd_take;
  logic             fwd_order_ok;
  logic             wr_order_ok;

  assign fwd_take = d2_take && d2_fwd_q;

  // every held packet that arrived earlier has had its forward or write
  always_comb begin
    fwd_order_ok = 1'b1;
    wr_order_ok  = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (full_q[slot] && (seq_t'(slot_seq_q[slot] - freed_q) < seq_t'(slot_seq_q[d2_slot_q] - freed_q))
          && need_fwd_q[slot] && !fwd_done_q[slot]) begin
        fwd_order_ok = 1'b0;
      end
      if (full_q[slot] && (seq_t'(slot_seq_q[slot] - freed_q) < seq_t'(slot_seq_q[row_slot_q] - freed_q))
          && need_wr_q[slot] && !wr_done_q[slot]) begin
        wr_order_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q  <= '0;
      freed_q    <= '0;
      fwd_done_q <= '0;
      wr_done_q  <= '0;
    end else if (!accept_i) begin
      arrived_q  <= '0;
      freed_q    <= '0;
      fwd_done_q <= '0;
      wr_done_q  <= '0;
    end else begin
      if (header_in) begin
        arrived_q             <= arrived_q + 1'b1;
        fwd_done_q[tail_q]    <= 1'b0;
        wr_done_q[tail_q]     <= 1'b0;
      end
      if (fwd_take) begin
        fwd_done_q[d2_slot_q] <= 1'b1;
      end
      if (row_done) begin
        wr_done_q[row_slot_q] <= 1'b1;
      end
      if (free) begin
        freed_q <= freed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_in) begin
      slot_seq_q[tail_q] <= arrived_q;
    end
    if (d1_move) begin
      need_fwd_q[d1_slot_q] <= goes_on && !protocol;
      need_wr_q[d1_slot_q]  <= write && !protocol;
    end
  end

  forward_once_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (accept_i && fwd_take) |-> (need_fwd_q[d2_slot_q] && !fwd_done_q[d2_slot_q] && full_q[d2_slot_q]
                                && fwd_order_ok));

  write_once_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (accept_i && row_done) |-> (need_wr_q[row_slot_q] && !wr_done_q[row_slot_q] && full_q[row_slot_q]
                                && wr_order_ok));

  free_in_order_after_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (accept_i && free) |-> ((slot_seq_q[head_q] == freed_q)
                            && (!need_fwd_q[head_q] || fwd_done_q[head_q])
                            && (!need_wr_q[head_q] || wr_done_q[head_q])));

  slots_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept_i |-> (32'(seq_t'(arrived_q - freed_q)) == $countones(full_q)));
`endif

endmodule
