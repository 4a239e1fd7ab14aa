// =============================================================================
// rp_spad_bank.sv : one scratchpad bank with ECC and pipeline
// =============================================================================

module rp_spad_bank #(
    parameter  rp_pkg::rp_cfg_t CFG    = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned     ADDR_W = rp_pkg::rp_bank_aw(CFG)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            load_i,
    input  logic                            write_i,
    input  logic [                     1:0] flip_i,
    input  logic [              ADDR_W-1:0] addr_i,
    input  logic [rp_pkg::RP_BANK_BITS-1:0] wdata_i,
    output logic [rp_pkg::RP_BANK_BITS-1:0] rdata_o,
    output logic                            corrected_o,
    output logic                            uncorrectable_o
);

  import rp_pkg::*;
  import rp_ecc_pkg::*;

  localparam int unsigned WORDS = RP_BANK_BITS / ECC_DATA_W;

  logic                                    access_q;
  logic                                    write_q;
  logic                                    read_q;
  logic [             1:0]                 flip_q;
  logic                                    read_raw_q;
  logic                                    read_data_q;
  logic [      ADDR_W-1:0]                 addr_q;
  logic [       WORDS-1:0][ECC_DATA_W-1:0] wdata_q;
  logic [       WORDS-1:0][ECC_CODE_W-1:0] stored;
  logic [ RP_ECC_BITS-1:0]                 ram_rdata;
  logic [       WORDS-1:0][ECC_CODE_W-1:0] raw_q;
  logic [       WORDS-1:0][ECC_DATA_W-1:0] corrected_data;
  logic [       WORDS-1:0]                 word_corrected;
  logic [       WORDS-1:0]                 word_uncorrectable;
  logic [RP_BANK_BITS-1:0]                 rdata_q;

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------

  // Every bank keeps its own copy of the access control, so the RAM enables
  // and data register enables stay local to the bank. The read flag is taken
  // from the request, not from write_q: synthesis merges the banks' equal
  // write_q flops into one, whose net reaches every RAM macro.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q    <= 1'b0;
      write_q     <= 1'b0;
      read_q      <= 1'b0;
      flip_q      <= '0;
      read_raw_q  <= 1'b0;
      read_data_q <= 1'b0;
    end else begin
      access_q    <= load_i;
      write_q     <= load_i && write_i;
      read_q      <= load_i && !write_i;
      flip_q      <= flip_i;
      read_raw_q  <= read_q;
      read_data_q <= read_raw_q;
    end
  end

  // The write data loads on reads too: gating it with the granted write bit
  // lengthens the path from the requests through the arbiter.
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      addr_q  <= addr_i;
      wdata_q <= wdata_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Encode and store
  // ---------------------------------------------------------------------------

  for (genvar word = 0; word < WORDS; word++) begin : g_encode
    logic [ECC_CODE_W-1:0] codeword;

    rp_ecc_enc u_enc (
        .data_i    (wdata_q[word]),
        .codeword_o(codeword)
    );

    // injected errors go into data bits 0 and 1 of the first codeword
    if (word == 0) begin : g_flip
      assign stored[word] = codeword ^ ECC_CODE_W'(flip_q);
    end else begin : g_clean
      assign stored[word] = codeword;
    end
  end

  rp_ram_sp #(
      .DEPTH(CFG.rows),
      .WIDTH(RP_ECC_BITS)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (access_q),
      .we_i   (write_q),
      .addr_i (addr_q),
      .wdata_i(stored),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read register, decode, result register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (read_raw_q) begin
      raw_q <= ram_rdata;
    end
  end

  for (genvar word = 0; word < WORDS; word++) begin : g_decode
    rp_ecc_dec u_dec (
        .codeword_i     (raw_q[word]),
        .data_o         (corrected_data[word]),
        .corrected_o    (word_corrected[word]),
        .uncorrectable_o(word_uncorrectable[word])
    );
  end

  always_ff @(posedge clk_i) begin
    if (read_data_q) begin
      rdata_q <= corrected_data;
    end
  end

  assign rdata_o         = rdata_q;
  assign corrected_o     = |word_corrected;
  assign uncorrectable_o = |word_uncorrectable;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  write_is_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q |-> access_q);

  read_is_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q == (access_q && !write_q));

  flip_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (flip_q != '0) |-> write_q);
`endif

endmodule
