// =============================================================================
// rp_csr_regs.sv : AXI4-Lite subordinate and register file
// =============================================================================

module rp_csr_regs #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type axil_req_t = rp_pkg::rp_axil_req_t,
    parameter type axil_rsp_t = rp_pkg::rp_axil_rsp_t
) (
    input  logic                                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // AxPROT is ignored
    input  axil_req_t                             csr_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t                             csr_rsp_o,
    output logic                                  irq_o,
    output rp_pkg::rp_ring_cfg_t                  ring_o,
    input  rp_pkg::rp_cmd_status_t                cmd_status_i,
    input  rp_pkg::rp_set_info_t   [CFG.sets-1:0] set_info_i,
    output rp_pkg::rp_ecc_inject_t                ecc_inject_o,
    input  logic                                  ecc_inject_done_i,
    input  logic                                  ecc_corr_i,
    input  logic                                  ecc_uncorr_i,
    output logic                                  perf_clear_o,
    output logic                                  counter_rd_o,
    output logic                   [         3:0] counter_sel_o,
    output logic                                  counter_hi_o,
    input  logic                   [        31:0] counter_data_i,
    output rp_pkg::rp_link_cfg_t                  link_cfg_o,
    input  rp_pkg::rp_link_status_t               link_status_i,
    input  logic                   [        15:0] seq_next_i
);

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam int unsigned AW = RP_LITE_ADDR_W;
  localparam int unsigned DW = RP_LITE_DATA_W;

  localparam logic [AW-1:0] REG_ID = 12'h000;
  localparam logic [AW-1:0] REG_VERSION = 12'h004;
  localparam logic [AW-1:0] REG_BUILD = 12'h008;
  localparam logic [AW-1:0] REG_GEOMETRY = 12'h00C;
  localparam logic [AW-1:0] REG_CTRL = 12'h010;
  localparam logic [AW-1:0] REG_STATUS = 12'h014;
  localparam logic [AW-1:0] REG_CMD_BASE_LO = 12'h018;
  localparam logic [AW-1:0] REG_CMD_BASE_HI = 12'h01C;
  localparam logic [AW-1:0] REG_CMD_SIZE = 12'h020;
  localparam logic [AW-1:0] REG_CMD_PROD = 12'h024;
  localparam logic [AW-1:0] REG_RETIRED = 12'h028;
  localparam logic [AW-1:0] REG_FETCH_ERR_INDEX = 12'h02C;
  localparam logic [AW-1:0] REG_CPL_BASE_LO = 12'h030;
  localparam logic [AW-1:0] REG_CPL_BASE_HI = 12'h034;
  localparam logic [AW-1:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [AW-1:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [AW-1:0] REG_IRQ_THRESH = 12'h048;
  localparam logic [AW-1:0] REG_ECC_CORR = 12'h050;
  localparam logic [AW-1:0] REG_ECC_UNCORR = 12'h054;
  localparam logic [AW-1:0] REG_ECC_INJECT = 12'h058;
  localparam logic [AW-1:0] REG_TIME_LO = 12'h060;
  localparam logic [AW-1:0] REG_TIME_HI = 12'h064;
  localparam logic [AW-1:0] REG_PERF_CTRL = 12'h068;
  localparam logic [AW-1:0] REG_PERF_FIRST = 12'h070;
  localparam logic [AW-1:0] REG_PERF_LAST = 12'h0BC;
  localparam logic [AW-1:0] REG_SET_VALID = 12'h0C0;
  localparam logic [AW-1:0] REG_SET_INFO = 12'h0E0;
  localparam logic [AW-1:0] REG_PERF_LINK_LO = 12'h118;
  localparam logic [AW-1:0] REG_PERF_LINK_HI = 12'h11C;

  localparam logic [DW-1:0] ID_VALUE = 32'h5250_4648;
  localparam logic [DW-1:0] VERSION_VALUE = 32'h0001_0300;

  localparam logic [DW-1:0] BUILD_VALUE = {
    CFG.has_rescale, 2'b00, 5'(CFG.log_n_max), 8'(CFG.banks), 8'(CFG.lanes), 8'(CFG.word_bits)
  };

  localparam logic [DW-1:0] GEOMETRY_VALUE = {
    4'b0000, 4'(CFG.sets), 8'(CFG.limbs_max), 16'(CFG.rows)
  };

  localparam int unsigned IRQ_THRESHOLD = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_DRAINED = 2;
  localparam int unsigned IRQ_LINK = 3;
  localparam int unsigned IRQ_SOURCES = 4;

  localparam int unsigned LOG_SIZE_MIN = 4;
  localparam int unsigned LOG_SIZE_MAX = 16;

  // counter numbers of rp_csr_perf
  localparam logic [3:0] COUNTER_TIME = 4'd0;
  localparam logic [3:0] COUNTER_PERF_FIRST = 4'd1;
  localparam logic [3:0] COUNTER_PERF_LINK = 4'd11;

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------

  // Ready stays low while reset is asserted and through the first edge after
  // it, because it is derived from this flop.
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  logic          aw_held_q;
  logic          w_held_q;
  logic          b_valid_q;
  logic [AW-1:2] wr_addr_q;
  logic [DW-1:0] wr_data_q;
  logic [   3:0] wr_strb_q;
  logic          aw_ready;
  logic          w_ready;
  logic          aw_take;
  logic          w_take;
  logic          wr_do;

  assign aw_ready = live_q && !aw_held_q && !b_valid_q;
  assign w_ready  = live_q && !w_held_q && !b_valid_q;
  assign aw_take  = aw_ready && csr_req_i.aw_valid;
  assign w_take   = w_ready && csr_req_i.w_valid;
  assign wr_do    = aw_held_q && w_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
      wr_strb_q <= '0;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
        wr_addr_q <= csr_req_i.aw_addr[AW-1:2];
      end else if (wr_do) begin
        aw_held_q <= 1'b0;
      end

      if (w_take) begin
        w_held_q  <= 1'b1;
        wr_data_q <= csr_req_i.w_data;
        wr_strb_q <= csr_req_i.w_strb;
      end else if (wr_do) begin
        w_held_q <= 1'b0;
      end

      if (wr_do) begin
        b_valid_q <= 1'b1;
      end else if (csr_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------

  logic [DW-1:0] wr_mask;
  logic [DW-1:0] wr_ones;
  logic [AW-1:0] wr_word;
  logic          wr_any;

  for (genvar lane = 0; lane < DW / 8; lane++) begin : g_mask
    assign wr_mask[lane*8+:8] = {8{wr_strb_q[lane]}};
  end

  assign wr_ones = wr_data_q & wr_mask;
  assign wr_word = {wr_addr_q, 2'b00};
  assign wr_any  = wr_do && (wr_strb_q != '0);

  logic wr_ctrl;
  logic wr_cmd_base_lo;
  logic wr_cmd_base_hi;
  logic wr_cmd_size;
  logic wr_cmd_prod;
  logic wr_cpl_base_lo;
  logic wr_cpl_base_hi;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_irq_thresh;
  logic wr_ecc_corr;
  logic wr_ecc_uncorr;
  logic wr_ecc_inject;
  logic wr_perf_ctrl;

  assign wr_ctrl        = wr_any && (wr_word == REG_CTRL);
  assign wr_cmd_base_lo = wr_any && (wr_word == REG_CMD_BASE_LO);
  assign wr_cmd_base_hi = wr_any && (wr_word == REG_CMD_BASE_HI);
  assign wr_cmd_size    = wr_any && (wr_word == REG_CMD_SIZE);
  assign wr_cmd_prod    = wr_any && (wr_word == REG_CMD_PROD);
  assign wr_cpl_base_lo = wr_any && (wr_word == REG_CPL_BASE_LO);
  assign wr_cpl_base_hi = wr_any && (wr_word == REG_CPL_BASE_HI);
  assign wr_irq_status  = wr_any && (wr_word == REG_IRQ_STATUS);
  assign wr_irq_enable  = wr_any && (wr_word == REG_IRQ_ENABLE);
  assign wr_irq_thresh  = wr_any && (wr_word == REG_IRQ_THRESH);
  assign wr_ecc_corr    = wr_any && (wr_word == REG_ECC_CORR);
  assign wr_ecc_uncorr  = wr_any && (wr_word == REG_ECC_UNCORR);
  assign wr_ecc_inject  = wr_any && (wr_word == REG_ECC_INJECT);
  assign wr_perf_ctrl   = wr_any && (wr_word == REG_PERF_CTRL);

  // ---------------------------------------------------------------------------
  // Ring configuration
  // ---------------------------------------------------------------------------

  logic        enable_q;
  logic        halt_q;
  logic        halt_at_en_q;
  logic        resume_q;
  logic [63:6] cmd_base_q;
  logic [ 4:0] cmd_size_q;
  logic [31:0] cmd_prod_q;
  logic [63:4] cpl_base_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      halt_q       <= 1'b0;
      halt_at_en_q <= 1'b0;
      resume_q     <= 1'b0;
      cmd_base_q <= '0;
      cmd_size_q <= '0;
      cmd_prod_q <= '0;
      cpl_base_q <= '0;
    end else begin
      // RESUME acts only on a stopped fetch.
      resume_q <= wr_ctrl && wr_ones[2] && cmd_status_i.fetch_error;

      if (wr_ctrl) begin
        {halt_q, enable_q} <= ({halt_q, enable_q} & ~wr_mask[1:0]) | wr_ones[1:0];
        halt_at_en_q       <= (halt_at_en_q & ~wr_mask[3]) | wr_ones[3];
      end
      if (wr_cmd_prod) begin
        cmd_prod_q <= (cmd_prod_q & ~wr_mask) | wr_ones;
      end

      // The ring geometry is frozen while the ring is enabled.
      if (!enable_q) begin
        if (wr_cmd_base_lo) begin
          cmd_base_q[31:6] <= (cmd_base_q[31:6] & ~wr_mask[31:6]) | wr_ones[31:6];
        end
        if (wr_cmd_base_hi) begin
          cmd_base_q[63:32] <= (cmd_base_q[63:32] & ~wr_mask) | wr_ones;
        end
        if (wr_cmd_size) begin
          cmd_size_q <= (cmd_size_q & ~wr_mask[4:0]) | wr_ones[4:0];
        end
        if (wr_cpl_base_lo) begin
          cpl_base_q[31:4] <= (cpl_base_q[31:4] & ~wr_mask[31:4]) | wr_ones[31:4];
        end
        if (wr_cpl_base_hi) begin
          cpl_base_q[63:32] <= (cpl_base_q[63:32] & ~wr_mask) | wr_ones;
        end
      end
    end
  end

  logic [4:0] cmd_log_size;

  always_comb begin
    if (cmd_size_q < 5'(LOG_SIZE_MIN)) begin
      cmd_log_size = 5'(LOG_SIZE_MIN);
    end else if (cmd_size_q > 5'(LOG_SIZE_MAX)) begin
      cmd_log_size = 5'(LOG_SIZE_MAX);
    end else begin
      cmd_log_size = cmd_size_q;
    end
  end

  always_comb begin
    ring_o              = '0;
    ring_o.enable       = enable_q;
    ring_o.halt         = halt_q;
    ring_o.resume       = resume_q;
    ring_o.cmd_base     = {cmd_base_q, 6'b0};
    ring_o.cmd_log_size = cmd_log_size;
    ring_o.cmd_prod     = cmd_prod_q;
    ring_o.cpl_base     = {cpl_base_q, 4'b0};
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  logic [IRQ_SOURCES-1:0] irq_status_q;
  logic [IRQ_SOURCES-1:0] irq_enable_q;
  logic [           15:0] irq_thresh_q;
  logic [           15:0] retire_count_q;
  logic                   fetch_error_q;
  logic                   drained_q;
  logic                   irq_q;
  logic [IRQ_SOURCES-1:0] irq_set;
  logic [IRQ_SOURCES-1:0] irq_status_next;
  logic [IRQ_SOURCES-1:0] irq_enable_next;
  logic [           15:0] retire_count_next;
  logic                   threshold_hit;
  logic                   link_event;

  always_comb begin
    retire_count_next = retire_count_q;
    threshold_hit     = 1'b0;
    if (wr_irq_thresh) begin
      retire_count_next = '0;
    end else if (cmd_status_i.retire_pulse && (irq_thresh_q != '0)) begin
      if (retire_count_q + 16'd1 >= irq_thresh_q) begin
        retire_count_next = '0;
        threshold_hit     = 1'b1;
      end else begin
        retire_count_next = retire_count_q + 16'd1;
      end
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_THRESHOLD] = threshold_hit;
    irq_set[IRQ_ERROR]     = (cmd_status_i.retire_pulse && cmd_status_i.retire_error)
                           || (cmd_status_i.fetch_error && !fetch_error_q);
    irq_set[IRQ_DRAINED] = cmd_status_i.drained && !drained_q;
    irq_set[IRQ_LINK]    = link_event;
  end

  // A source event wins over a clear in the same cycle.
  assign irq_status_next   = (irq_status_q & ~(wr_irq_status ? wr_ones[IRQ_SOURCES-1:0] : '0))
                           | irq_set;
  assign irq_enable_next   = wr_irq_enable
                           ? (irq_enable_q & ~wr_mask[IRQ_SOURCES-1:0]) | wr_ones[IRQ_SOURCES-1:0]
                           : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      irq_thresh_q   <= '0;
      retire_count_q <= '0;
      fetch_error_q  <= 1'b0;
      drained_q      <= 1'b0;
      irq_q          <= 1'b0;
    end else begin
      irq_status_q   <= irq_status_next;
      irq_enable_q   <= irq_enable_next;
      retire_count_q <= retire_count_next;
      fetch_error_q  <= cmd_status_i.fetch_error;
      drained_q      <= cmd_status_i.drained;
      irq_q          <= |(irq_status_next & irq_enable_next);
      if (wr_irq_thresh) begin
        irq_thresh_q <= (irq_thresh_q & ~wr_mask[15:0]) | wr_ones[15:0];
      end
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // ECC counters and injection
  // ---------------------------------------------------------------------------

  logic [31:0] ecc_corr_count;
  logic [31:0] ecc_uncorr_count;
  logic        arm_single_q;
  logic        arm_double_q;
  logic [ 5:0] inject_bank_q;

  // A write restarts the count, and an event in that cycle is counted. The
  // counters are segmented because a flat 32-bit saturating increment misses
  // the clock period.
  rp_csr_count #(
      .WIDTH   (32),
      .SATURATE(1'b1)
  ) u_ecc_corr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .load_i      (wr_ecc_corr),
      .load_value_i(32'(ecc_corr_i)),
      .inc_i       (ecc_corr_i),
      .value_o     (ecc_corr_count)
  );

  rp_csr_count #(
      .WIDTH   (32),
      .SATURATE(1'b1)
  ) u_ecc_uncorr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .load_i      (wr_ecc_uncorr),
      .load_value_i(32'(ecc_uncorr_i)),
      .inc_i       (ecc_uncorr_i),
      .value_o     (ecc_uncorr_count)
  );

  // The scratchpad consumes both arm bits with one done pulse. A write in
  // that cycle is a new request and is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_single_q  <= 1'b0;
      arm_double_q  <= 1'b0;
      inject_bank_q <= '0;
    end else if (wr_ecc_inject) begin
      {arm_double_q, arm_single_q} <= ({arm_double_q, arm_single_q} & ~wr_mask[1:0]) | wr_ones[1:0];
      inject_bank_q <= (inject_bank_q & ~wr_mask[13:8]) | wr_ones[13:8];
    end else if (ecc_inject_done_i) begin
      arm_single_q <= 1'b0;
      arm_double_q <= 1'b0;
    end
  end

  always_comb begin
    ecc_inject_o            = '0;
    ecc_inject_o.arm_single = arm_single_q;
    ecc_inject_o.arm_double = arm_double_q;
    ecc_inject_o.bank       = 8'(inject_bank_q);
  end

  assign perf_clear_o = wr_perf_ctrl && wr_ones[0];

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  logic          ar_held_q;
  logic          r_valid_q;
  logic [AW-1:2] rd_addr_q;
  logic [DW-1:0] r_data_q;
  logic          ar_ready;
  logic          ar_take;
  logic [AW-1:0] rd_word;
  logic [DW-1:0] rd_value;

  assign ar_ready = live_q && !ar_held_q && !r_valid_q;
  assign ar_take  = ar_ready && csr_req_i.ar_valid;
  assign rd_word  = {rd_addr_q, 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      r_valid_q <= 1'b0;
      rd_addr_q <= '0;
      r_data_q  <= '0;
    end else begin
      if (ar_take) begin
        ar_held_q <= 1'b1;
        rd_addr_q <= csr_req_i.ar_addr[AW-1:2];
      end else if (ar_held_q) begin
        ar_held_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_data_q  <= rd_value;
      end else if (csr_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tile link
  // ---------------------------------------------------------------------------

  logic          link_rd_hit;
  logic [DW-1:0] link_rd_data;

  rp_csr_link u_link (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_i        (wr_any),
      .wr_addr_i   (wr_word),
      .wr_mask_i   (wr_mask),
      .wr_ones_i   (wr_ones),
      .halt_at_en_i(halt_at_en_q),
      .rd_addr_i   (rd_word),
      .rd_hit_o    (link_rd_hit),
      .rd_data_o   (link_rd_data),
      .status_i    (link_status_i),
      .seq_next_i  (seq_next_i),
      .cfg_o       (link_cfg_o),
      .event_o     (link_event)
  );

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------

  logic [CFG.sets-1:0] set_valid;
  logic                counter_hit_q;

  for (genvar set = 0; set < CFG.sets; set++) begin : g_set_valid
    assign set_valid[set] = set_info_i[set].valid;
  end

  // TIME is counter 0 and PERF counter k is counter k + 1. The counter is
  // decoded when the address is taken, so the HI latch enable in the next
  // cycle comes straight from flops.
  function automatic logic [4:0] counter_decode(logic [AW-1:2] addr);
    logic [AW-1:0] word;
    word = {addr, 2'b00};
    if ((word == REG_TIME_LO) || (word == REG_TIME_HI)) begin
      return {1'b1, COUNTER_TIME};
    end else if ((word >= REG_PERF_FIRST) && (word <= REG_PERF_LAST)) begin
      return {1'b1, 4'(word[AW-1:3] - REG_PERF_FIRST[AW-1:3]) + COUNTER_PERF_FIRST};
    end else if ((word == REG_PERF_LINK_LO) || (word == REG_PERF_LINK_HI)) begin
      return {1'b1, COUNTER_PERF_LINK};
    end
    return '0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_hit_q <= 1'b0;
      counter_sel_o <= '0;
    end else if (ar_take) begin
      {counter_hit_q, counter_sel_o} <= counter_decode(csr_req_i.ar_addr[AW-1:2]);
    end
  end

  assign counter_hi_o = rd_word[2];
  assign counter_rd_o = ar_held_q && counter_hit_q;

  always_comb begin
    rd_value = '0;
    unique case (rd_word)
      REG_ID:              rd_value = ID_VALUE;
      REG_VERSION:         rd_value = VERSION_VALUE;
      REG_BUILD:           rd_value = BUILD_VALUE;
      REG_GEOMETRY:        rd_value = GEOMETRY_VALUE;
      REG_CTRL:            rd_value = {28'b0, halt_at_en_q, 1'b0, halt_q, enable_q};
      REG_STATUS: begin
        rd_value[0]    = cmd_status_i.idle;
        rd_value[1]    = cmd_status_i.fetch_error;
        rd_value[2]    = cmd_status_i.in_flight != '0;
        rd_value[3]    = cmd_status_i.drained;
        rd_value[8+:RP_CTX_COUNT_W] = cmd_status_i.in_flight;
      end
      REG_CMD_BASE_LO:     rd_value = {cmd_base_q[31:6], 6'b0};
      REG_CMD_BASE_HI:     rd_value = cmd_base_q[63:32];
      REG_CMD_SIZE:        rd_value = {27'b0, cmd_size_q};
      REG_CMD_PROD:        rd_value = cmd_prod_q;
      REG_RETIRED:         rd_value = cmd_status_i.retired;
      REG_FETCH_ERR_INDEX: rd_value = cmd_status_i.fetch_err_index;
      REG_CPL_BASE_LO:     rd_value = {cpl_base_q[31:4], 4'b0};
      REG_CPL_BASE_HI:     rd_value = cpl_base_q[63:32];
      REG_IRQ_STATUS:      rd_value = DW'(irq_status_q);
      REG_IRQ_ENABLE:      rd_value = DW'(irq_enable_q);
      REG_IRQ_THRESH:      rd_value = {16'b0, irq_thresh_q};
      REG_ECC_CORR:        rd_value = ecc_corr_count;
      REG_ECC_UNCORR:      rd_value = ecc_uncorr_count;
      REG_ECC_INJECT:      rd_value = {18'b0, inject_bank_q, 6'b0, arm_double_q, arm_single_q};
      REG_SET_VALID:       rd_value = 32'(set_valid);
      default: begin
        if (counter_hit_q) begin
          rd_value = counter_data_i;
        end
        if (link_rd_hit) begin
          rd_value = link_rd_data;
        end
        for (int set = 0; set < CFG.sets; set++) begin
          if (rd_word == REG_SET_INFO + AW'(4 * set)) begin
            rd_value[4:0]   = set_info_i[set].log_n;
            rd_value[15:8]  = set_info_i[set].q_count;
            rd_value[23:16] = set_info_i[set].p_count;
            rd_value[31:24] = set_info_i[set].a_count;
          end
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Response ports
  // ---------------------------------------------------------------------------

  always_comb begin
    csr_rsp_o          = '0;
    csr_rsp_o.aw_ready = aw_ready;
    csr_rsp_o.w_ready  = w_ready;
    csr_rsp_o.b_valid  = b_valid_q;
    csr_rsp_o.b_resp   = 2'b00;
    csr_rsp_o.ar_ready = ar_ready;
    csr_rsp_o.r_valid  = r_valid_q;
    csr_rsp_o.r_data   = r_data_q;
    csr_rsp_o.r_resp   = 2'b00;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  no_ready_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !(csr_rsp_o.aw_ready || csr_rsp_o.w_ready || csr_rsp_o.ar_ready));

  b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_rsp_o.b_valid && !csr_req_i.b_ready |=> csr_rsp_o.b_valid);

  r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_rsp_o.r_valid && !csr_req_i.r_ready |=> csr_rsp_o.r_valid && $stable(
      csr_rsp_o.r_data
  ));

  one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_take |-> !aw_held_q && !b_valid_q);

  one_write_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_take |-> !w_held_q && !b_valid_q);

  one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_take |-> !ar_held_q && !r_valid_q);

  write_then_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_do |=> b_valid_q && !aw_held_q && !w_held_q);

  host_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_req_i.aw_valid && !aw_ready |=> csr_req_i.aw_valid && $stable(
      csr_req_i.aw_addr
  ));

  host_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_req_i.w_valid && !w_ready |=> csr_req_i.w_valid && $stable(
      csr_req_i.w_data
  ));

  host_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_req_i.ar_valid && !ar_ready |=> csr_req_i.ar_valid && $stable(
      csr_req_i.ar_addr
  ));

  resume_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_o.resume |=> !ring_o.resume);
`endif

endmodule
