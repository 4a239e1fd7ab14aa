// =============================================================================
// rp_cmd_handles.sv : handle table with per-polynomial poison
// =============================================================================

module rp_cmd_handles
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              read_i,
    input  logic           [            2:0][RP_HANDLE_W-1:0] read_handle_i,
    output rp_cmd_meta_t   [            2:0]                  read_meta_o,
    input  logic                                              write_i,
    input  logic           [RP_HANDLE_W-1:0]                  write_handle_i,
    input  rp_cmd_meta_t                                      write_meta_i,
    input  logic                                              drop_i,
    input  logic           [RP_HANDLE_W-1:0]                  drop_handle_i,
    input  rp_cmd_poison_t                                    issue_poison_i,
    input  rp_cmd_poison_t                                    free_poison_i,
    input  rp_cmd_alpha_t                                     alpha_write_i,
    output logic           [ RP_HANDLES-1:0]                  valid_o,
    output logic           [ RP_HANDLES-1:0][            2:0] poison_o,
    output logic           [ RP_HANDLES-1:0][RP_CMD_LEVEL_W-1:0] alpha_o
);

  // alpha is the last field of the entry and is kept apart from the RAM
  localparam int unsigned META_W = $bits(rp_cmd_meta_t) - RP_CMD_LEVEL_W;

  // ---------------------------------------------------------------------------
  // Metadata, one copy per read port
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < 3; port++) begin : g_copy
    logic [META_W-1:0] rdata;

    rp_ram_1r1w #(
        .DEPTH(RP_HANDLES),
        .WIDTH(META_W)
    ) u_meta (
        .clk_i  (clk_i),
        .we_i   (write_i),
        .waddr_i(write_handle_i),
        .wdata_i(write_meta_i[RP_CMD_LEVEL_W+:META_W]),
        .re_i   (read_i),
        .raddr_i(read_handle_i[port]),
        .rdata_o(rdata)
    );

    assign read_meta_o[port] = rp_cmd_meta_t'({rdata, RP_CMD_LEVEL_W'(0)});
  end

  // ---------------------------------------------------------------------------
  // alpha of the raised handles
  // ---------------------------------------------------------------------------

  // alpha is known only as a hoist frees its context, after its entry was
  // written, so it takes a write port of its own. An hrot reads it at issue
  // through alpha_o, and the read ports return 0 in its place.
  logic [RP_HANDLES-1:0][RP_CMD_LEVEL_W-1:0] alpha_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_q <= '0;
    end else if (alpha_write_i.valid) begin
      alpha_q[alpha_write_i.handle] <= alpha_write_i.alpha;
    end
  end

  assign alpha_o = alpha_q;

  // ---------------------------------------------------------------------------
  // Residency and poison
  // ---------------------------------------------------------------------------

  logic [RP_HANDLES-1:0]      valid_q;
  logic [RP_HANDLES-1:0][2:0] poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      poison_q <= '0;
    end else begin
      if (drop_i) begin
        valid_q[drop_handle_i] <= 1'b0;
      end
      if (write_i) begin
        valid_q[write_handle_i] <= 1'b1;
      end
      for (int handle = 0; handle < RP_HANDLES; handle++) begin
        logic [2:0] bits;
        bits = poison_q[handle];
        if (free_poison_i.valid && 32'(free_poison_i.handle) == handle) begin
          bits = (bits & ~free_poison_i.clear_mask) | free_poison_i.set_mask;
        end
        if (issue_poison_i.valid && 32'(issue_poison_i.handle) == handle) begin
          bits = (bits & ~issue_poison_i.clear_mask) | issue_poison_i.set_mask;
        end
        poison_q[handle] <= bits;
      end
    end
  end

  assign valid_o  = valid_q;
  assign poison_o = poison_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // the scoreboard keeps issue and a freeing context off the same handle
  poison_ports_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_poison_i.valid && free_poison_i.valid) |->
      (issue_poison_i.handle != free_poison_i.handle));
  drop_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (drop_i && write_i) |-> (drop_handle_i != write_handle_i));
  // the scoreboard keeps a command off r while its hoist is in flight
  alpha_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alpha_write_i.valid |-> !(write_i && write_handle_i == alpha_write_i.handle) &&
                            !(drop_i && drop_handle_i == alpha_write_i.handle));
  alpha_into_resident :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alpha_write_i.valid |-> valid_q[alpha_write_i.handle]);
  // A raised entry has one polynomial, for its one poison bit, and only a
  // raised entry has a dnum. alpha is never written through the RAM port.
  raised_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_i |-> (write_meta_i.alpha == '0) &&
                (write_meta_i.raised ? (write_meta_i.polys == 2'd1 && (write_meta_i.ext == EXT_P) &&
                                        write_meta_i.eval) : (write_meta_i.dnum == '0)));
  // code 3 is refused by the load check and never stored
  extension_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_i |-> (2'(write_meta_i.ext) != 2'd3));
  masks_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_poison_i.valid |-> ((free_poison_i.set_mask & free_poison_i.clear_mask) == '0));
`endif

endmodule
