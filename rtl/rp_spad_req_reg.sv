// =============================================================================
// rp_spad_req_reg.sv : registered scratchpad request of a unit
// =============================================================================

module rp_spad_req_reg
  import rp_pkg::*;
#(
    parameter  rp_cfg_t     CFG        = RP_CFG_W64_FULL,
    parameter  type         spad_req_t = logic,
    parameter  type         info_t     = logic,
    parameter  int unsigned ENTRIES    = 16,
    localparam int unsigned AW         = rp_bank_aw(CFG),
    localparam int unsigned ENTRY_W    = $clog2(ENTRIES),
    localparam int unsigned DATA_W     = CFG.banks * RP_BANK_BITS
) (
    input  logic                     clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     gnt_i,
    input  logic                     write_candidate_i,
    input  logic      [ ENTRY_W-1:0] write_entry_i,
    input  logic      [RP_CTX_W-1:0] write_ctx_i,
    input  logic      [      AW-1:0] write_addr_i,
    input  logic                     write_last_i,
    input  logic                     read_candidate_i,
    input  logic      [RP_CTX_W-1:0] read_ctx_i,
    input  logic      [      AW-1:0] read_addr_i,
    input  info_t                    read_info_i,
    input  logic      [  DATA_W-1:0] wdata_i,
    output logic                     granted_o,
    output logic                     choose_write_o,
    output logic                     choose_read_o,
    output logic                     valid_o,
    output logic                     write_o,
    output logic      [RP_CTX_W-1:0] ctx_o,
    output logic                     last_o,
    output info_t                    info_o,
    output logic      [ ENTRY_W-1:0] write_entry_o,
    output logic                     buffer_re_o,
    output logic      [ ENTRY_W-1:0] buffer_raddr_o,
    output spad_req_t                spad_req_o
);

  localparam int unsigned BANKS = CFG.banks;

  logic                 req_valid_q;
  logic                 req_write_q;
  logic  [RP_CTX_W-1:0] req_ctx_q;
  logic  [      AW-1:0] req_addr_q;
  logic                 req_last_q;
  info_t                req_info_q;
  logic  [ ENTRY_W-1:0] write_entry_q;
  logic                 load;
  logic                 choose_write;
  logic                 choose_read;

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------

  // The request is held until its grant. A write goes ahead of a read, so
  // finished rows free their buffer before more rows are read.
  assign load           = !req_valid_q || gnt_i;
  assign choose_write   = load && write_candidate_i;
  assign choose_read    = load && !write_candidate_i && read_candidate_i;

  // A RAM read is only guaranteed for one cycle, so the buffer row of a write
  // is read again in every cycle the write waits for its grant.
  assign buffer_re_o    = choose_write || (req_valid_q && req_write_q && !gnt_i);
  assign buffer_raddr_o = choose_write ? write_entry_i : write_entry_q;

  // ---------------------------------------------------------------------------
  // Request registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_write_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= choose_write || choose_read;
      req_write_q <= choose_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (choose_write) begin
      write_entry_q <= write_entry_i;
      req_ctx_q     <= write_ctx_i;
      req_addr_q    <= write_addr_i;
      req_last_q    <= write_last_i;
      req_info_q    <= '0;
    end else if (choose_read) begin
      req_ctx_q  <= read_ctx_i;
      req_addr_q <= read_addr_i;
      req_last_q <= 1'b0;
      req_info_q <= read_info_i;
    end
  end

  always_comb begin
    spad_req_o       = '0;
    spad_req_o.valid = req_valid_q;
    spad_req_o.write = req_write_q;
    spad_req_o.ctx   = req_ctx_q;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      spad_req_o.addr[bank] = req_addr_q;
    end
    spad_req_o.wdata = wdata_i;
  end

  assign granted_o      = req_valid_q && gnt_i;
  assign choose_write_o = choose_write;
  assign choose_read_o  = choose_read;
  assign valid_o        = req_valid_q;
  assign write_o        = req_write_q;
  assign ctx_o          = req_ctx_q;
  assign last_o         = req_last_q;
  assign info_o         = req_info_q;
  assign write_entry_o  = write_entry_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // write data of a read request is not used, and the buffer is not read for it
  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_valid_q && !gnt_i) |=> (req_valid_q && $stable(
      {spad_req_o.write, spad_req_o.ctx, spad_req_o.addr}
  ) && (!spad_req_o.write || $stable(
      spad_req_o.wdata
  ))));

  // every bank of a request is at one address
  whole_row_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_req_o.valid |-> (spad_req_o.addr == {BANKS{req_addr_q}}));

  write_only_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_write_q |-> req_valid_q);

  one_choice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(choose_write && choose_read));
`endif

endmodule
