// =============================================================================
// rp_csr_table_read.sv : table read requests and beat buffer
// =============================================================================

module rp_csr_table_read
  import rp_pkg::*;
#(
    parameter  int unsigned BUF_BEATS    = 64,
    localparam int unsigned WORD_BITS    = 64,
    localparam int unsigned BEAT_WORDS   = RP_AXI_DATA_W / WORD_BITS,
    localparam int unsigned WORD_SEL_W   = rp_clog2(BEAT_WORDS),
    localparam int unsigned TBL_BEATS    = RP_TBL_WORDS / BEAT_WORDS,
    localparam int unsigned BEAT_IDX_W   = rp_clog2(TBL_BEATS),
    localparam int unsigned BEAT_CNT_W   = BEAT_IDX_W + 1,
    localparam int unsigned BEAT_BYTES_W = rp_clog2(RP_AXI_DATA_W / 8)
) (
    input  logic                                   clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                   start_i,
    input  logic        [RP_ADDR_W-1:BEAT_BYTES_W] addr_i,
    input  logic        [          BEAT_CNT_W-1:0] beats_i,
    input  logic                                   running_i,
    output rp_mrd_req_t                            tbl_rd_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // beats are counted, so last is not needed
    input  rp_mrd_rsp_t                            tbl_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [          BEAT_CNT_W-1:0] received_o,
    output logic                                   word_valid_o,
    output logic        [          BEAT_IDX_W-1:0] word_beat_o,
    output logic        [          WORD_SEL_W-1:0] word_o,
    output logic        [           WORD_BITS-1:0] word_data_o,
    output logic                                   last_word_o,
    output logic                                   drained_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned BUF_IDX_W = rp_clog2(BUF_BEATS);
  localparam int unsigned BUF_CNT_W = BUF_IDX_W + 1;
  localparam int unsigned PAGE_BEATS = 4096 / (RP_AXI_DATA_W / 8);
  localparam int unsigned PAGE_IDX_W = rp_clog2(PAGE_BEATS);
  localparam int unsigned PAGE_BYTES_W = 12;
  localparam int unsigned REQ_BEATS_W = 5;

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------

  logic [BEAT_CNT_W-1:0] job_beats_q;
  logic [BEAT_IDX_W-1:0] last_beat_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_beats_q <= beats_i;
      last_beat_q <= BEAT_IDX_W'(beats_i - BEAT_CNT_W'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------

  logic [RP_ADDR_W-1:PAGE_BYTES_W] next_page;
  logic [          PAGE_IDX_W-1:0] next_beat_q;
  logic                            page_step_q;
  logic [          BEAT_CNT_W-1:0] issued_q;
  logic [          BEAT_CNT_W-1:0] received_q;
  logic [          BEAT_CNT_W-1:0] read_q;
  logic [           BUF_CNT_W-1:0] reserved_q;
  logic [           BUF_CNT_W-1:0] pending_q;
  logic [           BUF_CNT_W-1:0] buffered_q;
  logic                            req_valid_q;
  logic [RP_ADDR_W-1:BEAT_BYTES_W] req_addr_q;
  logic [         REQ_BEATS_W-1:0] req_beats_q;
  logic                            data_ready_q;

  // Requests stay inside one 4 KiB page and reserve their buffer space
  // when raised, so every returned beat has a slot.
  logic [ BEAT_CNT_W-1:0] beats_left;
  logic [   PAGE_IDX_W:0] page_left;
  logic [   PAGE_IDX_W:0] beat_sum;
  logic [REQ_BEATS_W-1:0] beats_next;
  logic [REQ_BEATS_W-1:0] plan_beats_q;
  logic                   plan_valid_q;
  logic [    BUF_CNT_W:0] reserve_sum;
  logic                   req_raise;
  logic                   req_take;

  assign beats_left = job_beats_q - issued_q;
  assign page_left  = (PAGE_IDX_W + 1)'(PAGE_BEATS) - {1'b0, next_beat_q};
  assign beat_sum   = {1'b0, next_beat_q} + (PAGE_IDX_W + 1)'(plan_beats_q);

  always_comb begin
    beats_next = REQ_BEATS_W'(RP_AXI_BURST);
    if (page_left < (PAGE_IDX_W + 1)'(RP_AXI_BURST)) begin
      beats_next = REQ_BEATS_W'(page_left);
    end
    if (beats_left < BEAT_CNT_W'(beats_next)) begin
      beats_next = REQ_BEATS_W'(beats_left);
    end
  end

  assign reserve_sum = (BUF_CNT_W + 1)'(reserved_q) + (BUF_CNT_W + 1)'(plan_beats_q);
  assign req_raise   = running_i && plan_valid_q && !req_valid_q && (plan_beats_q != '0)
                    && (reserve_sum <= (BUF_CNT_W + 1)'(BUF_BEATS));
  assign req_take = req_valid_q && tbl_rd_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_addr_q   <= '0;
      req_beats_q  <= '0;
      next_beat_q  <= '0;
      page_step_q  <= 1'b0;
      plan_beats_q <= '0;
      plan_valid_q <= 1'b0;
    end else begin
      // The size of the next request is planned a cycle ahead from settled
      // state. A raise changes that state, so the plan is redone before the
      // next raise, which req_valid_q delays by at least two cycles anyway.
      plan_beats_q <= beats_next;
      plan_valid_q <= !start_i && !req_raise;

      // A request ends at or before the end of its page, so the page number
      // only ever steps by one. The step is applied a cycle late to keep the
      // request sizing and the page increment in separate cycles, which is
      // safe because req_valid_q blocks a raise in the cycle after one.
      page_step_q  <= req_raise && beat_sum[PAGE_IDX_W];
      if (start_i) begin
        next_beat_q <= addr_i[BEAT_BYTES_W+:PAGE_IDX_W];
      end else if (req_raise) begin
        next_beat_q <= beat_sum[PAGE_IDX_W-1:0];
      end

      if (req_raise) begin
        req_valid_q <= 1'b1;
        req_addr_q  <= {next_page, next_beat_q};
        req_beats_q <= plan_beats_q;
      end else if (req_take) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  rp_csr_count #(
      .WIDTH(RP_ADDR_W - PAGE_BYTES_W)
  ) u_page (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .load_i      (start_i),
      .load_value_i(addr_i[RP_ADDR_W-1:PAGE_BYTES_W]),
      .inc_i       (page_step_q),
      .value_o     (next_page)
  );

  // data_ready rises with the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_ready_q <= 1'b0;
    end else begin
      data_ready_q <= 1'b1;
    end
  end

  always_comb begin
    tbl_rd_req_o            = '0;
    tbl_rd_req_o.valid      = req_valid_q;
    tbl_rd_req_o.addr       = {req_addr_q, BEAT_BYTES_W'(0)};
    tbl_rd_req_o.beats      = req_beats_q;
    tbl_rd_req_o.data_ready = data_ready_q;
  end

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------

  logic                     fetch_q;
  logic [ BEAT_IDX_W-1:0]   fetch_beat_q;
  logic                     hold_valid_q;
  logic [ BEAT_IDX_W-1:0]   hold_beat_q;
  logic [RP_AXI_DATA_W-1:0] hold_q;
  logic [ WORD_SEL_W-1:0]   word_q;

  logic                     beat_in;
  logic                     beat_store;
  logic                     buf_read;
  logic                     ram_read_q;
  logic [RP_AXI_DATA_W-1:0] buf_rdata;
  logic                     hold_free;

  assign beat_in    = tbl_rd_rsp_i.data_valid;
  assign beat_store = running_i && beat_in && !tbl_rd_rsp_i.err;

  // The RAM macros keep read data for one cycle only, so every beat is copied
  // into hold_q. The next beat is read two words ahead of the end of the
  // current one, which keeps the broadcast at one word per cycle.
  assign hold_free = !hold_valid_q || (word_q == WORD_SEL_W'(BEAT_WORDS - 1));
  assign buf_read  = running_i && (buffered_q != '0) && !fetch_q
                  && (!hold_valid_q || (word_q >= WORD_SEL_W'(BEAT_WORDS - 2)));
  assign last_word_o = running_i && hold_valid_q && (word_q == WORD_SEL_W'(BEAT_WORDS - 1))
                    && (hold_beat_q == last_beat_q);

  // The enable pins of the buffer macros load their nets heavily, so no
  // gate of the counter logic drives them. Every returned beat is written,
  // including error and flush beats, because its slot is reserved and never
  // read. The read enable comes from a flop that is set whenever the buffer
  // can hold a beat in the next cycle, which covers every buf_read, and
  // hold_q only takes the data after a buf_read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_read_q <= 1'b0;
    end else begin
      ram_read_q <= running_i && ((buffered_q != '0) || beat_store);
    end
  end

  rp_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(RP_AXI_DATA_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (beat_in),
      .waddr_i(received_q[BUF_IDX_W-1:0]),
      .wdata_i(tbl_rd_rsp_i.data),
      .re_i   (ram_read_q),
      .raddr_i(read_q[BUF_IDX_W-1:0]),
      .rdata_o(buf_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q   <= '0;
      received_q <= '0;
      read_q     <= '0;
      reserved_q <= '0;
      pending_q  <= '0;
      buffered_q <= '0;
    end else if (start_i) begin
      issued_q   <= '0;
      received_q <= '0;
      read_q     <= '0;
      reserved_q <= '0;
      pending_q  <= '0;
      buffered_q <= '0;
    end else begin
      if (req_raise) begin
        issued_q <= issued_q + BEAT_CNT_W'(plan_beats_q);
      end
      reserved_q <= reserved_q + (req_raise ? BUF_CNT_W'(plan_beats_q) : '0) - BUF_CNT_W'(buf_read);
      pending_q <= pending_q + (req_raise ? BUF_CNT_W'(plan_beats_q) : '0) - BUF_CNT_W'(beat_in);
      buffered_q <= buffered_q + BUF_CNT_W'(beat_store) - BUF_CNT_W'(buf_read);
      if (beat_in) begin
        received_q <= received_q + BEAT_CNT_W'(1);
      end
      if (buf_read) begin
        read_q <= read_q + BEAT_CNT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat hold register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q      <= 1'b0;
      fetch_beat_q <= '0;
      hold_valid_q <= 1'b0;
      hold_beat_q  <= '0;
      word_q       <= '0;
    end else if (!running_i) begin
      fetch_q      <= 1'b0;
      hold_valid_q <= 1'b0;
      word_q       <= '0;
    end else begin
      fetch_q <= buf_read;
      if (buf_read) begin
        fetch_beat_q <= read_q[BEAT_IDX_W-1:0];
      end

      if (fetch_q) begin
        hold_valid_q <= 1'b1;
        hold_beat_q  <= fetch_beat_q;
      end else if (hold_free) begin
        hold_valid_q <= 1'b0;
      end

      if (hold_valid_q) begin
        word_q <= word_q + WORD_SEL_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_q) begin
      hold_q <= buf_rdata;
    end
  end

  assign received_o   = received_q;
  assign word_valid_o = hold_valid_q;
  assign word_beat_o  = hold_beat_q;
  assign word_o       = word_q;
  assign word_data_o  = hold_q[word_q*WORD_BITS+:WORD_BITS];
  assign drained_o    = !req_valid_q && (pending_q == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if ((BUF_BEATS & (BUF_BEATS - 1)) != 0 || BUF_BEATS < RP_AXI_BURST || BUF_BEATS > TBL_BEATS)
  begin : g_buf_check
    $error("rp_csr_table_read: BUF_BEATS must be a power of two from 16 to the table beats");
  end

  req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_rd_req_o.valid && !tbl_rd_rsp_i.ready |=> tbl_rd_req_o.valid
                                                && $stable(
      tbl_rd_req_o.addr
  ) && $stable(
      tbl_rd_req_o.beats
  ));

  req_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_rd_req_o.valid |-> tbl_rd_req_o.beats != '0
                        && 32'(tbl_rd_req_o.beats) <= RP_AXI_BURST
                        && 32'(tbl_rd_req_o.addr[11:BEAT_BYTES_W])
                           + 32'(tbl_rd_req_o.beats) <= PAGE_BEATS);

  beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_rd_rsp_i.data_valid |-> pending_q != '0);

  space_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(reserved_q) <= BUF_BEATS && buffered_q <= reserved_q);

  data_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_rd_rsp_i.data_valid |-> tbl_rd_req_o.data_ready);

  page_step_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_step_q |-> !req_raise);

  ram_read_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_read |-> ram_read_q);

  hold_loads_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_q |-> hold_free);
`endif

endmodule
