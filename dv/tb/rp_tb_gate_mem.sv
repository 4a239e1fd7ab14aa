// =============================================================================
// rp_tb_gate_mem.sv : AXI4 memory of the file-driven netlist run
// =============================================================================

module rp_tb_gate_mem #(
  parameter string       NAME    = "ct",
  parameter int unsigned LATENCY = 4
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  longint unsigned     cycle_i,
  input  rp_pkg::rp_axi_req_t req_i,
  output rp_pkg::rp_axi_rsp_t rsp_o,
  output int unsigned         violations_o
);

  import rp_pkg::*;

  typedef logic [RP_AXI_DATA_W-1:0] beat_t;

  // packed, because Verilator's --protect-ids renames the members of unpacked
  // structs inconsistently
  typedef struct packed {
    logic [63:0]            due;
    logic [RP_AXI_ID_W-1:0] id;
    logic [63:0]            beat;
    logic [31:0]            beats;
  } burst_t;

  typedef struct packed {
    logic [63:0]            due;
    logic [RP_AXI_ID_W-1:0] id;
  } response_t;

  beat_t       mem[longint unsigned];
  burst_t      reads[$];
  burst_t      writes[$];
  response_t   responses[$];
  int unsigned sent;
  int unsigned taken;
  int          log_file;

  // ---------------------------------------------------------------------------
  // Image and write log
  // ---------------------------------------------------------------------------

  // Each line of the image holds a beat index and its 512 data bits in hex;
  // beats that are not listed read as zero.
  initial begin
    string           folder;
    int              image;
    longint unsigned beat;
    beat_t           data;
    if (!$value$plusargs("case=%s", folder)) begin
      $fatal(1, "%s: no +case= folder", NAME);
    end
    image = $fopen({folder, "/", NAME, ".mem"}, "r");
    if (image == 0) begin
      $fatal(1, "%s: cannot read %s/%s.mem", NAME, folder, NAME);
    end
    while ($fscanf(image, "%h %h\n", beat, data) == 2) begin
      mem[beat] = data;
    end
    $fclose(image);
    log_file = $fopen({folder, "/writes_", NAME, ".txt"}, "w");
  end

  // ---------------------------------------------------------------------------
  // Bus rules
  // ---------------------------------------------------------------------------

  function automatic int unsigned rule_faults(string kind, rp_axi_ax_t ax);
    int unsigned faults = 0;
    if (ax.size != 3'd6 || ax.burst != 2'd1 || ax.len > 8'd15 || ax.addr[5:0] != '0) begin
      $display("%s: %s burst 0x%0h len %0d size %0d type %0d breaks the port rules", NAME, kind, ax.addr,
               ax.len, ax.size, ax.burst);
      faults++;
    end
    if (ax.cache != 4'b0011 || ax.prot != 3'b000 || ax.id > 3) begin
      $display("%s: %s burst 0x%0h id %0d cache %b prot %b", NAME, kind, ax.addr, ax.id, ax.cache, ax.prot);
      faults++;
    end
    if ((ax.addr >> 12) != ((ax.addr + 64 * (ax.len + 1) - 1) >> 12)) begin
      $display("%s: %s burst 0x%0h of %0d beats crosses 4 KiB", NAME, kind, ax.addr, ax.len + 1);
      faults++;
    end
    return faults;
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------

  // Every address and data beat is taken at once; read data and responses
  // follow in order after LATENCY cycles. The queues and counters are the
  // memory's own state and change at once; the outputs are registered.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      responses.delete();
      sent         = 0;
      taken        = 0;
      violations_o <= 0;
      rsp_o        <= '0;
    end else begin
      int unsigned     faults;
      longint unsigned beat;
      beat_t           data;
      faults = 0;

      // beats and responses taken at this edge
      if (rsp_o.r_valid) begin
        if (!req_i.r_ready) begin
          $display("%s: RREADY low while RVALID at cycle %0d", NAME, cycle_i);
          faults++;
        end else if (++sent == reads[0].beats) begin
          void'(reads.pop_front());
          sent = 0;
        end
      end
      if (rsp_o.b_valid) begin
        if (!req_i.b_ready) begin
          $display("%s: BREADY low while BVALID at cycle %0d", NAME, cycle_i);
          faults++;
        end else begin
          void'(responses.pop_front());
        end
      end

      // read address
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        faults += rule_faults("AR", req_i.ar);
        reads.push_back('{cycle_i + LATENCY, req_i.ar.id, req_i.ar.addr >> 6, req_i.ar.len + 1});
      end

      // write address and data
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        faults += rule_faults("AW", req_i.aw);
        writes.push_back('{0, req_i.aw.id, req_i.aw.addr >> 6, req_i.aw.len + 1});
      end
      if (req_i.w_valid && rsp_o.w_ready) begin
        if (writes.size() == 0) begin
          $display("%s: write data before its address at cycle %0d", NAME, cycle_i);
          faults++;
        end else begin
          beat = writes[0].beat + taken;
          data = mem.exists(beat) ? mem[beat] : '0;
          for (int lane = 0; lane < RP_AXI_STRB_W; lane++) begin
            if (req_i.w.strb[lane]) begin
              data[8*lane+:8] = req_i.w.data[8*lane+:8];
            end
          end
          mem[beat] = data;
          $fdisplay(log_file, "%s %0h %0h %0h", NAME, beat << 6, req_i.w.strb, req_i.w.data);
          if (req_i.w.last != (taken + 1 == writes[0].beats)) begin
            $display("%s: WLAST %0d on beat %0d of %0d", NAME, req_i.w.last, taken + 1, writes[0].beats);
            faults++;
          end
          if (++taken == writes[0].beats) begin
            responses.push_back('{cycle_i + LATENCY, writes[0].id});
            void'(writes.pop_front());
            taken = 0;
          end
        end
      end

      // outputs of the next cycle
      rsp_o.ar_ready <= 1'b1;
      rsp_o.aw_ready <= 1'b1;
      rsp_o.w_ready  <= 1'b1;
      if (reads.size() != 0 && reads[0].due <= cycle_i) begin
        beat = reads[0].beat + sent;
        rsp_o.r_valid <= 1'b1;
        rsp_o.r.id    <= reads[0].id;
        rsp_o.r.data  <= mem.exists(beat) ? mem[beat] : '0;
        rsp_o.r.resp  <= 2'b00;
        rsp_o.r.last  <= sent + 1 == reads[0].beats;
      end else begin
        rsp_o.r_valid <= 1'b0;
      end
      if (responses.size() != 0 && responses[0].due <= cycle_i) begin
        rsp_o.b_valid <= 1'b1;
        rsp_o.b.id    <= responses[0].id;
        rsp_o.b.resp  <= 2'b00;
      end else begin
        rsp_o.b_valid <= 1'b0;
      end

      violations_o <= violations_o + faults;
    end
  end

  final begin
    $fclose(log_file);
  end

endmodule
