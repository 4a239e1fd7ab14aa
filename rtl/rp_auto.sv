// =============================================================================
// rp_auto.sv : automorphism permutation of evaluation-domain limbs
// =============================================================================

module rp_auto
  import rp_pkg::*;
#(
    parameter rp_cfg_t CFG        = RP_CFG_W64_FULL,
    parameter type     spad_req_t = logic,
    parameter type     spad_rsp_t = logic
) (
    input  logic         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         uop_valid_i,
    input  rp_auto_uop_t uop_i,
    output logic         uop_ready_o,
    output rp_done_t     done_o,
    output rp_err_t      err_o,
    output spad_req_t    spad_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // rctx is implied by the order of reads
    input  spad_rsp_t    spad_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         busy_o
);

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned AW = rp_bank_aw(CFG);
  localparam int unsigned LAT = RP_SPAD_LAT;
  localparam int unsigned DATA_W = BANKS * RP_BANK_BITS;
  localparam int unsigned LOG_C = rp_clog2(rp_row_coefs(CFG));
  localparam int unsigned LOG_B = rp_log_banks(CFG);
  localparam int unsigned COEFS = 1 << LOG_C;
  localparam int unsigned CTL_W = COEFS - 1;
  localparam int unsigned MULTS = COEFS / 2;
  localparam int unsigned LOG_N_MAX = CFG.log_n_max;
  localparam int unsigned K_W = LOG_N_MAX + 1;

  // rows of a limb at the largest N, as bits of a row index
  localparam int unsigned INDEX_W = LOG_N_MAX - LOG_C;
  localparam int unsigned ROWS_MAX = 1 << INDEX_W;

  // A row stays in the buffer for about 8 cycles from its read grant to its
  // write grant, and a row is read every other cycle, so 8 rows leave room
  // for grant stalls.
  localparam int unsigned UOPS = 4;
  localparam int unsigned UOP_W = 2;
  localparam int unsigned BUF_ROWS = 8;
  localparam int unsigned BUF_W = 3;

  typedef logic [RP_ROW_W-1:0] row_t;
  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic [RP_CTX_W-1:0]   ctx;
    logic                  skip;
    logic [RP_LOG_N_W-1:0] log_n;
    logic [K_W-1:0]        k;
    row_t                  rows;
    row_t                  src_row;
    row_t                  dst_row;
  } entry_t;

  // a row on its way from the read grant to the buffer
  typedef struct packed {
    logic [CTL_W-1:0] ctl;
    logic [AW-1:0]    dst_addr;
    logic             last;
    logic [UOP_W-1:0] uop;
  } row_info_t;

  // a row in the buffer
  typedef struct packed {
    logic [AW-1:0]    dst_addr;
    logic             last;
    logic [UOP_W-1:0] uop;
  } row_meta_t;

  // ---------------------------------------------------------------------------
  // Micro-operation table
  // ---------------------------------------------------------------------------

  entry_t             table_q          [UOPS];
  logic   [ UOPS-1:0] depends_q        [UOPS];
  logic   [ UOPS-1:0] err_seen_q;
  logic   [UOP_W-1:0] head_q;
  logic   [UOP_W-1:0] tail_q;
  logic   [UOP_W-1:0] issue_q;
  logic   [  UOP_W:0] count_q;
  logic   [  UOP_W:0] unissued_q;
  logic               push;
  logic               retire;
  logic               issue_done;
  entry_t             incoming;
  logic   [ UOPS-1:0] conflict;

  assign busy_o = (count_q != '0);

  function automatic logic overlaps(row_t first, row_t first_rows, row_t second, row_t second_rows);
    return ({1'b0, first} < {1'b0, second} + {1'b0, second_rows})
        && ({1'b0, second} < {1'b0, first} + {1'b0, first_rows});
  endfunction

  always_comb begin
    incoming.ctx     = uop_i.hdr.ctx;
    incoming.skip    = uop_i.hdr.skip;
    incoming.log_n   = uop_i.log_n;
    incoming.k       = K_W'(uop_i.k);
    incoming.rows    = row_t'(1) << (uop_i.log_n - RP_LOG_N_W'(LOG_C));
    incoming.src_row = uop_i.src_row;
    incoming.dst_row = uop_i.dst_row;

    // A source that an older micro-operation still writes waits for its last
    // write, so a limb permuted twice in a row reads the first result.
    for (int unsigned slot = 0; slot < UOPS; slot++) begin
      conflict[slot] = overlaps(incoming.src_row, incoming.rows, table_q[slot].dst_row, table_q[slot].rows);
    end
  end

  rp_uop_table #(
      .UOPS   (UOPS),
      .entry_t(entry_t)
  ) u_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (uop_valid_i),
      .entry_i     (incoming),
      .conflict_i  (conflict),
      .ready_o     (uop_ready_o),
      .push_o      (push),
      .retire_i    (retire),
      .issue_done_i(issue_done),
      .table_o     (table_q),
      .depends_o   (depends_q),
      .head_o      (head_q),
      .tail_o      (tail_q),
      .issue_o     (issue_q),
      .count_o     (count_q),
      .unissued_o  (unissued_q)
  );

  // ---------------------------------------------------------------------------
  // Row sequencer
  // ---------------------------------------------------------------------------
  // Step i of a limb writes destination row brv(i) from source row
  // brv(w mod R), with w = (k - 1) / 2 + i k mod N, so w only needs an add
  // per row. The bits of w above the row index are the carry of the in-row
  // permutation. brv over the row bits of the limb is taken over INDEX_W
  // bits and shifted down.

  entry_t                             next_entry;
  logic                               seq_active_q;
  logic                               seq_start;
  logic                               seq_emit;
  logic                               row_valid_q;
  logic                               choose_read;
  logic   [     UOP_W-1:0]            seq_uop_q;
  logic   [  RP_CTX_W-1:0]            seq_ctx_q;
  index_t                             seq_step_q;
  index_t                             seq_last_q;
  logic   [ LOG_N_MAX-1:0]            seq_w_q;
  logic   [ LOG_N_MAX-1:0]            seq_k_q;
  logic   [RP_LOG_N_W-1:0]            seq_row_bits_q;
  logic   [RP_LOG_N_W-1:0]            seq_rev_shift_q;
  logic   [RP_LOG_N_W-1:0]            seq_mask_shift_q;
  row_t                               seq_src_row_q;
  row_t                               seq_dst_row_q;
  logic   [     MULTS-1:0][LOG_C-1:0] multiples_q;
  logic   [RP_LOG_N_W-1:0]            next_half;

  assign next_entry = table_q[issue_q];
  assign next_half  = (next_entry.log_n + 1'b1) >> 1;

  assign seq_start  = (unissued_q != '0) && !seq_active_q && !next_entry.skip
                      && (depends_q[issue_q] == '0);
  assign issue_done = (unissued_q != '0) && !seq_active_q
                      && (next_entry.skip || (depends_q[issue_q] == '0));

  always_ff @(posedge clk_i) begin
    if (seq_start) begin
      seq_uop_q        <= issue_q;
      seq_ctx_q        <= next_entry.ctx;
      seq_step_q       <= '0;
      seq_last_q       <= index_t'(next_entry.rows - 1'b1);
      seq_w_q          <= LOG_N_MAX'(next_entry.k >> 1);
      seq_k_q          <= LOG_N_MAX'(next_entry.k);
      seq_row_bits_q   <= next_entry.log_n - RP_LOG_N_W'(LOG_C);
      seq_rev_shift_q  <= RP_LOG_N_W'(LOG_N_MAX) - next_entry.log_n;
      seq_mask_shift_q <= (next_half > RP_LOG_N_W'(LOG_C)) ? next_half - RP_LOG_N_W'(LOG_C) : '0;
      seq_src_row_q    <= next_entry.src_row;
      seq_dst_row_q    <= next_entry.dst_row;
      for (int unsigned low = 0; low < MULTS; low++) begin
        multiples_q[low] <= LOG_C'(next_entry.k[LOG_C-1:0] * LOG_C'(low));
      end
    end else if (seq_emit) begin
      seq_step_q <= seq_step_q + 1'b1;
      seq_w_q    <= seq_w_q + seq_k_q;
    end
  end

  // one row of the current limb
  logic               seq_last;
  index_t             step_rev;
  index_t             w_rev;
  index_t             dst_index;
  index_t             src_index;
  logic   [LOG_C-1:0] carry;
  logic   [LOG_B-1:0] dst_mask;
  logic   [LOG_B-1:0] src_mask;
  logic   [CTL_W-1:0] ctl;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < INDEX_W; bit_index++) begin
      step_rev[bit_index] = seq_step_q[INDEX_W-1-bit_index];
      w_rev[bit_index]    = seq_w_q[INDEX_W-1-bit_index];
    end
  end

  assign seq_last  = (seq_step_q == seq_last_q);
  assign dst_index = step_rev >> seq_rev_shift_q;
  assign src_index = w_rev >> seq_rev_shift_q;
  assign carry     = LOG_C'(seq_w_q >> seq_row_bits_q);
  assign dst_mask  = LOG_B'(dst_index >> seq_mask_shift_q);
  assign src_mask  = LOG_B'(src_index >> seq_mask_shift_q);

  rp_auto_ctl #(
      .CFG(CFG)
  ) u_ctl (
      .multiples_i(multiples_q),
      .carry_i    (carry),
      .dst_mask_i (dst_mask),
      .src_mask_i (src_mask),
      .ctl_o      (ctl)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_active_q <= 1'b0;
    end else if (seq_start) begin
      seq_active_q <= 1'b1;
    end else if (seq_emit && seq_last) begin
      seq_active_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Row register
  // ---------------------------------------------------------------------------

  logic      [      AW-1:0] row_src_addr_q;
  logic      [RP_CTX_W-1:0] row_ctx_q;
  row_info_t                row_info_q;

  assign seq_emit = seq_active_q && (!row_valid_q || choose_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else if (seq_emit) begin
      row_valid_q <= 1'b1;
    end else if (choose_read) begin
      row_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_emit) begin
      row_src_addr_q      <= AW'(seq_src_row_q + row_t'(src_index));
      row_ctx_q           <= seq_ctx_q;
      row_info_q.ctl      <= ctl;
      row_info_q.dst_addr <= AW'(seq_dst_row_q + row_t'(dst_index));
      row_info_q.last     <= seq_last;
      row_info_q.uop      <= seq_uop_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Scratchpad request
  // ---------------------------------------------------------------------------

  logic                     req_valid_q;
  logic                     req_write_q;
  logic                     req_last_q;
  row_info_t                req_info_q;
  logic                     granted;
  logic                     write_candidate;
  logic                     choose_write;
  logic                     head_skip;
  logic                     next_head_skip;
  logic                     last_write_granted;
  logic      [     BUF_W:0] used_q;
  logic      [     BUF_W:0] ready_q;
  logic      [   BUF_W-1:0] read_q;
  logic      [   BUF_W-1:0] write_entry_q;
  row_meta_t                buf_meta_q         [BUF_ROWS];
  row_meta_t                write_meta;
  logic      [  DATA_W-1:0] buf_rdata;

  assign head_skip       = (count_q != '0) && table_q[head_q].skip;
  assign next_head_skip  = (count_q > (UOP_W + 1)'(1)) && table_q[UOP_W'(head_q+1'b1)].skip;

  // A skipped micro-operation that becomes the head as the last write of the
  // one before is granted holds back the next write, which belongs to a later
  // micro-operation and must follow the skipped one's completion.
  assign write_candidate = (ready_q != '0) && !head_skip && !(last_write_granted && next_head_skip);
  assign write_meta      = buf_meta_q[read_q];

  rp_spad_req_reg #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .info_t    (row_info_t),
      .ENTRIES   (BUF_ROWS)
  ) u_request (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .gnt_i            (spad_rsp_i.gnt),
      .write_candidate_i(write_candidate),
      .write_entry_i    (read_q),
      .write_ctx_i      (table_q[write_meta.uop].ctx),
      .write_addr_i     (write_meta.dst_addr),
      .write_last_i     (write_meta.last),
      .read_candidate_i (row_valid_q && (used_q < (BUF_W + 1)'(BUF_ROWS))),
      .read_ctx_i       (row_ctx_q),
      .read_addr_i      (row_src_addr_q),
      .read_info_i      (row_info_q),
      .wdata_i          (buf_rdata),
      .granted_o        (granted),
      .choose_write_o   (choose_write),
      .choose_read_o    (choose_read),
      .valid_o          (req_valid_q),
      .write_o          (req_write_q),
      /* verilator lint_off PINCONNECTEMPTY */  // completion takes the context from the table
      .ctx_o            (),
      /* verilator lint_on PINCONNECTEMPTY */
      .last_o           (req_last_q),
      .info_o           (req_info_q),
      .write_entry_o    (write_entry_q),
      /* verilator lint_off PINCONNECTEMPTY */  // each buffer slice forms its own read
      .buffer_re_o      (),
      .buffer_raddr_o   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .spad_req_o       (spad_req_o)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  // Read data returns exactly LAT cycles after the grant, in grant order.
  logic      [LAT-1:0] pipe_valid_q;
  row_info_t           pipe_info_q  [LAT];
  rp_err_t             err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[LAT-2:0], granted && !req_write_q};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_info_q[0] <= req_info_q;
    for (int unsigned stage = 1; stage < LAT; stage++) begin
      pipe_info_q[stage] <= pipe_info_q[stage-1];
    end
  end

  // one error per micro-operation, at its first uncorrectable read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= '0;
      err_seen_q <= '0;
    end else begin
      err_q <= '0;
      if (push) begin
        err_seen_q[tail_q] <= 1'b0;
      end
      if (pipe_valid_q[LAT-1] && spad_rsp_i.err_double && !err_seen_q[pipe_info_q[LAT-1].uop]) begin
        err_q.valid                        <= 1'b1;
        err_q.ctx                          <= table_q[pipe_info_q[LAT-1].uop].ctx;
        err_q.code                         <= ERR_ECC;
        err_seen_q[pipe_info_q[LAT-1].uop] <= 1'b1;
      end
    end
  end

  assign err_o = err_q;

  // ---------------------------------------------------------------------------
  // Permutation
  // ---------------------------------------------------------------------------

  logic                   net_valid_q;
  logic      [DATA_W-1:0] net_data_q;
  row_info_t              net_info_q;
  logic      [DATA_W-1:0] net_out;
  logic      [ BUF_W-1:0] fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      net_valid_q <= 1'b0;
    end else begin
      net_valid_q <= pipe_valid_q[LAT-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_valid_q[LAT-1]) begin
      net_data_q <= spad_rsp_i.rdata;
      net_info_q <= pipe_info_q[LAT-1];
    end
  end

  rp_auto_net #(
      .CFG(CFG)
  ) u_net (
      .data_i(net_data_q),
      .ctl_i (net_info_q.ctl),
      .data_o(net_out)
  );

  // ---------------------------------------------------------------------------
  // Row buffer
  // ---------------------------------------------------------------------------

  localparam int unsigned SLICE_BANKS = (BANKS < 8) ? BANKS : 8;
  localparam int unsigned BUF_SLICES = BANKS / SLICE_BANKS;
  localparam int unsigned SLICE_W = SLICE_BANKS * RP_BANK_BITS;

  if (BANKS % SLICE_BANKS != 0) begin : g_slice_check
    $error("rp_auto: the banks do not divide into buffer slices");
  end

  // The buffer is cut into slices of up to eight banks, each written from its
  // own copy of the fill count and write strobe, so that no register drives the
  // write pins of every macro. The copies are kept apart, because synthesis
  // would otherwise join equal registers.
  //
  // Each slice also keeps its own copy of the read pointer, of the entry of the
  // pending write and of whether a write is pending, so the grant selects
  // between two registered addresses in every slice. The read enable is
  // registered a cycle ahead from a superset of the cycles that need a read
  // (rows ready or arriving, or a write pending). A read that is not needed
  // returns a row that no request takes.
  for (genvar slice = 0; slice < BUF_SLICES; slice++) begin : g_slice
    (* keep *) logic [BUF_W-1:0] fill_copy_q;
    (* keep *) logic             write_copy_q;
    (* keep *) logic [BUF_W-1:0] next_copy_q;
    (* keep *) logic [BUF_W-1:0] held_copy_q;
    (* keep *) logic             hold_copy_q;
    (* keep *) logic             read_copy_q;
    logic            [BUF_W-1:0] raddr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_copy_q  <= '0;
        write_copy_q <= 1'b0;
        next_copy_q  <= '0;
        hold_copy_q  <= 1'b0;
        read_copy_q  <= 1'b0;
      end else begin
        write_copy_q <= pipe_valid_q[LAT-1];
        if (write_copy_q) begin
          fill_copy_q <= fill_copy_q + 1'b1;
        end
        if (choose_write) begin
          next_copy_q <= next_copy_q + 1'b1;
        end
        hold_copy_q <= choose_write || (hold_copy_q && !spad_rsp_i.gnt);
        read_copy_q <= (ready_q != '0) || net_valid_q || (req_valid_q && req_write_q);
      end
    end

    always_ff @(posedge clk_i) begin
      if (choose_write) begin
        held_copy_q <= next_copy_q;
      end
    end

    assign raddr = (hold_copy_q && !spad_rsp_i.gnt) ? held_copy_q : next_copy_q;

    rp_ram_1r1w #(
        .DEPTH(BUF_ROWS),
        .WIDTH(SLICE_W)
    ) u_buffer (
        .clk_i  (clk_i),
        .we_i   (write_copy_q),
        .waddr_i(fill_copy_q),
        .wdata_i(net_out[slice*SLICE_W+:SLICE_W]),
        .re_i   (read_copy_q),
        .raddr_i(raddr),
        .rdata_o(buf_rdata[slice*SLICE_W+:SLICE_W])
    );
  end

  always_ff @(posedge clk_i) begin
    if (net_valid_q) begin
      buf_meta_q[fill_q] <= '{
          dst_addr: net_info_q.dst_addr,
          last: net_info_q.last,
          uop: net_info_q.uop
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q  <= '0;
      read_q  <= '0;
      used_q  <= '0;
      ready_q <= '0;
    end else begin
      if (net_valid_q) begin
        fill_q <= fill_q + 1'b1;
      end
      if (choose_write) begin
        read_q <= read_q + 1'b1;
      end
      used_q  <= used_q + (BUF_W + 1)'(choose_read) - (BUF_W + 1)'(granted && req_write_q);
      ready_q <= ready_q + (BUF_W + 1)'(net_valid_q) - (BUF_W + 1)'(choose_write);
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  // A micro-operation is done when its last write is granted. A skipped one
  // is done once it is at the head and the sequencer has passed it, so
  // completions keep their order.
  logic     skip_done;
  rp_done_t done_q;

  assign last_write_granted = granted && req_write_q && req_last_q;
  assign skip_done = head_skip && (count_q > unissued_q) && !(req_valid_q && req_write_q);
  assign retire = last_write_granted || skip_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q.valid <= retire;
      done_q.ctx   <= table_q[head_q].ctx;
    end
  end

  assign done_o = done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  read_data_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_rsp_i.rvalid == pipe_valid_q[LAT-1]);

  for (genvar slice = 0; slice < BUF_SLICES; slice++) begin : g_copy_check
    slice_copies_equal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (g_slice[slice].fill_copy_q == fill_q) && (g_slice[slice].write_copy_q == net_valid_q)
      && (g_slice[slice].next_copy_q == read_q)
      && (g_slice[slice].hold_copy_q == (req_valid_q && req_write_q)));

    // every read that a write request takes is enabled and at its entry
    slice_read_when_needed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (choose_write || (req_valid_q && req_write_q && !spad_rsp_i.gnt))
      |-> (g_slice[slice].read_copy_q && (g_slice[slice].raddr == (choose_write ? read_q : write_entry_q))));
  end

  buffer_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (used_q <= (BUF_W + 1)'(BUF_ROWS)) && (ready_q <= used_q));

  write_of_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (granted && req_write_q) |-> (buf_meta_q[write_entry_q].uop == head_q));

  read_waits_for_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_start |-> (depends_q[issue_q] == '0));

  busy_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |=> busy_o);

  uop_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push && !uop_i.hdr.skip) |-> (uop_i.k[0] && ((32'(uop_i.k) >> (uop_i.log_n + 1'b1)) == 0)
    && (uop_i.log_n >= RP_LOG_N_W'(RP_LOG_N_MIN)) && (uop_i.log_n <= RP_LOG_N_W'(LOG_N_MAX))));

  // a limb is not permuted onto itself
  uop_not_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (push && !uop_i.hdr.skip) |-> !overlaps(
      incoming.src_row, incoming.rows, incoming.dst_row, incoming.rows
  ));

  // every source index is below N, so its row is inside the limb
  source_in_limb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_emit |-> ((32'(src_index) < 32'(table_q[seq_uop_q].rows))
    && (32'(dst_index) < 32'(table_q[seq_uop_q].rows))));

  // every destination row of a limb is written exactly once
  logic   [      AW-1:0] req_addr_q;
  logic   [ROWS_MAX-1:0] written_q;
  index_t                written_index;
  logic   [ROWS_MAX-1:0] written_all;

  assign req_addr_q    = spad_req_o.addr[0];
  assign written_index = index_t'(req_addr_q - AW'(table_q[head_q].dst_row));
  assign written_all   = ~(ROWS_MAX'('1) << table_q[head_q].rows);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (granted && req_write_q) begin
      if (req_last_q) begin
        written_q <= '0;
      end else begin
        written_q[written_index] <= 1'b1;
      end
    end
  end

  dst_row_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (granted && req_write_q) |-> (!written_q[written_index]
    && (32'(req_addr_q - AW'(table_q[head_q].dst_row)) < 32'(table_q[head_q].rows))));

  dst_rows_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_write_granted |-> ((written_q | (ROWS_MAX'(1) << written_index)) == written_all));
`endif

endmodule
