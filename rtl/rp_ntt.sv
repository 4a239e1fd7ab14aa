// =============================================================================
// rp_ntt.sv : two-pass NTT and INTT engine on the shared lanes
// =============================================================================

module rp_ntt #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type spad_req_t = logic,
    parameter type spad_rsp_t = logic,
    parameter type lane_req_t = logic,
    parameter type lane_rsp_t = logic
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  rp_pkg::rp_const_wr_t const_wr_i,
    input  logic                 uop_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a transform uses src_a and dst only
    input  rp_pkg::rp_lane_uop_t uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 uop_ready_o,
    output rp_pkg::rp_done_t     done_o,
    output rp_pkg::rp_err_t      err_o,
    output spad_req_t            spad_req_o,
    input  spad_rsp_t            spad_rsp_i,
    output lane_req_t            lane_req_o,
    input  lane_rsp_t            lane_rsp_i,
    output logic                 busy_o,
    output logic                 bfly_o
);

  import rp_pkg::*;
  import rp_ntt_pkg::*;

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned WIDTH = CFG.word_bits;
  localparam int unsigned LOG_L = $clog2(CFG.lanes);
  localparam int unsigned HALF_W = CFG.lanes * CFG.word_bits;
  localparam int unsigned ADDR_W = NTT_LOG_TILE;
  localparam int unsigned RING = twf_ring(CFG);
  localparam int unsigned RING_W = $clog2(RING);

  typedef logic [NTT_TILE_W:0] tptr_t;

  function automatic logic in_group(logic [NTT_QUEUE_W-1:0] entry, logic [NTT_QUEUE_W-1:0] first,
                                    logic [3:0] count);
    logic [NTT_QUEUE_W-1:0] distance;
    distance = entry - first;
    return 5'(distance) < 5'(count);
  endfunction

  // ---------------------------------------------------------------------------
  // Micro-operation queue
  // ---------------------------------------------------------------------------

  ntt_entry_t [NTT_QUEUE-1:0] entry_q;
  ntt_qptr_t                  head_q;
  ntt_qptr_t                  tail_q;
  logic       [NTT_QUEUE-1:0] complete_q;
  logic       [NTT_QUEUE-1:0] written_q;
  logic       [NTT_QUEUE-1:0] released_q;
  logic       [NTT_QUEUE-1:0] reported_q;
  logic                       accept;
  logic                       retire;
  ntt_qptr_t                  free_ptr;

  assign uop_ready_o = (tail_q - head_q) != ntt_qptr_t'(NTT_QUEUE);
  assign accept = uop_valid_i && uop_ready_o;
  assign retire = (head_q != tail_q) && complete_q[head_q[NTT_QUEUE_W-1:0]] && ntt_before(
      head_q, free_ptr
  );
  assign busy_o = (head_q != tail_q);

  // ---------------------------------------------------------------------------
  // Tile ring: scheduled, loading, loaded, computed, stored
  // ---------------------------------------------------------------------------

  ntt_tile_t [NTT_TILES-1:0] tile_q;
  tptr_t                     write_ptr_q;
  tptr_t                     load_ptr_q;
  tptr_t                     landed_ptr_q;
  tptr_t                     compute_ptr_q;
  tptr_t                     store_ptr_q;

  logic                      sched_push;
  ntt_tile_t                 sched_tile;
  logic                      sched_skip;
  /* verilator lint_off UNUSEDSIGNAL */  // entry pointers index the queue without their wrap bit
  ntt_qptr_t                 sched_skip_limb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      sched_want;
  logic                      load_avail;
  logic                      load_next;
  logic                      load_landed;
  logic                      store_avail;
  logic                      store_next;
  logic                      core_next;
  logic      [          1:0] slot_busy;
  ntt_tile_t                 load_tile;
  ntt_tile_t                 store_tile;
  ntt_tile_t                 core_tile;
  ntt_tile_t                 follow_tile;
  ntt_qptr_t                 build_ptr;
  logic      [   RING_W-1:0] build_words;
  tptr_t                     follow_ptr;
  logic                      follow_ready;

  assign load_tile = tile_q[load_ptr_q[NTT_TILE_W-1:0]];
  assign store_tile = tile_q[store_ptr_q[NTT_TILE_W-1:0]];
  assign core_tile = tile_q[compute_ptr_q[NTT_TILE_W-1:0]];
  assign follow_ptr = compute_ptr_q + 1'b1;
  assign follow_tile = tile_q[follow_ptr[NTT_TILE_W-1:0]];
  assign follow_ready = (compute_ptr_q != landed_ptr_q) && (follow_ptr != landed_ptr_q);
  assign sched_want  = (write_ptr_q == load_ptr_q) && ((write_ptr_q - store_ptr_q) < tptr_t'(NTT_TILES));
  assign load_avail  = (load_ptr_q != write_ptr_q) && ((load_ptr_q - store_ptr_q) < tptr_t'(2))
                     && (!load_tile.hazard || (store_ptr_q == load_ptr_q));
  assign store_avail = (store_ptr_q != compute_ptr_q) && !slot_busy[store_ptr_q[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q   <= '0;
      load_ptr_q    <= '0;
      landed_ptr_q  <= '0;
      compute_ptr_q <= '0;
      store_ptr_q   <= '0;
    end else begin
      write_ptr_q   <= write_ptr_q + tptr_t'(sched_push);
      load_ptr_q    <= load_ptr_q + tptr_t'(load_next);
      landed_ptr_q  <= landed_ptr_q + tptr_t'(load_landed);
      compute_ptr_q <= compute_ptr_q + tptr_t'(core_next);
      store_ptr_q   <= store_ptr_q + tptr_t'(store_next);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_push) begin
      tile_q[write_ptr_q[NTT_TILE_W-1:0]] <= sched_tile;
    end
  end

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  rp_ntt_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entry_i      (entry_q),
      .tail_i       (tail_q),
      .incoming_i   (accept),
      .skip_o       (sched_skip),
      .skip_limb_o  (sched_skip_limb),
      .build_ptr_i  (build_ptr),
      .build_words_i(build_words),
      .want_i       (sched_want),
      .push_o       (sched_push),
      .tile_o       (sched_tile)
  );

  // twiddles
  logic      [NTT_QUEUE-1:0][RING_W-1:0] table_base;
  logic                                  tw_re;
  logic      [   RING_W-1:0]             tw_addr;
  logic      [    LOG_L-1:0]             tw_offset;
  logic      [    LOG_L-1:0]             tw_mask;
  logic      [          2:0]             tw_shift;
  logic      [    LANES-1:0][ WIDTH-1:0] tw;
  logic                                  row_tile;
  /* verilator lint_off UNUSEDSIGNAL */  // entry pointers index the queue without their wrap bit
  ntt_qptr_t                             group_first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [          3:0]             group_count;

  rp_twf #(
      .CFG(CFG)
  ) u_twf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .const_wr_i   (const_wr_i),
      .entry_i      (entry_q),
      .tail_i       (tail_q),
      .released_i   (released_q),
      .row_tile_i   (row_tile),
      .row_first_i  (group_first),
      .row_count_i  (group_count),
      .build_ptr_o  (build_ptr),
      .build_words_o(build_words),
      .base_o       (table_base),
      .free_ptr_o   (free_ptr),
      .tw_re_i      (tw_re),
      .tw_addr_i    (tw_addr),
      .tw_offset_i  (tw_offset),
      .tw_mask_i    (tw_mask),
      .tw_shift_i   (tw_shift),
      .tw_o         (tw)
  );

  // local buffers
  logic                                      core_re;
  logic                                      core_rslot;
  logic                                      core_rslot_load;
  logic                                      core_rslot_next;
  logic [       1:0][ADDR_W-1:0]             core_raddr;
  logic                                      core_we;
  logic                                      core_wslot;
  logic                                      core_we_next;
  logic                                      core_wslot_next;
  logic [       1:0][ADDR_W-1:0]             core_waddr;
  logic [       1:0][HALF_W-1:0]             core_wdata;
  logic                                      move_re;
  logic                                      move_rslot;
  logic                                      move_rslot_load;
  logic                                      move_rslot_next;
  logic [ADDR_W-1:0]                         move_raddr;
  logic                                      move_we;
  logic                                      move_wslot;
  logic                                      move_we_next;
  logic                                      move_wslot_next;
  logic [ADDR_W-1:0]                         move_waddr;
  logic [       1:0][HALF_W-1:0]             move_wdata;
  logic [       1:0][       1:0][HALF_W-1:0] buf_rdata;

  rp_ntt_buf #(
      .WIDTH(WIDTH),
      .LANES(LANES)
  ) u_buf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_re_i        (core_re),
      .core_rslot_i     (core_rslot),
      .core_rslot_load_i(core_rslot_load),
      .core_rslot_next_i(core_rslot_next),
      .core_raddr_i     (core_raddr),
      .core_we_i        (core_we),
      .core_wslot_i     (core_wslot),
      .core_we_next_i   (core_we_next),
      .core_wslot_next_i(core_wslot_next),
      .core_waddr_i     (core_waddr),
      .core_wdata_i     (core_wdata),
      .move_re_i        (move_re),
      .move_rslot_i     (move_rslot),
      .move_rslot_load_i(move_rslot_load),
      .move_rslot_next_i(move_rslot_next),
      .move_raddr_i     (move_raddr),
      .move_we_i        (move_we),
      .move_wslot_i     (move_wslot),
      .move_we_next_i   (move_we_next),
      .move_wslot_next_i(move_wslot_next),
      .move_waddr_i     (move_waddr),
      .move_wdata_i     (move_wdata),
      .rdata_o          (buf_rdata)
  );

  // compute
  logic release_limbs;

  rp_ntt_core #(
      .CFG       (CFG),
      .lane_req_t(lane_req_t),
      .lane_rsp_t(lane_rsp_t)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tile_i          (core_tile),
      .tile_slot_i     (compute_ptr_q[0]),
      .tile_ready_i    (compute_ptr_q != landed_ptr_q),
      .tile_next_o     (core_next),
      .follow_tile_i   (follow_tile),
      .follow_ready_i  (follow_ready),
      .entry_i         (entry_q),
      .build_ptr_i     (build_ptr),
      .build_words_i   (build_words),
      .base_i          (table_base),
      .tw_re_o         (tw_re),
      .tw_addr_o       (tw_addr),
      .tw_offset_o     (tw_offset),
      .tw_mask_o       (tw_mask),
      .tw_shift_o      (tw_shift),
      .tw_i            (tw),
      .buf_re_o        (core_re),
      .buf_rslot_o     (core_rslot),
      .buf_rslot_load_o(core_rslot_load),
      .buf_rslot_next_o(core_rslot_next),
      .buf_raddr_o     (core_raddr),
      .buf_we_o        (core_we),
      .buf_wslot_o     (core_wslot),
      .buf_we_next_o   (core_we_next),
      .buf_wslot_next_o(core_wslot_next),
      .buf_waddr_o     (core_waddr),
      .buf_wdata_o     (core_wdata),
      .buf_rdata_i     (buf_rdata),
      .lane_req_o      (lane_req_o),
      .lane_rsp_i      (lane_rsp_i),
      .slot_busy_o     (slot_busy),
      .release_o       (release_limbs),
      .row_tile_o      (row_tile),
      .group_first_o   (group_first),
      .group_count_o   (group_count)
  );

  // scratchpad traffic
  logic            store_complete;
  logic            store_written;
  ntt_qptr_t       event_first;
  logic      [3:0] event_count;
  logic            load_grant;
  /* verilator lint_off UNUSEDSIGNAL */  // read by an assertion only
  ntt_qptr_t       load_limb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            load_second;
  logic            read_err;
  /* verilator lint_off UNUSEDSIGNAL */  // entry pointers index the queue without their wrap bit
  ntt_qptr_t       read_err_limb;
  /* verilator lint_on UNUSEDSIGNAL */

  rp_ntt_move #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t)
  ) u_move (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .load_tile_i     (load_tile),
      .load_slot_i     (load_ptr_q[0]),
      .load_avail_i    (load_avail),
      .load_next_o     (load_next),
      .load_landed_o   (load_landed),
      .store_tile_i    (store_tile),
      .store_slot_i    (store_ptr_q[0]),
      .store_avail_i   (store_avail),
      .store_next_o    (store_next),
      .entry_i         (entry_q),
      .buf_re_o        (move_re),
      .buf_rslot_o     (move_rslot),
      .buf_rslot_load_o(move_rslot_load),
      .buf_rslot_next_o(move_rslot_next),
      .buf_raddr_o     (move_raddr),
      .buf_we_o        (move_we),
      .buf_wslot_o     (move_wslot),
      .buf_we_next_o   (move_we_next),
      .buf_wslot_next_o(move_wslot_next),
      .buf_waddr_o     (move_waddr),
      .buf_wdata_o     (move_wdata),
      .buf_rdata_i     (buf_rdata),
      .spad_req_o      (spad_req_o),
      .spad_rsp_i      (spad_rsp_i),
      .complete_o      (store_complete),
      .written_o       (store_written),
      .event_first_o   (event_first),
      .event_count_o   (event_count),
      .load_grant_o    (load_grant),
      .load_limb_o     (load_limb),
      .load_second_o   (load_second),
      .err_o           (read_err),
      .err_limb_o      (read_err_limb)
  );

  assign bfly_o = lane_req_o.valid;

  // ---------------------------------------------------------------------------
  // Queue state, completion and errors
  // ---------------------------------------------------------------------------

  logic                report;
  logic [RP_CTX_W-1:0] err_ctx;

  assign err_ctx = entry_q[read_err_limb[NTT_QUEUE_W-1:0]].ctx;
  assign report  = read_err && !reported_q[read_err_limb[NTT_QUEUE_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q    <= '0;
      head_q     <= '0;
      tail_q     <= '0;
      complete_q <= '0;
      written_q  <= '0;
      released_q <= '0;
      reported_q <= '0;
      done_o     <= '0;
      err_o      <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NTT_QUEUE; entry++) begin
        if (store_complete && in_group(
                NTT_QUEUE_W'(entry), event_first[NTT_QUEUE_W-1:0], event_count
            )) begin
          complete_q[entry] <= 1'b1;
        end
        if (store_written && in_group(
                NTT_QUEUE_W'(entry), event_first[NTT_QUEUE_W-1:0], event_count
            )) begin
          written_q[entry] <= 1'b1;
        end
        if (release_limbs && in_group(
                NTT_QUEUE_W'(entry), group_first[NTT_QUEUE_W-1:0], group_count
            )) begin
          released_q[entry] <= 1'b1;
        end
      end
      if (sched_skip) begin
        complete_q[sched_skip_limb[NTT_QUEUE_W-1:0]] <= 1'b1;
      end
      if (report) begin
        reported_q[read_err_limb[NTT_QUEUE_W-1:0]] <= 1'b1;
      end
      if (accept) begin
        entry_q[tail_q[NTT_QUEUE_W-1:0]] <= '{
            ctx: uop_i.hdr.ctx,
            skip: uop_i.hdr.skip,
            inv: (uop_i.op == LOP_INTT),
            set: uop_i.set,
            prime: uop_i.prime,
            log_n: uop_i.log_n,
            src: uop_i.src_a,
            dst: uop_i.dst
        };
        complete_q[tail_q[NTT_QUEUE_W-1:0]] <= 1'b0;
        written_q[tail_q[NTT_QUEUE_W-1:0]] <= 1'b0;
        released_q[tail_q[NTT_QUEUE_W-1:0]] <= 1'b0;
        reported_q[tail_q[NTT_QUEUE_W-1:0]] <= 1'b0;
        tail_q <= tail_q + 1'b1;
      end
      if (retire) begin
        head_q <= head_q + 1'b1;
      end
      done_o.valid <= retire;
      done_o.ctx   <= entry_q[head_q[NTT_QUEUE_W-1:0]].ctx;
      err_o.valid  <= report;
      err_o.ctx    <= err_ctx;
      err_o.code   <= ERR_ECC;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  second_pass_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_grant && load_second |-> written_q[load_limb[NTT_QUEUE_W-1:0]]);
  done_once_per_uop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire |-> (head_q != tail_q) && complete_q[head_q[NTT_QUEUE_W-1:0]]);
  complete_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_complete |-> ntt_before(
      event_first, tail_q
  ) && !ntt_before(
      event_first, head_q
  ));
  tiles_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((compute_ptr_q - store_ptr_q) <= (landed_ptr_q - store_ptr_q))
    && ((landed_ptr_q - store_ptr_q) <= (load_ptr_q - store_ptr_q))
    && ((load_ptr_q - store_ptr_q) <= (write_ptr_q - store_ptr_q))
    && ((write_ptr_q - store_ptr_q) <= tptr_t'(NTT_TILES))
    && ((load_ptr_q - store_ptr_q) <= tptr_t'(2)));
  tile_ring_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_push |-> ((write_ptr_q - store_ptr_q) < tptr_t'(NTT_TILES)));
  load_before_compute :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_next |-> (compute_ptr_q != landed_ptr_q));
  follow_after_landing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_next && follow_ready |-> ((landed_ptr_q - compute_ptr_q) >= tptr_t'(2))
                                  && ((follow_ptr - store_ptr_q) < tptr_t'(2)));
  store_after_compute :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_next |-> (store_ptr_q != compute_ptr_q));
  queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tail_q - head_q) <= ntt_qptr_t'(NTT_QUEUE));
  one_error_per_uop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_o.valid |-> $past(report));
`endif

endmodule
