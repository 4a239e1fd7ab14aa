// =============================================================================
// rp_ew.sv : element-wise sequencer of one limb
// =============================================================================

module rp_ew #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type spad_req_t = logic,
    parameter type spad_rsp_t = logic,
    parameter type lane_req_t = logic,
    parameter type lane_rsp_t = logic
) (
    input  logic                 clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 uop_valid_i,
    input  rp_pkg::rp_lane_uop_t uop_i,
    output logic                 uop_ready_o,
    output rp_pkg::rp_done_t     done_o,
    output rp_pkg::rp_err_t      err_o,
    output spad_req_t            spad_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // rctx is implied by the order of reads, y is 0 here
    input  spad_rsp_t            spad_rsp_i,
    output lane_req_t            lane_req_o,
    input  lane_rsp_t            lane_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 busy_o
);

  import rp_pkg::*;

  localparam int unsigned WIDTH = CFG.word_bits;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned AW = rp_bank_aw(CFG);
  localparam int unsigned HALF = LANES * WIDTH;
  localparam int unsigned LOG_ROW_COEFS = rp_clog2(rp_row_coefs(CFG));
  localparam int unsigned LAT = RP_SPAD_LAT;

  // micro-operations in flight, operand rows read ahead, result rows
  // covering the lane latency plus write-back
  localparam int unsigned UOPS = 4;
  localparam int unsigned UOP_W = 2;
  localparam int unsigned OPERAND_ROWS = 4;
  localparam int unsigned OPERAND_W = 2;

  // COPY issues a row every two cycles, and a row stays in the result buffer
  // for about 21 cycles from lane issue to its write grant, so 8 rows held
  // COPY to 2.7 cycles per row. 16 rows keep it at the lane rate.
  localparam int unsigned RESULT_ROWS = 16;
  localparam int unsigned RESULT_W = 4;

  typedef logic [RP_ROW_W-1:0] row_t;

  typedef struct packed {
    rp_lane_op_e           op;
    logic [RP_SET_W-1:0]   set;
    logic [RP_PRIME_W-1:0] prime;
    logic [RP_CTX_W-1:0]   ctx;
    logic                  skip;
    logic                  reads_b;     // all but COPY
    logic                  reads_c;     // MAC and FMS
    row_t                  rows;
    row_t                  last_index;  // rows - 1
    row_t                  src_a;
    row_t                  src_b;
    row_t                  src_c;
    row_t                  dst;
    logic [WIDTH-1:0]      constant;
  } entry_t;

  // where a row goes once the lanes are done with it
  typedef struct packed {
    logic [UOP_W-1:0] uop;
    row_t             dst;
    logic             last;
  } row_meta_t;

  // a granted read, until its data returns
  typedef struct packed {
    logic                 valid;
    logic [OPERAND_W-1:0] entry;
    logic [1:0]           operand;
    logic                 last_operand;
    logic [UOP_W-1:0]     uop;
  } read_info_t;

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
    incoming.op         = uop_i.op;
    incoming.set        = uop_i.set;
    incoming.prime      = uop_i.prime;
    incoming.ctx        = uop_i.hdr.ctx;
    incoming.skip       = uop_i.hdr.skip;
    incoming.reads_b    = (uop_i.op != LOP_COPY);
    incoming.reads_c    = (uop_i.op == LOP_MAC) || (uop_i.op == LOP_FMS);
    incoming.rows       = row_t'(1) << (uop_i.log_n - RP_LOG_N_W'(LOG_ROW_COEFS));
    incoming.last_index = ~(row_t'('1) << (uop_i.log_n - RP_LOG_N_W'(LOG_ROW_COEFS)));
    incoming.src_a      = uop_i.src_a;
    incoming.src_b      = uop_i.src_b;
    incoming.src_c      = uop_i.src_c;
    incoming.dst        = uop_i.dst;
    incoming.constant   = uop_i.constant[WIDTH-1:0];

    // A source that an older micro-operation still writes must wait for its
    // last write, so reads of a later micro-operation see every earlier result.
    for (int unsigned slot = 0; slot < UOPS; slot++) begin
      conflict[slot] = overlaps(incoming.src_a, incoming.rows, table_q[slot].dst, table_q[slot].rows) ||
          (incoming.reads_b &&
           overlaps(incoming.src_b, incoming.rows, table_q[slot].dst, table_q[slot].rows)) ||
          (incoming.reads_c &&
           overlaps(incoming.src_c, incoming.rows, table_q[slot].dst, table_q[slot].rows));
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
  // Read issue
  // ---------------------------------------------------------------------------

  // The entry at the issue pointer is copied into a register, and the
  // pointer moves one cycle after the last read of a micro-operation. The
  // table select then never waits for the grant, at the cost of one idle
  // read slot per micro-operation.
  /* verilator lint_off UNUSEDSIGNAL */  // the lane fields are read at lane issue
  entry_t                    current_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      issue_valid;
  logic                      issue_finished_q;
  logic      [    UOP_W-1:0] issue_next;
  logic                      read_candidate;
  logic      [          1:0] operand_q;
  row_t                      row_q;
  logic                      last_operand;
  logic                      last_row;
  /* verilator lint_off UNUSEDSIGNAL */  // rows past the bank depth do not exist
  row_t                      read_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  OPERAND_W:0] operand_used_q;
  logic      [OPERAND_W-1:0] operand_alloc_q;
  logic      [OPERAND_W-1:0] issue_entry_q;
  logic                      choose_read;
  row_meta_t                 operand_meta_q   [OPERAND_ROWS];

  // A micro-operation written into the slot that becomes current waits one
  // cycle, until the copy and the addresses have been loaded from the table.
  logic                      fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= push && (tail_q == issue_next);
    end
  end

  assign issue_valid = (unissued_q != '0) && !fresh_q;
  assign issue_done = issue_valid && (current_q.skip || issue_finished_q);
  assign issue_next = issue_q + UOP_W'(issue_done);
  assign last_operand = (operand_q == (current_q.reads_c ? 2'd2 : {1'b0, current_q.reads_b}));
  assign last_row = (row_q == current_q.last_index);

  assign read_candidate = issue_valid && !current_q.skip && !issue_finished_q
      && (depends_q[issue_q] == '0)
      && ((operand_q != '0) || (operand_used_q < (OPERAND_W + 1)'(OPERAND_ROWS)));

  // Row addresses of src_a, src_b, src_c and dst for the current row step
  // along with the row, so no adder stands in the request path.
  entry_t next_entry;
  row_t   address_q  [4];

  assign next_entry = table_q[issue_next];
  assign read_row   = address_q[operand_q];

  always_ff @(posedge clk_i) begin
    current_q <= next_entry;
    if (choose_read && last_operand) begin
      for (int unsigned index = 0; index < 4; index++) begin
        address_q[index] <= address_q[index] + 1'b1;
      end
    end else if (row_q == '0 && operand_q == '0) begin
      address_q[0] <= next_entry.src_a;
      address_q[1] <= next_entry.src_b;
      address_q[2] <= next_entry.src_c;
      address_q[3] <= next_entry.dst;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_finished_q <= 1'b0;
    end else if (issue_done) begin
      issue_finished_q <= 1'b0;
    end else if (choose_read && last_operand && last_row) begin
      issue_finished_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_q       <= '0;
      row_q           <= '0;
      operand_alloc_q <= '0;
      issue_entry_q   <= '0;
    end else if (choose_read) begin
      if (last_operand) begin
        operand_q <= '0;
        row_q     <= last_row ? '0 : row_q + 1'b1;
      end else begin
        operand_q <= operand_q + 1'b1;
      end
      if (operand_q == '0) begin
        operand_alloc_q <= operand_alloc_q + 1'b1;
        issue_entry_q   <= operand_alloc_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (choose_read && operand_q == '0) begin
      operand_meta_q[operand_alloc_q] <= '{uop: issue_q, dst: address_q[3], last: last_row};
    end
  end

  // ---------------------------------------------------------------------------
  // Scratchpad request
  // ---------------------------------------------------------------------------

  logic                                  req_valid_q;
  logic                                  req_write_q;
  logic       [            RP_CTX_W-1:0] req_ctx_q;
  logic                                  req_last_q;
  read_info_t                            req_info_q;
  read_info_t                            read_info;
  logic                                  write_candidate;
  logic                                  choose_write;
  logic                                  granted;
  logic       [              RESULT_W:0] result_ready_q;
  logic       [              RESULT_W:0] result_used_q;
  logic       [            RESULT_W-1:0] result_read_q;
  logic       [            RESULT_W-1:0] write_entry_q;
  row_meta_t                             result_meta_q   [RESULT_ROWS];
  row_meta_t                             write_meta;
  logic                                  head_skip;
  logic                                  result_re;
  logic       [            RESULT_W-1:0] result_raddr;
  logic       [BANKS*RP_BANK_BITS/2-1:0] result_low;
  logic       [BANKS*RP_BANK_BITS/2-1:0] result_high;

  assign head_skip       = table_q[head_q].skip;
  assign write_candidate = (result_ready_q != '0) && (count_q != '0) && !head_skip;
  assign write_meta      = result_meta_q[result_read_q];

  assign read_info = '{
      valid: 1'b1,
      entry: (operand_q == '0) ? operand_alloc_q : issue_entry_q,
      operand: operand_q,
      last_operand: last_operand,
      uop: issue_q
  };

  rp_spad_req_reg #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .info_t    (read_info_t),
      .ENTRIES   (RESULT_ROWS)
  ) u_request (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .gnt_i            (spad_rsp_i.gnt),
      .write_candidate_i(write_candidate),
      .write_entry_i    (result_read_q),
      .write_ctx_i      (table_q[write_meta.uop].ctx),
      .write_addr_i     (AW'(write_meta.dst)),
      .write_last_i     (write_meta.last),
      .read_candidate_i (read_candidate),
      .read_ctx_i       (current_q.ctx),
      .read_addr_i      (AW'(read_row)),
      .read_info_i      (read_info),
      .wdata_i          ({result_high, result_low}),
      .granted_o        (granted),
      .choose_write_o   (choose_write),
      .choose_read_o    (choose_read),
      .valid_o          (req_valid_q),
      .write_o          (req_write_q),
      .ctx_o            (req_ctx_q),
      .last_o           (req_last_q),
      .info_o           (req_info_q),
      .write_entry_o    (write_entry_q),
      .buffer_re_o      (result_re),
      .buffer_raddr_o   (result_raddr),
      .spad_req_o       (spad_req_o)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  // Read data returns exactly LAT cycles after the grant, so a delay line
  // tells which buffer row and operand it belongs to.
  read_info_t                          read_pipe_q      [LAT];
  read_info_t                          returning;
  logic       [BANKS*RP_BANK_BITS-1:0] read_data;
  logic       [           OPERAND_W:0] operand_filled_q;
  rp_err_t                             err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < LAT; stage++) begin
        read_pipe_q[stage] <= '0;
      end
    end else begin
      read_pipe_q[0] <= (granted && !req_write_q) ? req_info_q : '0;
      for (int unsigned stage = 1; stage < LAT; stage++) begin
        read_pipe_q[stage] <= read_pipe_q[stage-1];
      end
    end
  end

  assign returning = read_pipe_q[LAT-1];
  assign read_data = spad_rsp_i.rdata;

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
      if (returning.valid && spad_rsp_i.err_double && !err_seen_q[returning.uop]) begin
        err_q.valid               <= 1'b1;
        err_q.ctx                 <= table_q[returning.uop].ctx;
        err_q.code                <= ERR_ECC;
        err_seen_q[returning.uop] <= 1'b1;
      end
    end
  end

  assign err_o = err_q;

  // ---------------------------------------------------------------------------
  // Operand rows
  // ---------------------------------------------------------------------------

  // The low half is read in the cycle a row starts and the high half in the
  // next, because a RAM read is only guaranteed for one cycle.
  logic [OPERAND_W-1:0] lane_entry_q;
  logic [OPERAND_W-1:0] lane_row_entry_q;
  logic                 lane_start;
  logic                 lane_high_read;
  logic [     HALF-1:0] operand_data     [3][2];

  for (genvar operand = 0; operand < 3; operand++) begin : g_operand
    for (genvar half = 0; half < 2; half++) begin : g_half
      rp_ram_1r1w #(
          .DEPTH(OPERAND_ROWS),
          .WIDTH(HALF)
      ) u_ram (
          .clk_i  (clk_i),
          .we_i   (returning.valid && returning.operand == 2'(operand)),
          .waddr_i(returning.entry),
          .wdata_i(read_data[half*HALF+:HALF]),
          .re_i   (half ? lane_high_read : lane_start),
          .raddr_i(half ? lane_row_entry_q : lane_entry_q),
          .rdata_o(operand_data[operand][half])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Lane issue
  // ---------------------------------------------------------------------------

  logic                         lane_valid_q;
  logic                         lane_half_q;
  logic        [  RESULT_W-1:0] lane_result_q;
  logic        [  RESULT_W-1:0] result_alloc_q;
  rp_lane_op_e                  lane_op_q;
  logic        [  RP_SET_W-1:0] lane_set_q;
  logic        [RP_PRIME_W-1:0] lane_prime_q;
  logic        [     WIDTH-1:0] lane_constant_q;
  row_meta_t                    lane_meta;

  assign lane_meta = operand_meta_q[lane_entry_q];
  assign lane_high_read = lane_valid_q && !lane_half_q;
  assign lane_start = (operand_filled_q != '0) && (result_used_q < (RESULT_W + 1)'(RESULT_ROWS))
      && !(lane_valid_q && !lane_half_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q   <= 1'b0;
      lane_half_q    <= 1'b0;
      lane_entry_q   <= '0;
      result_alloc_q <= '0;
    end else if (lane_start) begin
      lane_valid_q   <= 1'b1;
      lane_half_q    <= 1'b0;
      lane_entry_q   <= lane_entry_q + 1'b1;
      result_alloc_q <= result_alloc_q + 1'b1;
    end else if (lane_valid_q && !lane_half_q) begin
      lane_half_q <= 1'b1;
    end else begin
      lane_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_start) begin
      lane_row_entry_q              <= lane_entry_q;
      lane_result_q                 <= result_alloc_q;
      lane_op_q                     <= table_q[lane_meta.uop].op;
      lane_set_q                    <= table_q[lane_meta.uop].set;
      lane_prime_q                  <= table_q[lane_meta.uop].prime;
      lane_constant_q               <= table_q[lane_meta.uop].constant;
      result_meta_q[result_alloc_q] <= lane_meta;
    end
  end

  always_comb begin
    lane_req_o       = '0;
    lane_req_o.valid = lane_valid_q;
    lane_req_o.op    = lane_op_q;
    lane_req_o.set   = lane_set_q;
    lane_req_o.prime = lane_prime_q;
    lane_req_o.tag   = 16'({lane_result_q, lane_half_q});
    lane_req_o.a     = operand_data[0][lane_half_q];
    lane_req_o.b     = operand_data[1][lane_half_q];

    // COPY and SMUL run as ADD and FMS with a zero operand, because the
    // operand rows they do not read hold stale data
    unique case (lane_op_q)
      LOP_MAC: lane_req_o.c = operand_data[2][lane_half_q];
      LOP_FMS: begin
        lane_req_o.c = {LANES{lane_constant_q}};
        lane_req_o.d = operand_data[2][lane_half_q];
      end
      LOP_COPY: begin
        lane_req_o.op = LOP_ADD;
        lane_req_o.b  = '0;
      end
      LOP_SMUL: begin
        lane_req_o.op = LOP_FMS;
        lane_req_o.c  = {LANES{lane_constant_q}};
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Result rows
  // ---------------------------------------------------------------------------

  logic            result_we;
  logic [HALF-1:0] result_x;

  assign result_we = lane_rsp_i.valid && !lane_rsp_i.tag[15];
  assign result_x  = lane_rsp_i.x;

  rp_ram_1r1w #(
      .DEPTH(RESULT_ROWS),
      .WIDTH(HALF)
  ) u_result_low (
      .clk_i  (clk_i),
      .we_i   (result_we && !lane_rsp_i.tag[0]),
      .waddr_i(lane_rsp_i.tag[RESULT_W:1]),
      .wdata_i(result_x),
      .re_i   (result_re),
      .raddr_i(result_raddr),
      .rdata_o(result_low)
  );

  rp_ram_1r1w #(
      .DEPTH(RESULT_ROWS),
      .WIDTH(HALF)
  ) u_result_high (
      .clk_i  (clk_i),
      .we_i   (result_we && lane_rsp_i.tag[0]),
      .waddr_i(lane_rsp_i.tag[RESULT_W:1]),
      .wdata_i(result_x),
      .re_i   (result_re),
      .raddr_i(result_raddr),
      .rdata_o(result_high)
  );

  // ---------------------------------------------------------------------------
  // Buffer counters
  // ---------------------------------------------------------------------------

  logic operand_filled;
  logic result_filled;

  assign operand_filled = returning.valid && returning.last_operand;
  assign result_filled  = result_we && lane_rsp_i.tag[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_used_q   <= '0;
      operand_filled_q <= '0;
      result_used_q    <= '0;
      result_ready_q   <= '0;
      result_read_q    <= '0;
    end else begin
      operand_used_q   <= operand_used_q + (OPERAND_W + 1)'(choose_read && operand_q == '0)
                          - (OPERAND_W + 1)'(lane_start);
      operand_filled_q <= operand_filled_q + (OPERAND_W + 1)'(operand_filled) - (OPERAND_W + 1)'(lane_start);
      result_used_q    <= result_used_q + (RESULT_W + 1)'(lane_start) - (RESULT_W + 1)'(granted && req_write_q);
      result_ready_q   <= result_ready_q + (RESULT_W + 1)'(result_filled) - (RESULT_W + 1)'(choose_write);
      if (choose_write) begin
        result_read_q <= result_read_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  // A micro-operation is done when its last write is granted. A skipped one
  // is done when it reaches the head, so completions keep their order.
  logic     last_write_granted;
  logic     skip_done;
  rp_done_t done_q;

  assign last_write_granted = granted && req_write_q && req_last_q;
  assign skip_done = (count_q != '0) && head_skip && (count_q > unissued_q) && !(req_valid_q && req_write_q);
  assign retire = last_write_granted || skip_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q.valid <= retire;
      done_q.ctx   <= last_write_granted ? req_ctx_q : table_q[head_q].ctx;
    end
  end

  assign done_o = done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  read_data_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_rsp_i.rvalid == returning.valid);

  operand_rows_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (operand_used_q <= (OPERAND_W + 1)'(OPERAND_ROWS)) && (operand_filled_q <= operand_used_q));

  result_rows_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (result_used_q <= (RESULT_W + 1)'(RESULT_ROWS)) && (result_ready_q <= result_used_q));

  no_result_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lane_rsp_i.valid && !lane_rsp_i.tag[15]) |-> (result_used_q != '0));

  last_write_of_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (granted && req_write_q) |-> (result_meta_q[write_entry_q].uop == head_q));

  read_waits_for_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    choose_read |-> (depends_q[issue_q] == '0));

  busy_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |=> busy_o);

  element_wise_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> uop_i.op inside {LOP_ADD, LOP_SUB, LOP_MUL, LOP_MAC, LOP_FMS, LOP_COPY, LOP_SMUL});

  // rp_lane_ctrl replaces a looked-up constant before dispatch
  constant_resolved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !uop_i.lookup);

  lanes_see_base_ops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_req_o.valid |-> lane_req_o.op inside {LOP_ADD, LOP_SUB, LOP_MUL, LOP_MAC, LOP_FMS});

  copy_reads_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (choose_read && !current_q.reads_b) |-> (operand_q == '0));
`endif

endmodule
