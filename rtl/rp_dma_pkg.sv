// =============================================================================
// rp_dma_pkg.sv : DMA bus encodings, chunk sizes and layout helpers
// =============================================================================

package rp_dma_pkg;

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // AXI encodings
  // ---------------------------------------------------------------------------

  localparam logic [2:0] AXI_SIZE_BEAT = 3'd6;  // 64-byte beats
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_DATA = 4'b0011;  // normal, bufferable
  localparam logic [2:0] AXI_PROT_DATA = 3'b000;

  localparam logic [RP_AXI_ID_W-1:0] DMA_ID_ROW = 4'd0;  // limb loads and stores
  localparam logic [RP_AXI_ID_W-1:0] DMA_ID_CMD = 4'd1;  // descriptors, completions
  localparam logic [RP_AXI_ID_W-1:0] DMA_ID_TBL = 4'd2;  // parameter-set tables
  localparam logic [RP_AXI_ID_W-1:0] DMA_ID_REC = 4'd3;  // key records

  // read sources of one port, in the index order of their request vectors
  typedef enum logic [1:0] {
    DMA_SRC_LOAD   = 2'd0,
    DMA_SRC_CLIENT = 2'd1,
    DMA_SRC_READER = 2'd2
  } dma_source_e;

  localparam int unsigned DMA_SOURCES = 3;

  // ---------------------------------------------------------------------------
  // Chunks and row buffers
  // ---------------------------------------------------------------------------
  // A chunk is 1 KiB of a limb image: one full burst and one buffer slot.

  localparam int unsigned DMA_BEAT_WORDS = RP_AXI_DATA_W / RP_BANK_BITS;
  localparam int unsigned DMA_CHUNK_BEATS = RP_AXI_BURST;
  localparam int unsigned DMA_COL_W = 4;
  localparam int unsigned DMA_CHUNK_LOG_B = 10;
  localparam int unsigned DMA_PAGE_BEATS = 64;
  localparam int unsigned DMA_SLOTS = RP_AXI_OUTSTAND;
  localparam int unsigned DMA_SLOT_W = 5;

  // A load slot is held from its read address until the last row of its
  // chunk leaves the buffer, a few cycles longer than the read's credit and
  // longer still while the scratchpad holds rows back. A chunk of an image
  // off a 1 KiB boundary also waits for the next read to bring its last
  // beats. 32 slots therefore cannot keep a stream's 32 reads in flight at
  // the specified latency. The load engine of each port takes the slot round
  // trip over the chunk time, rounded up to a power of two: the buffer macro
  // that holds more than 32 words holds 64 anyway, and the spare slots take
  // rows that wait.
  localparam int unsigned DMA_LATENCY = 500;  // memory latency the reads cover, cycles
  // address and data registers and three drain cycles on top of the burst
  localparam int unsigned DMA_SLOT_TRIP = DMA_LATENCY + DMA_CHUNK_BEATS + 5;
  localparam int unsigned DMA_LOAD_SLOTS = 1 << $clog2(
      (DMA_SLOT_TRIP + DMA_CHUNK_BEATS - 1) / DMA_CHUNK_BEATS
  );

  // ---------------------------------------------------------------------------
  // Read shares
  // ---------------------------------------------------------------------------
  // The key port holds its table and record reserves on top of the reads of
  // the stream, so a stream alone still keeps RP_AXI_OUTSTAND reads.

  localparam int unsigned DMA_KEY_TABLE_READS = 1;
  localparam int unsigned DMA_KEY_RECORD_READS = 1;
  localparam int unsigned DMA_KEY_RECORD_BUSY_READS = 24;
  localparam int unsigned DMA_KEY_READS = RP_AXI_OUTSTAND + DMA_KEY_TABLE_READS + DMA_KEY_RECORD_READS;
  localparam int unsigned DMA_OUT_W = $clog2(DMA_KEY_READS + 1);  // the key port holds the most

  // A write burst keeps its credit until its response, about 520 cycles at
  // 500 cycles of latency, which 32 bursts of 16 beats do not cover once a
  // completion record holds one of them.
  localparam int unsigned DMA_WRITES = 40;

  typedef enum logic [1:0] {
    KIND_LOAD  = 2'd0,
    KIND_STORE = 2'd1,
    KIND_SKIP  = 2'd2
  } dma_kind_e;

  // a limb transfer as the engines keep it
  typedef struct packed {
    logic [RP_CTX_W-1:0]   ctx;
    logic [RP_ADDR_W-1:0]  addr;
    logic [RP_ROW_W-1:0]   row;
    logic [RP_LOG_N_W-1:0] log_n;
  } dma_limb_t;

  // Each helper reads a few fields of the configuration.
  /* verilator lint_off UNUSEDSIGNAL */

  // beats of one scratchpad row
  function automatic int unsigned dma_row_beats(rp_cfg_t cfg);
    return cfg.banks / DMA_BEAT_WORDS;
  endfunction

  // scratchpad rows in one chunk
  function automatic int unsigned dma_chunk_rows(rp_cfg_t cfg);
    return DMA_CHUNK_BEATS / dma_row_beats(cfg);
  endfunction

  // log2 of the chunks of a limb is log_n less this
  function automatic int unsigned dma_chunk_shift(rp_cfg_t cfg);
    return rp_clog2(rp_row_coefs(cfg)) + rp_clog2(dma_chunk_rows(cfg));
  endfunction

  // counter width for the chunks of the largest limb, the count itself included
  function automatic int unsigned dma_chunk_w(rp_cfg_t cfg);
    return cfg.log_n_max - dma_chunk_shift(cfg) + 1;
  endfunction

  // width of a row index inside the largest limb
  function automatic int unsigned dma_limb_row_w(rp_cfg_t cfg);
    return cfg.log_n_max - rp_clog2(rp_row_coefs(cfg));
  endfunction

  // index of the last chunk of a limb
  function automatic logic [15:0] dma_last_chunk(rp_cfg_t cfg, logic [RP_LOG_N_W-1:0] log_n);
    logic [RP_LOG_N_W-1:0] log_chunks;
    log_chunks = log_n - RP_LOG_N_W'(dma_chunk_shift(cfg));
    return (16'd1 << log_chunks) - 16'd1;
  endfunction

  // Right shift of a limb row index that leaves its sweep mask in the low
  // log2(banks) bits: log_w2 - log2(banks), never negative because W2 >= B.
  function automatic logic [RP_LOG_N_W-1:0] dma_mask_shift(rp_cfg_t cfg,
                                                           logic [RP_LOG_N_W-1:0] log_n);
    logic [RP_LOG_N_W:0] half;
    logic [RP_LOG_N_W:0] log_n2;
    logic [RP_LOG_N_W:0] floor_row;
    floor_row = (RP_LOG_N_W + 1)'(rp_clog2(rp_row_coefs(cfg)));
    half      = ({1'b0, log_n} + 1'b1) >> 1;
    log_n2    = (half > floor_row) ? half : floor_row;
    return RP_LOG_N_W'(log_n2 - (RP_LOG_N_W + 1)'(rp_clog2(
        rp_coef_per_word(cfg)
    ) + rp_log_banks(
        cfg
    )));
  endfunction

  // Address plus 2^lsb, lsb of 10 (chunk) or 12 (page). The sum is built as
  // 16-bit groups that each select their own increment by the and of the bits
  // below, because a 54-bit ripple increment misses the clock.
  function automatic logic [RP_ADDR_W-1:0] dma_addr_step(logic [RP_ADDR_W-1:0] addr,
                                                         int unsigned lsb);
    logic [RP_ADDR_W-1:0] value;
    logic [RP_ADDR_W-1:0] step;
    logic                 carry;
    value = addr >> lsb;
    carry = 1'b1;
    for (int group = 0; group < RP_ADDR_W / 16; group++) begin
      step[group*16+:16] = carry ? value[group*16+:16] + 16'd1 : value[group*16+:16];
      carry              = carry && (&value[group*16+:16]);
    end
    return (step << lsb) | (addr & ((RP_ADDR_W'(1) << lsb) - 1'b1));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
