// =============================================================================
// rp_tb_gate_run.sv : file-driven harness of a top-level netlist
// =============================================================================

module rp_tb_gate_run;

  import rp_pkg::*;

  localparam int unsigned HOST_STEPS = 256;
  localparam int unsigned POLL_GAP   = 16;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;
  longint unsigned max_cycles;
  string           folder;

  rp_axil_req_t csr_req;
  rp_axil_rsp_t csr_rsp;
  rp_axi_req_t  ct_req;
  rp_axi_rsp_t  ct_rsp;
  rp_axi_req_t  key_req;
  rp_axi_rsp_t  key_rsp;
  logic         irq;
  int unsigned  ct_violations;
  int unsigned  key_violations;

  // Steps of host.txt: w (register write), p (read until the value matches,
  // every POLL_GAP cycles), r (read once and report) and e (end).
  typedef enum logic [1:0] {
    IDLE,
    WRITE,
    READ,
    GAP
  } host_state_e;

  byte         kinds  [HOST_STEPS];
  logic [11:0] offsets[HOST_STEPS];
  logic [31:0] values [HOST_STEPS];
  int unsigned step;
  int unsigned gap;
  host_state_e state;
  logic [31:0] irq_status;
  logic [31:0] retired;

  // ---------------------------------------------------------------------------
  // Design and memories
  // ---------------------------------------------------------------------------

  // RP_GATE_TOP names the top of the build, a netlist with flat vector ports
  // of the struct widths or the RTL top itself.
  // One tile: no flit and no credit comes in.
  rp_link_flit_t link_tx;
  logic          link_rx_credit;

  `RP_GATE_TOP u_top (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .csr_req_i       (csr_req),
    .csr_rsp_o       (csr_rsp),
    .ct_req_o        (ct_req),
    .ct_rsp_i        (ct_rsp),
    .key_req_o       (key_req),
    .key_rsp_i       (key_rsp),
    .irq_o           (irq),
    .link_rx_i       (rp_link_flit_t'(0)),
    .link_rx_credit_o(link_rx_credit),
    .link_tx_o       (link_tx),
    .link_tx_credit_i(1'b0)
  );

  rp_tb_gate_mem #(
    .NAME("ct")
  ) u_ct (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cycle_i     (cycle),
    .req_i       (ct_req),
    .rsp_o       (ct_rsp),
    .violations_o(ct_violations)
  );

  rp_tb_gate_mem #(
    .NAME("key")
  ) u_key (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cycle_i     (cycle),
    .req_i       (key_req),
    .rsp_o       (key_rsp),
    .violations_o(key_violations)
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    if (!$value$plusargs("case=%s", folder)) begin
      $fatal(1, "rp_tb_gate_run: no +case= folder");
    end
    if (!$value$plusargs("cycles=%d", max_cycles)) begin
      max_cycles = 200_000;
    end
    // Registers without reset hold their random start values during reset,
    // so the assertions of an RTL top are checked from the release on.
    $assertoff;
    repeat (16) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end
    rst_n = 1'b1;
    $asserton;
    forever begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end
  end

  // The watchdog counts clock edges, not wall time, and fails the run.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle >= max_cycles) begin
        $fatal(1, "rp_tb_gate_run: watchdog expired after %0d cycles, host step %0d", max_cycles, step);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host script
  // ---------------------------------------------------------------------------

  initial begin
    int          script;
    int unsigned count;
    string       kind;
    logic [31:0] offset;
    logic [31:0] value;
    count = 0;
    void'($value$plusargs("case=%s", folder));
    script = $fopen({folder, "/host.txt"}, "r");
    if (script == 0) begin
      $fatal(1, "rp_tb_gate_run: cannot read %s/host.txt", folder);
    end
    while (count < HOST_STEPS && $fscanf(script, "%s %h %h\n", kind, offset, value) == 3) begin
      kinds[count]   = kind[0];
      offsets[count] = offset[11:0];
      values[count]  = value;
      count++;
    end
    $fclose(script);
    if (count == 0 || kinds[count-1] != "e") begin
      $fatal(1, "rp_tb_gate_run: host.txt does not end with an e step");
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_req    <= '0;
      step       <= 0;
      gap        <= 0;
      irq_status <= '0;
      retired    <= '0;
      state      <= IDLE;
    end else begin
      case (state)
        IDLE: begin
          case (kinds[step])
            "w": begin
              csr_req.aw_addr  <= offsets[step];
              csr_req.aw_valid <= 1'b1;
              csr_req.w_data   <= values[step];
              csr_req.w_strb   <= 4'hf;
              csr_req.w_valid  <= 1'b1;
              csr_req.b_ready  <= 1'b1;
              state            <= WRITE;
            end
            "p", "r": begin
              csr_req.ar_addr  <= offsets[step];
              csr_req.ar_valid <= 1'b1;
              csr_req.r_ready  <= 1'b1;
              state            <= READ;
            end
            "e": begin
              finish_run();
            end
            default: begin
              $fatal(1, "rp_tb_gate_run: unknown host step %0d", step);
            end
          endcase
        end
        WRITE: begin
          if (csr_req.aw_valid && csr_rsp.aw_ready) begin
            csr_req.aw_valid <= 1'b0;
          end
          if (csr_req.w_valid && csr_rsp.w_ready) begin
            csr_req.w_valid <= 1'b0;
          end
          if (csr_rsp.b_valid) begin
            if (csr_rsp.b_resp != 2'b00) begin
              $fatal(1, "rp_tb_gate_run: write of 0x%0h answered %0d", offsets[step], csr_rsp.b_resp);
            end
            csr_req.b_ready <= 1'b0;
            step            <= step + 1;
            state           <= IDLE;
          end
        end
        READ: begin
          if (csr_req.ar_valid && csr_rsp.ar_ready) begin
            csr_req.ar_valid <= 1'b0;
          end
          if (csr_rsp.r_valid) begin
            csr_req.r_ready <= 1'b0;
            if (kinds[step] == "r") begin
              if (offsets[step] == 12'h040) begin
                irq_status <= csr_rsp.r_data;
              end
              step  <= step + 1;
              state <= IDLE;
            end else if (csr_rsp.r_data == values[step]) begin
              if (offsets[step] == 12'h028) begin
                retired <= csr_rsp.r_data;
              end
              step  <= step + 1;
              state <= IDLE;
            end else begin
              gap   <= POLL_GAP;
              state <= GAP;
            end
          end
        end
        GAP: begin
          if (gap == 1) begin
            state <= IDLE;
          end
          gap <= gap - 1;
        end
        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  // The check against the model reads result.txt and the write logs.
  task automatic finish_run();
    int result;
    result = $fopen({folder, "/result.txt"}, "w");
    $fdisplay(result, "done 1");
    $fdisplay(result, "cycles %0h", cycle);
    $fdisplay(result, "retired %0h", retired);
    $fdisplay(result, "irq_status %0h", irq_status);
    $fdisplay(result, "irq %0h", irq);
    $fdisplay(result, "violations %0h", ct_violations + key_violations);
    $fclose(result);
    $display("rp_tb_gate_run: host script done after %0d cycles", cycle);
    $finish;
  endtask

endmodule
