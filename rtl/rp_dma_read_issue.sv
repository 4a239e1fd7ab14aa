// =============================================================================
// rp_dma_read_issue.sv : read address arbitration and read shares
// =============================================================================

module rp_dma_read_issue
  import rp_pkg::*;
  import rp_dma_pkg::*;
#(
    parameter logic        [RP_AXI_ID_W-1:0] CLIENT_ID           = DMA_ID_CMD,
    parameter logic        [RP_AXI_ID_W-1:0] READER_ID           = DMA_ID_REC,
    parameter int unsigned                   READS               = RP_AXI_OUTSTAND,
    parameter int unsigned                   LOAD_RESERVE        = 0,
    parameter int unsigned                   CLIENT_RESERVE      = 0,
    parameter int unsigned                   READER_RESERVE      = 0,
    parameter int unsigned                   READER_BUSY_RESERVE = 0
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic       [DMA_SOURCES-1:0]                valid_i,
    input  logic       [DMA_SOURCES-1:0][RP_ADDR_W-1:0] addr_i,
    input  logic       [DMA_SOURCES-1:0][          7:0] len_i,
    output logic       [DMA_SOURCES-1:0]                ready_o,
    output logic                                        ar_valid_o,
    output rp_axi_ax_t                                  ar_o,
    input  logic                                        ar_ready_i,
    input  logic                                        r_done_i,
    input  logic       [RP_AXI_ID_W-1:0]                r_id_i,
    output logic       [  DMA_OUT_W-1:0]                count_o
);

  localparam int unsigned RESERVED = LOAD_RESERVE + CLIENT_RESERVE + READER_BUSY_RESERVE;
  localparam logic [RP_AXI_ID_W-1:0] SOURCE_ID[DMA_SOURCES] = '{DMA_ID_ROW, CLIENT_ID, READER_ID};

  // ---------------------------------------------------------------------------
  // Read shares
  // ---------------------------------------------------------------------------
  // Each source owns a reserve of the port's reads. A source may take a read
  // while the reads left free after it still cover the unused reserves of
  // the other sources. The reader's reserve grows while it has a read
  // waiting or holds more than its own reserve, so a run of reader requests
  // finds its reads free instead of waiting a memory latency for one.
  //
  // A credit comes back with the last beat on the bus, not with its
  // registered copy, because at 500 cycles of latency 32 bursts cover the
  // load loop with only a few cycles to spare. The load engine keeps its
  // own count of buffer slots, so no share needs to cap the load at them.

  logic [DMA_SOURCES-1:0][DMA_OUT_W-1:0] held_q;
  logic [DMA_SOURCES-1:0][DMA_OUT_W-1:0] reserve;
  logic [DMA_SOURCES-1:0][DMA_OUT_W-1:0] unused;
  logic [DMA_SOURCES-1:0]                returned;
  logic [DMA_SOURCES-1:0]                allowed;
  logic                                  reader_busy;
  logic [  DMA_OUT_W-1:0]                unused_all;
  logic [  DMA_OUT_W-1:0]                count;
  logic [  DMA_OUT_W-1:0]                free;

  assign reader_busy = valid_i[DMA_SRC_READER] || (32'(held_q[DMA_SRC_READER]) > READER_RESERVE);
  assign reserve[DMA_SRC_LOAD] = DMA_OUT_W'(LOAD_RESERVE);
  assign reserve[DMA_SRC_CLIENT] = DMA_OUT_W'(CLIENT_RESERVE);
  assign reserve[DMA_SRC_READER] = DMA_OUT_W'(reader_busy ? READER_BUSY_RESERVE : READER_RESERVE);

  always_comb begin
    unused_all = '0;
    count      = '0;
    for (int source = 0; source < DMA_SOURCES; source++) begin
      returned[source] = r_done_i && (r_id_i == SOURCE_ID[source]);
      unused[source]   = (held_q[source] < reserve[source]) ? reserve[source] - held_q[source] : '0;
      unused_all       = unused_all + unused[source];
      count            = count + held_q[source];
    end
    free = DMA_OUT_W'(READS) - count;
    for (int source = 0; source < DMA_SOURCES; source++) begin
      allowed[source] = free > unused_all - unused[source];
    end
  end

  assign count_o = count;

  // ---------------------------------------------------------------------------
  // Turns
  // ---------------------------------------------------------------------------
  // The sources take turns, starting after the last one served.

  logic                          ar_valid_q;
  rp_axi_ax_t                    ar_q;
  dma_source_e                   last_q;
  logic                          open;
  logic        [DMA_SOURCES-1:0] want;
  logic        [DMA_SOURCES-1:0] grant;
  logic                          load;

  assign open = !ar_valid_q || ar_ready_i;
  assign want = valid_i & allowed;

  always_comb begin
    dma_source_e turn_order[DMA_SOURCES];
    unique case (last_q)
      DMA_SRC_CLIENT: turn_order = '{DMA_SRC_READER, DMA_SRC_LOAD, DMA_SRC_CLIENT};
      DMA_SRC_READER: turn_order = '{DMA_SRC_LOAD, DMA_SRC_CLIENT, DMA_SRC_READER};
      default:        turn_order = '{DMA_SRC_CLIENT, DMA_SRC_READER, DMA_SRC_LOAD};
    endcase
    grant = '0;
    for (int turn = DMA_SOURCES - 1; turn >= 0; turn--) begin
      if (want[turn_order[turn]]) begin
        grant = DMA_SOURCES'(open) << turn_order[turn];
      end
    end
  end

  assign ready_o = grant;
  assign load    = grant != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
      last_q     <= DMA_SRC_LOAD;
      held_q     <= '0;
    end else begin
      if (load) begin
        ar_valid_q <= 1'b1;
        ar_q.size  <= AXI_SIZE_BEAT;
        ar_q.burst <= AXI_BURST_INCR;
        ar_q.cache <= AXI_CACHE_DATA;
        ar_q.prot  <= AXI_PROT_DATA;
        if (grant[DMA_SRC_CLIENT]) begin
          ar_q.id   <= CLIENT_ID;
          ar_q.addr <= addr_i[DMA_SRC_CLIENT];
          ar_q.len  <= len_i[DMA_SRC_CLIENT];
          last_q    <= DMA_SRC_CLIENT;
        end else if (grant[DMA_SRC_READER]) begin
          ar_q.id   <= READER_ID;
          ar_q.addr <= addr_i[DMA_SRC_READER];
          ar_q.len  <= len_i[DMA_SRC_READER];
          last_q    <= DMA_SRC_READER;
        end else begin
          ar_q.id   <= DMA_ID_ROW;
          ar_q.addr <= addr_i[DMA_SRC_LOAD];
          ar_q.len  <= len_i[DMA_SRC_LOAD];
          last_q    <= DMA_SRC_LOAD;
        end
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
      for (int source = 0; source < DMA_SOURCES; source++) begin
        if (grant[source] != returned[source]) begin
          held_q[source] <= grant[source] ? held_q[source] + 1'b1 : held_q[source] - 1'b1;
        end
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [DMA_SOURCES-1:0] holding;

  for (genvar source = 0; source < DMA_SOURCES; source++) begin : g_holding
    assign holding[source] = held_q[source] != '0;
  end

  if ((RESERVED > READS) || (READER_RESERVE > READER_BUSY_RESERVE) || (READS >= (1 << DMA_OUT_W)))
  begin : g_shares_fit
    $error("read reserves exceed the outstanding reads of the port");
  end

  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));
  ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> 32'(ar_o.addr[11:0]) + (32'(ar_o.len) + 1) * 64 <= 4096);
  ar_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) <= READS);
  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));
  grant_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~want) == '0);
  return_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_done_i |-> $onehot(
      returned
  ) && ((returned & ~holding) == '0));
  fixed_reserves_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(free) >= 32'(unused[DMA_SRC_LOAD]) + 32'(unused[DMA_SRC_CLIENT]));
  work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (want != '0) && open |-> load);
`endif

endmodule
