// =============================================================================
// rp_ntt_move.sv : tile loads and stores over the scratchpad port
// =============================================================================

module rp_ntt_move #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type spad_req_t = logic,
    parameter type spad_rsp_t = logic,
    localparam int unsigned HALF_W = CFG.lanes * CFG.word_bits,
    localparam int unsigned ADDR_W = rp_ntt_pkg::NTT_LOG_TILE
) (
    input logic clk_i,
    input logic rst_ni,
    // tiles
    input rp_ntt_pkg::ntt_tile_t load_tile_i,
    input logic load_slot_i,
    input logic load_avail_i,
    output logic load_next_o,
    output logic load_landed_o,
    input rp_ntt_pkg::ntt_tile_t store_tile_i,
    input logic store_slot_i,
    input logic store_avail_i,
    output logic store_next_o,
    input rp_ntt_pkg::ntt_entry_t [rp_ntt_pkg::NTT_QUEUE-1:0] entry_i,
    // local buffers
    output logic buf_re_o,
    output logic buf_rslot_o,
    output logic buf_rslot_load_o,
    output logic buf_rslot_next_o,
    output logic [ADDR_W-1:0] buf_raddr_o,
    output logic buf_we_o,
    output logic buf_wslot_o,
    output logic buf_we_next_o,
    output logic buf_wslot_next_o,
    output logic [ADDR_W-1:0] buf_waddr_o,
    output logic [1:0][HALF_W-1:0] buf_wdata_o,
    input logic [1:0][1:0][HALF_W-1:0] buf_rdata_i,
    // scratchpad
    output spad_req_t spad_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // read responses are matched by their fixed latency
    input spad_rsp_t spad_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // events
    output logic complete_o,
    output logic written_o,
    output rp_ntt_pkg::ntt_qptr_t event_first_o,
    output logic [3:0] event_count_o,
    output logic load_grant_o,
    output rp_ntt_pkg::ntt_qptr_t load_limb_o,
    output logic load_second_o,
    output logic err_o,
    output rp_ntt_pkg::ntt_qptr_t err_limb_o
);

  import rp_pkg::*;
  import rp_ntt_pkg::*;

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned LOG_B = $clog2(CFG.banks);
  localparam int unsigned AW = rp_bank_aw(CFG);
  localparam int unsigned LOG_E = $clog2(RP_BANK_BITS / CFG.word_bits);
  localparam int unsigned LOG_RC = $clog2(2 * CFG.lanes);
  localparam int unsigned ROW_BITS = BANKS * RP_BANK_BITS;

  typedef logic [BANKS-1:0][RP_BANK_BITS-1:0] row_t;

  // words of a row permuted by an xor of the bank index, one stage per bit
  function automatic row_t xor_permute(row_t words, logic [LOG_B-1:0] mask);
    row_t level;
    for (int unsigned bit_index = 0; bit_index < LOG_B; bit_index++) begin
      level = words;
      if (mask[bit_index]) begin
        for (int unsigned word = 0; word < BANKS; word++) begin
          words[word] = level[word^(1<<bit_index)];
        end
      end
    end
    return words;
  endfunction

  // ---------------------------------------------------------------------------
  // Tile being moved
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MOVE_IDLE,
    MOVE_LOAD,
    MOVE_STORE
  } move_state_e;

  move_state_e            state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // addressing uses part of the tile and shape
  ntt_tile_t              tile_q;
  ntt_shape_t             shape_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   slot_q;
  logic        [ADDR_W:0] access_q;
  logic        [ADDR_W:0] accesses;
  logic                   gen_ready;
  logic                   gen_fire;
  logic                   gen_last;

  assign accesses = (ADDR_W + 1)'(tile_q.count) << shape_q.log_tile_rows;
  assign gen_last = (access_q == accesses - 1'b1);
  assign gen_fire = (state_q != MOVE_IDLE) && gen_ready;

  assign load_next_o = gen_fire && gen_last && (state_q == MOVE_LOAD);
  assign store_next_o = gen_fire && gen_last && (state_q == MOVE_STORE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= MOVE_IDLE;
      access_q <= '0;
    end else begin
      unique case (state_q)
        MOVE_IDLE: begin
          access_q <= '0;
          if (load_avail_i) begin
            state_q <= MOVE_LOAD;
          end else if (store_avail_i) begin
            state_q <= MOVE_STORE;
          end
        end
        default: begin
          if (gen_fire) begin
            access_q <= access_q + 1'b1;
            if (gen_last) begin
              state_q <= MOVE_IDLE;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == MOVE_IDLE) begin
      tile_q <= load_avail_i ? load_tile_i : store_tile_i;
      slot_q <= load_avail_i ? load_slot_i : store_slot_i;
      shape_q <= ntt_shape(
          load_avail_i ? load_tile_i.log_n : store_tile_i.log_n, 5'(LOG_RC), 5'(LOG_E)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Access of the current index
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                      write;
    logic                      tile_end;
    logic                      slot;
    logic [ADDR_W-1:0] access;
    logic [LOG_B-1:0]          mask;
    ntt_qptr_t                 limb;
    logic [RP_CTX_W-1:0]       ctx;
    logic                      second;
    logic                      last;
    logic                      last_first;
    ntt_qptr_t                 first;
    logic [3:0]                count;
  } access_t;

  access_t                        gen_access;
  logic       [BANKS-1:0][AW-1:0] gen_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // rows and context only
  ntt_entry_t                     gen_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [        15:0] in_limb;
    logic [RP_ROW_W-1:0] base;
    logic [        15:0] row_block;
    logic [        15:0] column;
    logic [   LOG_B-1:0] xor_mask;
    logic [        15:0] row_mask;
    logic [         4:0] log_w_rows;

    gen_access = '0;
    row_block = '0;
    column = '0;
    row_mask = '0;
    gen_access.write = (state_q == MOVE_STORE);
    gen_access.tile_end = gen_last;
    gen_access.slot = slot_q;
    gen_access.access = access_q[ADDR_W-1:0];
    gen_access.limb = tile_q.first + ntt_qptr_t'(access_q >> shape_q.log_tile_rows);
    gen_access.second = tile_q.second;
    gen_access.last = tile_q.last;
    gen_access.last_first = tile_q.last_first;
    gen_access.first = tile_q.first;
    gen_access.count = tile_q.count;
    gen_entry = entry_i[gen_access.limb[NTT_QUEUE_W-1:0]];
    gen_access.ctx = gen_entry.ctx;

    in_limb    = (16'(access_q) & ((16'd1 << shape_q.log_tile_rows) - 16'd1))
               + (16'(tile_q.index) << shape_q.log_tile_rows);
    base = (gen_access.write || tile_q.second) ? gen_entry.dst : gen_entry.src;
    log_w_rows = shape_q.log_w2 - 5'(LOG_B);

    if (tile_q.row_pass) begin
      // one scratchpad row of the limb
      xor_mask = LOG_B'((in_limb << LOG_B) >> shape_q.log_w2);
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        gen_addr[bank] = AW'(base + in_limb);
      end
    end else begin
      // B words of one word column, or all N1 rows of several word columns
      if (shape_q.log_n1 >= 5'(LOG_B)) begin
        row_block = (in_limb & ((16'd1 << (shape_q.log_n1 - 5'(LOG_B))) - 16'd1)) << LOG_B;
        column    = in_limb >> (shape_q.log_n1 - 5'(LOG_B));
        xor_mask  = LOG_B'(column);
        column    = column >> LOG_B;
        row_mask  = 16'(BANKS - 1);
      end else begin
        row_block = '0;
        xor_mask  = LOG_B'(in_limb & ((16'd1 << shape_q.log_n1) - 16'd1));
        column    = in_limb >> shape_q.log_n1;
        row_mask  = (16'd1 << shape_q.log_n1) - 16'd1;
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        gen_addr[bank] = AW'(base + (((row_block | ((16'(bank) ^ 16'(xor_mask)) & row_mask))
                                      << log_w_rows) | column));
      end
    end
    gen_access.mask = xor_mask;
  end

  // ---------------------------------------------------------------------------
  // Request queue, two deep
  // ---------------------------------------------------------------------------
  // The read of a stored half-row pair happens in the cycle the access is
  // generated; its data joins the queue one cycle later.

  typedef struct packed {
    access_t access;
    logic [BANKS-1:0][AW-1:0] addr;
    row_t                     data;
  } queue_t;

  logic                        stage_valid_q;
  access_t                     stage_access_q;
  logic    [BANKS-1:0][AW-1:0] stage_addr_q;
  row_t                        stage_data;
  queue_t  [      1:0]         queue_q;
  logic                        queue_head_q;
  logic    [      1:0]         queue_count_q;
  logic                        push;
  logic                        pop;
  queue_t                      head;

  assign buf_re_o    = gen_fire && (state_q == MOVE_STORE);
  assign buf_rslot_o = slot_q;
  assign buf_rslot_load_o = (state_q == MOVE_IDLE);
  assign buf_rslot_next_o = load_avail_i ? load_slot_i : store_slot_i;
  assign buf_raddr_o = access_q[ADDR_W-1:0];

  always_comb begin
    logic [2*CFG.lanes-1:0][CFG.word_bits-1:0] window;
    logic                                      parity;
    parity = ^stage_access_q.access;
    window = {buf_rdata_i[stage_access_q.slot][!parity], buf_rdata_i[stage_access_q.slot][parity]};
    stage_data = xor_permute(row_t'(window), stage_access_q.mask);
  end

  assign head      = queue_q[queue_head_q];
  assign pop       = (queue_count_q != '0) && spad_rsp_i.gnt;
  assign push      = stage_valid_q;
  assign gen_ready = (32'(queue_count_q) - 32'(pop) + 32'(stage_valid_q) + 1) <= 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      queue_head_q  <= 1'b0;
      queue_count_q <= '0;
    end else begin
      stage_valid_q <= gen_fire;
      if (pop) begin
        queue_head_q <= !queue_head_q;
      end
      queue_count_q <= queue_count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_fire) begin
      stage_access_q <= gen_access;
      stage_addr_q   <= gen_addr;
    end
    if (push) begin
      queue_q[queue_head_q^queue_count_q[0]] <= '{
          access : stage_access_q,
          addr: stage_addr_q,
          data: stage_data
      };
    end
  end

  always_comb begin
    spad_req_o       = '0;
    spad_req_o.valid = (queue_count_q != '0);
    spad_req_o.write = head.access.write;
    spad_req_o.ctx   = head.access.ctx;
    spad_req_o.addr  = head.addr;
    spad_req_o.wdata = head.data;
  end

  // ---------------------------------------------------------------------------
  // Granted stores: completion events
  // ---------------------------------------------------------------------------

  assign complete_o    = pop && head.access.write && head.access.tile_end && head.access.last;
  assign written_o     = pop && head.access.write && head.access.tile_end && head.access.last_first;
  assign event_first_o = head.access.first;
  assign event_count_o = head.access.count;
  assign load_grant_o  = pop && !head.access.write;
  assign load_limb_o   = head.access.limb;
  assign load_second_o = head.access.second;

  // ---------------------------------------------------------------------------
  // Read responses into the buffer
  // ---------------------------------------------------------------------------

  logic      [RP_SPAD_LAT-1:0] pending_valid_q;
  access_t                     pending_q       [RP_SPAD_LAT];
  logic                        resp_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // buffer slot, word and tile end only
  access_t                     resp_access_q;
  /* verilator lint_on UNUSEDSIGNAL */
  row_t                        resp_data_q;
  logic                        err_q;
  ntt_qptr_t                   err_limb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= '0;
      resp_valid_q    <= 1'b0;
      err_q           <= 1'b0;
    end else begin
      pending_valid_q <= {pending_valid_q[RP_SPAD_LAT-2:0], pop && !head.access.write};
      resp_valid_q <= pending_valid_q[RP_SPAD_LAT-1];
      err_q <= pending_valid_q[RP_SPAD_LAT-1] && spad_rsp_i.rvalid && spad_rsp_i.err_double;
    end
  end

  always_ff @(posedge clk_i) begin
    pending_q[0] <= head.access;
    for (int unsigned stage = 1; stage < RP_SPAD_LAT; stage++) begin
      pending_q[stage] <= pending_q[stage-1];
    end
    resp_access_q <= pending_q[RP_SPAD_LAT-1];
    resp_data_q   <= xor_permute(spad_rsp_i.rdata, pending_q[RP_SPAD_LAT-1].mask);
    err_limb_q    <= pending_q[RP_SPAD_LAT-1].limb;
  end

  assign buf_we_o         = resp_valid_q;
  assign buf_wslot_o      = resp_access_q.slot;
  assign buf_we_next_o    = pending_valid_q[RP_SPAD_LAT-1];
  assign buf_wslot_next_o = pending_q[RP_SPAD_LAT-1].slot;
  assign buf_waddr_o      = resp_access_q.access;
  assign load_landed_o    = resp_valid_q && resp_access_q.tile_end;

  always_comb begin
    logic                parity;
    logic [ROW_BITS-1:0] flat;
    parity               = ^resp_access_q.access;
    flat                 = resp_data_q;
    buf_wdata_o[parity]  = flat[ROW_BITS/2-1:0];
    buf_wdata_o[!parity] = flat[ROW_BITS-1:ROW_BITS/2];
  end

  assign err_o      = err_q;
  assign err_limb_o = err_limb_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_count_q + 2'(push) - 2'(pop) <= 2'd2);
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_req_o.valid && !spad_rsp_i.gnt |=> spad_req_o.valid && $stable(
      spad_req_o
  ));
  response_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_rsp_i.rvalid == pending_valid_q[RP_SPAD_LAT-1]);
  idle_has_no_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q != MOVE_IDLE) |-> (accesses != '0));
`endif

endmodule
