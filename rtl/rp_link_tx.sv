// =============================================================================
// rp_link_tx.sv : link send queue, READY waits, staging and injection
// =============================================================================

module rp_link_tx
  import rp_pkg::*;
#(
    parameter  rp_cfg_t     CFG   = RP_CFG_W64_FULL,
    localparam int unsigned FLITS = CFG.banks / 4,
    localparam int unsigned AW    = rp_bank_aw(CFG),
    localparam int unsigned ROW_W = FLITS * RP_FLIT_W,
    localparam int unsigned PEERS = 1 << RP_TILE_W,
    localparam int unsigned ORDINAL_W = 6
) (
    input  logic                          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [RP_TILE_W-1:0] tile_i,
    input  logic         [RP_TILES_W-1:0] tiles_i,
    input  logic                          on_i,
    input  logic                          live_i,
    input  logic                          ready_push_i,
    input  logic          [RP_PSEQ_W-1:0] ready_seq_i,
    input  logic          [         15:0] ready_tag_i,
    output logic                          ready_space_o,
    input  logic                          open_valid_i,
    input  logic          [ RP_CTX_W-1:0] open_ctx_i,
    input  logic                          uop_valid_i,
    input  rp_link_uop_t                  uop_i,
    output logic                          uop_ready_o,
    output logic          [ RP_CTX_W-1:0] ctx_o,
    input  logic          [RP_PSEQ_W-1:0] seq_i,
    input  logic          [         15:0] tag_i,
    input  logic          [ORDINAL_W-1:0] ordinal_i,
    input  logic          [   RP_CTX-1:0] tainted_i,
    input  logic          [   RP_CTX-1:0] abort_i,
    input  logic          [   RP_CTX-1:0] owed_i,
    output logic          [ORDINAL_W-1:0] query_ordinal_o,
    output logic          [    PEERS-1:0] query_peers_o,
    input  logic                          query_held_i,
    output logic                          rd_valid_o,
    output logic          [ RP_CTX_W-1:0] rd_ctx_o,
    output logic          [       AW-1:0] rd_row_o,
    input  logic                          rd_gnt_i,
    input  logic                          rvalid_i,
    input  logic          [    ROW_W-1:0] rdata_i,
    input  logic                          err_double_i,
    output logic                          inj_req_o,
    output rp_link_hdr_t                  inj_hdr_o,
    output logic          [          4:0] inj_flits_o,
    input  logic                          inj_start_i,
    output logic          [RP_FLIT_W-1:0] inj_data_o,
    output rp_done_t                      tx_done_o,
    output rp_err_t                       tx_err_o
);

  localparam int unsigned LAT = RP_SPAD_LAT;
  localparam int unsigned INDEX_W = (FLITS > 1) ? $clog2(FLITS) : 1;

  // A staged row is held from its job to the read of its last flit, LAT + F + 2
  // cycles, and at full rate a packet leaves every F + 1 cycles.
  localparam int unsigned STAGE = (FLITS >= 4) ? 2 : 4;
  localparam int unsigned STAGE_W = $clog2(STAGE);
  localparam int unsigned READY_DEPTH = 4;
  localparam int unsigned UOP_DEPTH = 2;
  localparam int unsigned DONE_DEPTH = 4;

  typedef logic [STAGE_W-1:0] stage_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [RP_CTX_W-1:0] ctx_t;

  typedef struct packed {
    logic [RP_PSEQ_W-1:0] seq;
    logic [15:0]          tag;
  } ready_t;

  typedef struct packed {
    ctx_t                 ctx;
    logic [RP_PSEQ_W-1:0] seq;
    logic [15:0]          tag;
    logic [RP_XCHG_W-1:0] xchg;
    logic [RP_TILE_W-1:0] dst;
    logic                 bcast;
    logic [15:0]          index;
    logic                 marker;   // no packet, completion only
    logic                 last;     // last of its send micro-operation
  } job_t;

  typedef enum logic [1:0] {
    SEQ_IDLE = 2'd0,
    SEQ_LOOK = 2'd1,
    SEQ_WAIT = 2'd2,
    SEQ_SEND = 2'd3
  } seq_state_e;

  logic [RP_CTX-1:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= abort_i;
    end
  end

  // ---------------------------------------------------------------------------
  // READY queue
  // ---------------------------------------------------------------------------

  localparam int unsigned READY_COUNT_W = $clog2(READY_DEPTH + 1);

  typedef logic [READY_COUNT_W-1:0] ready_count_t;

  ready_t       ready_in;
  ready_t       ready_head;
  logic         ready_valid;
  logic         ready_pop;
  ready_count_t ready_count;
  ready_count_t stale_q;

  assign ready_in = '{seq: ready_seq_i, tag: ready_tag_i};

  // READYs queued before the link turned off are dropped one per cycle. If
  // the link turns on again before they are gone, the rest are still
  // dropped, because no open queues a READY while the link is off.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else if (!on_i) begin
      stale_q <= ready_count - ready_count_t'(ready_pop);
    end else if (ready_pop && (stale_q != '0)) begin
      stale_q <= stale_q - 1'b1;
    end
  end

  rp_fifo #(
      .DEPTH (READY_DEPTH),
      .data_t(ready_t)
  ) u_ready_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ready_push_i),
      .in_ready_o (ready_space_o),
      .in_data_i  (ready_in),
      .out_valid_o(ready_valid),
      .out_ready_i(ready_pop),
      .out_data_o (ready_head),
      .count_o    (ready_count)
  );

  // ---------------------------------------------------------------------------
  // Send queue and sequencer
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */  // rp_cmd handles the wait fields
  rp_link_uop_t               uop_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       uop_valid;
  logic                       uop_pop;
  seq_state_e                 seq_state_q;
  ctx_t                       cur_ctx_q;
  logic                       cur_skip_q;
  logic       [RP_XCHG_W-1:0] cur_xchg_q;
  logic       [RP_TILE_W-1:0] cur_dst_q;
  logic                       cur_bcast_q;
  logic       [RP_PSEQ_W-1:0] cur_seq_q;
  logic       [ORDINAL_W-1:0] cur_ordinal_q;
  logic       [         15:0] cur_tag_q;
  logic       [    PEERS-1:0] cur_peers_q;
  logic       [         15:0] cur_count_q;
  logic       [         15:0] cur_index_q;
  logic       [       AW-1:0] cur_row_q;
  logic       [    PEERS-1:0] peers;

  rp_fifo #(
      .DEPTH (UOP_DEPTH),
      .data_t(rp_link_uop_t)
  ) u_uop_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (uop_valid_i),
      .in_ready_o (uop_ready_o),
      .in_data_i  (uop_i),
      .out_valid_o(uop_valid),
      .out_ready_i(uop_pop),
      .out_data_o (uop_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign ctx_o   = uop_head.hdr.ctx;
  assign uop_pop = (seq_state_q == SEQ_IDLE) && uop_valid;

  // every other tile of the ring, whatever the receivers of the send
  always_comb begin
    for (int unsigned peer = 0; peer < PEERS; peer++) begin
      peers[peer] = (RP_TILES_W'(peer) < tiles_i) && (RP_TILE_W'(peer) != tile_i);
    end
  end

  assign query_ordinal_o = cur_ordinal_q;
  assign query_peers_o   = cur_peers_q;

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  // A job is one packet, or a marker that only completes its micro-operation.
  // Jobs are staged in order, and a job with a row read waits for its data.

  job_t               job_q        [STAGE];
  logic [  STAGE-1:0] job_valid_q;
  logic [  STAGE-1:0] job_read_q;
  logic [  STAGE-1:0] job_data_q;
  logic [  STAGE-1:0] job_poison_q;
  stage_t             job_tail_q;
  stage_t             job_head_q;
  logic               job_push;
  job_t               job_in;
  logic               job_in_read;
  logic               job_in_poison;
  logic               job_pop;
  logic               slot_free;
  logic               rd_pending_q;
  logic               gen_poison;
  logic               gen_packet;
  logic               gen_marker;
  logic               gen_last;

  assign slot_free  = !job_valid_q[job_tail_q];
  assign gen_poison = cur_skip_q || abort_q[cur_ctx_q] || tainted_i[cur_ctx_q];
  assign gen_last   = (cur_count_q == 16'd1);

  // a send whose link is off completes at once, after any packet it staged
  assign gen_marker = slot_free && (((seq_state_q == SEQ_WAIT) && (!on_i || (cur_count_q == '0)))
                                    || ((seq_state_q == SEQ_SEND) && !on_i));
  assign gen_packet = slot_free && on_i && live_i && (seq_state_q == SEQ_SEND)
                      && (gen_poison || !rd_pending_q || rd_gnt_i);
  assign job_push   = gen_marker || gen_packet;

  always_comb begin
    job_in.ctx    = cur_ctx_q;
    job_in.seq    = cur_seq_q;
    job_in.tag    = cur_tag_q;
    job_in.xchg   = cur_xchg_q;
    job_in.dst    = cur_dst_q;
    job_in.bcast  = cur_bcast_q;
    job_in.index  = cur_index_q;
    job_in.marker = gen_marker;
    job_in.last   = gen_marker || gen_last;
    job_in_read   = gen_packet && !gen_poison;
    job_in_poison = gen_packet && gen_poison;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_state_q <= SEQ_IDLE;
    end else begin
      case (seq_state_q)
        SEQ_IDLE: begin
          if (uop_pop) begin
            seq_state_q <= SEQ_LOOK;
          end
        end
        SEQ_LOOK: begin
          seq_state_q <= SEQ_WAIT;
        end
        SEQ_WAIT: begin
          if (gen_marker) begin
            seq_state_q <= SEQ_IDLE;
          end else if (on_i && live_i && query_held_i) begin
            seq_state_q <= SEQ_SEND;
          end
        end
        default: begin
          if (gen_marker || (gen_packet && gen_last)) begin
            seq_state_q <= SEQ_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (uop_pop) begin
      cur_ctx_q   <= uop_head.hdr.ctx;
      cur_skip_q  <= uop_head.hdr.skip;
      cur_xchg_q  <= uop_head.xchg;
      cur_dst_q   <= uop_head.dst;
      cur_bcast_q <= uop_head.bcast;
      cur_seq_q   <= seq_i;
      cur_ordinal_q <= ordinal_i;
      cur_tag_q   <= tag_i;
      cur_peers_q <= peers;
      cur_count_q <= uop_head.packets;
      cur_index_q <= uop_head.first;
      cur_row_q   <= AW'(uop_head.src_row);
    end else if (gen_packet) begin
      cur_count_q <= cur_count_q - 1'b1;
      cur_index_q <= cur_index_q + 1'b1;
      cur_row_q   <= cur_row_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Row reads
  // ---------------------------------------------------------------------------

  stage_t               rd_slot_q;
  logic   [    LAT-1:0] pipe_valid_q;
  stage_t               pipe_slot_q  [LAT];
  stage_t               ret_slot;
  logic                 ret_valid;
  logic   [ RP_CTX-1:0] ecc_seen_q;
  rp_err_t              err_q;
  ctx_t                 ret_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q <= 1'b0;
      pipe_valid_q <= '0;
    end else begin
      if (job_push && job_in_read) begin
        rd_pending_q <= 1'b1;
      end else if (rd_gnt_i) begin
        rd_pending_q <= 1'b0;
      end
      pipe_valid_q <= {pipe_valid_q[LAT-2:0], rd_gnt_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_push && job_in_read) begin
      rd_ctx_o  <= cur_ctx_q;
      rd_row_o  <= cur_row_q;
      rd_slot_q <= job_tail_q;
    end
    pipe_slot_q[0] <= rd_slot_q;
    for (int unsigned stage = 1; stage < LAT; stage++) begin
      pipe_slot_q[stage] <= pipe_slot_q[stage-1];
    end
  end

  assign rd_valid_o = rd_pending_q;
  assign ret_valid  = pipe_valid_q[LAT-1];
  assign ret_slot   = pipe_slot_q[LAT-1];
  assign ret_ctx    = job_q[ret_slot].ctx;

  // one ECC error per opened context; the rest of its packets go poisoned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_seen_q <= '0;
      err_q      <= '0;
    end else begin
      err_q <= '0;
      if (open_valid_i) begin
        ecc_seen_q[open_ctx_i] <= 1'b0;
      end
      if (ret_valid && err_double_i && !ecc_seen_q[ret_ctx]) begin
        err_q.valid         <= 1'b1;
        err_q.ctx           <= ret_ctx;
        err_q.code          <= ERR_ECC;
        ecc_seen_q[ret_ctx] <= 1'b1;
      end
    end
  end

  assign tx_err_o = err_q;

  // ---------------------------------------------------------------------------
  // Staging
  // ---------------------------------------------------------------------------

  logic   [FLITS-1:0]                stage_re;
  logic   [FLITS-1:0][RP_FLIT_W-1:0] stage_rdata;
  logic                              inj_active_q;
  logic   [      4:0]                inj_left_q;
  index_t                            inj_index_q;
  index_t                            cap_index_q;
  logic                              inj_is_ready;
  logic                              inj_job;
  logic                              head_ready;
  logic                              head_packet;
  logic                              head_poison;
  logic                              done_space;
  job_t                              head;

  for (genvar flit = 0; flit < FLITS; flit++) begin : g_stage
    rp_ram_1r1w #(
        .DEPTH(STAGE),
        .WIDTH(RP_FLIT_W)
    ) u_stage (
        .clk_i  (clk_i),
        .we_i   (ret_valid),
        .waddr_i(ret_slot),
        .wdata_i(rdata_i[flit*RP_FLIT_W+:RP_FLIT_W]),
        .re_i   (stage_re[flit]),
        .raddr_i(job_head_q),
        .rdata_o(stage_rdata[flit])
    );
  end

  // ---------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------
  // A READY goes ahead of the data, so a peer waiting for it is never held
  // behind a send that itself waits.

  assign head        = job_q[job_head_q];
  assign head_ready  = job_valid_q[job_head_q] && (!job_read_q[job_head_q] || job_data_q[job_head_q]);
  assign head_packet = head_ready && !head.marker && on_i && live_i && done_space;
  assign head_poison = job_poison_q[job_head_q] || abort_q[head.ctx] || tainted_i[head.ctx];

  assign inj_is_ready = on_i && live_i && ready_valid && (stale_q == '0);
  assign inj_req_o    = !inj_active_q && (inj_is_ready || head_packet);
  assign inj_job      = inj_start_i && !inj_is_ready;

  always_comb begin
    inj_hdr_o = '0;
    inj_hdr_o.src = tile_i;
    inj_hdr_o.bcast = 1'b1;
    if (inj_is_ready) begin
      inj_hdr_o.kind   = LINK_READY;
      inj_hdr_o.seq    = ready_head.seq;
      inj_hdr_o.tag    = ready_head.tag;
    end else begin
      inj_hdr_o.kind   = LINK_DATA;
      inj_hdr_o.dst    = head.dst;
      inj_hdr_o.bcast  = head.bcast;
      inj_hdr_o.poison = head_poison;
      inj_hdr_o.flits  = head_poison ? 5'd0 : 5'(FLITS);
      inj_hdr_o.xchg   = head.xchg;
      inj_hdr_o.seq    = head.seq;
      inj_hdr_o.tag    = head.tag;
      inj_hdr_o.index  = head.index;
    end
  end

  assign inj_flits_o = inj_hdr_o.flits;
  assign ready_pop   = ready_valid && ((inj_start_i && inj_is_ready) || !on_i || (stale_q != '0));

  // flit f of the head row is read in cycle f after the start
  always_comb begin
    for (int unsigned flit = 0; flit < FLITS; flit++) begin
      stage_re[flit] = (inj_job && !head_poison && (flit == 0))
                       || (inj_active_q && (inj_left_q != '0) && (32'(inj_index_q) == flit));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_active_q <= 1'b0;
      inj_left_q   <= '0;
    end else if (inj_job && !head_poison) begin
      inj_active_q <= (FLITS > 1);
      inj_left_q   <= 5'(FLITS - 1);
    end else if (inj_active_q) begin
      inj_left_q <= inj_left_q - 1'b1;
      if (inj_left_q == 5'd1) begin
        inj_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (inj_job) begin
      inj_index_q <= index_t'(1);
    end else if (inj_active_q) begin
      inj_index_q <= inj_index_q + 1'b1;
    end
    cap_index_q <= inj_job ? '0 : inj_index_q;
  end

  assign inj_data_o = stage_rdata[cap_index_q];

  // A job leaves the stage with the read of its last flit, or at its start
  // when it has no data. With the link off, ready jobs leave unsent.
  logic last_read;

  assign last_read = (inj_job && !head_poison && (FLITS == 1)) || (inj_active_q && (inj_left_q == 5'd1));
  assign job_pop   = last_read || (inj_job && head_poison)
                     || (head_ready && done_space && !inj_active_q && (head.marker || !on_i));

  // ---------------------------------------------------------------------------
  // Job table
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= '0;
      job_read_q  <= '0;
      job_data_q  <= '0;
      job_tail_q  <= '0;
      job_head_q  <= '0;
    end else begin
      if (job_pop) begin
        job_valid_q[job_head_q] <= 1'b0;
        job_head_q              <= job_head_q + 1'b1;
      end
      if (job_push) begin
        job_valid_q[job_tail_q] <= 1'b1;
        job_read_q[job_tail_q]  <= job_in_read;
        job_data_q[job_tail_q]  <= 1'b0;
        job_tail_q              <= job_tail_q + 1'b1;
      end
      if (ret_valid) begin
        job_data_q[ret_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_push) begin
      job_q[job_tail_q]        <= job_in;
      job_poison_q[job_tail_q] <= job_in_poison;
    end
    if (ret_valid && err_double_i) begin
      job_poison_q[ret_slot] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  // A completion waits while its context owes an error, so the error reaches
  // the command before the command can finish.

  ctx_t     done_head;
  logic     done_valid;
  logic     done_pop;
  rp_done_t done_q;

  rp_fifo #(
      .DEPTH (DONE_DEPTH),
      .data_t(ctx_t)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_pop && head.last),
      .in_ready_o (done_space),
      .in_data_i  (head.ctx),
      .out_valid_o(done_valid),
      .out_ready_i(done_pop),
      .out_data_o (done_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign done_pop = done_valid && !owed_i[done_head];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q.valid <= done_pop;
      done_q.ctx   <= done_head;
    end
  end

  assign tx_done_o = done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  read_data_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i == ret_valid);

  read_into_waiting_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_valid |-> (job_valid_q[ret_slot] && job_read_q[ret_slot] && !job_data_q[ret_slot]));

  push_into_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_push |-> !job_valid_q[job_tail_q]);

  pop_of_ready_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_pop |-> head_ready);

  // a started packet has its whole row staged
  start_of_staged_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inj_job |-> (head_ready && !head.marker && !inj_active_q));

  done_pushed_with_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (job_pop && head.last) |-> done_space);

  no_stale_ready_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stale_q != '0) |-> !inj_is_ready);

  ready_pushed_with_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_push_i |-> ready_space_o);

  grant_of_pending_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_gnt_i |-> rd_pending_q);

  send_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (uop_pop && uop_head.bcast) |-> (tiles_i > RP_TILES_W'(1)));
`endif

endmodule
