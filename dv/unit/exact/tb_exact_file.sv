// =============================================================================
// tb_exact_file.sv : file-driven exactness count of the conversion path
// =============================================================================

module tb_exact_file #(
    parameter int unsigned CFG_SEL = 4
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned WORD_BITS = (CFG_SEL == 5) ? 32 : 64;
  localparam int unsigned BANKS     = (CFG_SEL == 5) ? 4 : 8;
  localparam int unsigned ROW_BITS  = BANKS * 128;
  localparam int unsigned ROW_COEFS = ROW_BITS / WORD_BITS;
  localparam int unsigned MAX_STEPS = 1024;
  localparam int unsigned MAX_CONV  = 4096;
  localparam int unsigned SET       = 2;
  localparam int unsigned FIELDS    = 10;

  // step kinds of the program files
  localparam int unsigned STEP_CONV  = 1;
  localparam int unsigned STEP_BOP   = 2;
  localparam int unsigned STEP_LOP   = 3;
  localparam int unsigned STEP_DRAIN = 4;

  // ---------------------------------------------------------------------------
  // Path
  // ---------------------------------------------------------------------------

  logic                        clk = 1'b0;
  logic                        rst_n;
  logic                        wr_valid;
  logic                        wr_conv_valid;
  logic [                 2:0] wr_set;
  logic [rp_pkg::RP_CTX_W-1:0] wr_ctx;
  logic                        wr_slot;
  logic [                12:0] wr_index;
  logic [                63:0] wr_data;
  logic                        bop_valid;
  logic [                 3:0] bop_op;
  logic [rp_pkg::RP_CTX_W-1:0] bop_ctx;
  logic [                 6:0] bop_level;
  logic [                 6:0] bop_p_count;
  logic [                 6:0] bop_q_count;
  logic [                 6:0] bop_a_count;
  logic [                 5:0] bop_lift_e;
  logic [                 7:0] bop_slot;
  logic [                15:0] bop_src_row;
  logic [                15:0] bop_aux_row;
  logic [                15:0] bop_dst_row;
  logic                        bop_ready;
  logic [                31:0] bop_dones;
  logic                        lop_valid;
  logic [                 3:0] lop_op;
  logic [rp_pkg::RP_CTX_W-1:0] lop_ctx;
  logic [                 5:0] lop_prime;
  logic [                15:0] lop_src_a;
  logic [                15:0] lop_src_b;
  logic [                15:0] lop_dst;
  logic                        lop_lookup;
  logic [                63:0] lop_constant;
  logic                        lop_ready;
  logic [                31:0] lop_dones;
  logic [                31:0] errors;
  logic [                 6:0] stall_percent;
  logic [                31:0] cycles;
  /* verilator lint_off UNUSEDSIGNAL */  // geometry outputs are checked once
  logic [                31:0] accesses;
  logic [                 7:0] word_bits;
  logic [                 7:0] lanes;
  logic [                 7:0] banks;
  logic [                15:0] model_rows;
  logic                        has_rescale;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [                 4:0] log_n;

  always #5 clk = ~clk;

  tb_exact #(
      .CFG_SEL(CFG_SEL)
  ) u_path (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wr_valid_i     (wr_valid),
      .wr_conv_valid_i(wr_conv_valid),
      .wr_set_i       (wr_set),
      .wr_ctx_i       (wr_ctx),
      .wr_slot_i      (wr_slot),
      .wr_index_i     (wr_index),
      .wr_data_i      (wr_data),
      .bop_valid_i    (bop_valid),
      .bop_op_i       (bop_op),
      .bop_ctx_i      (bop_ctx),
      .bop_set_i      (3'(SET)),
      .bop_log_n_i    (log_n),
      .bop_level_i    (bop_level),
      .bop_p_count_i  (bop_p_count),
      .bop_q_count_i  (bop_q_count),
      .bop_a_count_i  (bop_a_count),
      .bop_lift_e_i   (bop_lift_e),
      .bop_slot_i     (bop_slot),
      .bop_src_row_i  (bop_src_row),
      .bop_aux_row_i  (bop_aux_row),
      .bop_dst_row_i  (bop_dst_row),
      .bop_ready_o    (bop_ready),
      .bop_dones_o    (bop_dones),
      .lop_valid_i    (lop_valid),
      .lop_op_i       (lop_op),
      .lop_ctx_i      (lop_ctx),
      .lop_set_i      (3'(SET)),
      .lop_prime_i    (lop_prime),
      .lop_log_n_i    (log_n),
      .lop_src_a_i    (lop_src_a),
      .lop_src_b_i    (lop_src_b),
      .lop_dst_i      (lop_dst),
      .lop_lookup_i   (lop_lookup),
      .lop_constant_i (lop_constant),
      .lop_ready_o    (lop_ready),
      .lop_dones_o    (lop_dones),
      .errors_o       (errors),
      .stall_percent_i(stall_percent),
      .cycles_o       (cycles),
      .accesses_o     (accesses),
      .word_bits_o    (word_bits),
      .lanes_o        (lanes),
      .banks_o        (banks),
      .rows_o         (model_rows),
      .has_rescale_o  (has_rescale)
  );

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------

  // A drain that outlasts its limit fails in the main sequence. The watchdog catches
  // a hang anywhere else, such as a handshake that is never taken: it fails the run
  // after watchdog_limit cycles without a handshake or a completion.
  longint unsigned        watchdog_limit = 1_000_000;
  longint unsigned        idle_cycles = 0;
  int unsigned            progress = 0;
  int unsigned            progress_seen = 0;
  logic            [31:0] bop_dones_seen = '0;
  logic            [31:0] lop_dones_seen = '0;

  always @(posedge clk) begin
    if (progress != progress_seen || bop_dones != bop_dones_seen || lop_dones != lop_dones_seen) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
    end
    progress_seen  <= progress;
    bop_dones_seen <= bop_dones;
    lop_dones_seen <= lop_dones;
    if (idle_cycles > watchdog_limit) begin
      $fatal(1, "watchdog: no handshake or completion in %0d cycles", watchdog_limit);
    end
  end

  // ---------------------------------------------------------------------------
  // Files
  // ---------------------------------------------------------------------------

  string              dir;
  string              kind;
  string              basis_name;
  int                 prog_fd;
  int                 src_fd;
  int                 out_fd;
  int unsigned        polys;
  int unsigned        src_limbs;
  int unsigned        out_limbs;
  int unsigned        src_row;
  int unsigned        dst_row;
  int unsigned        rows_limb;
  int unsigned        step_count;
  int unsigned        conv_count;
  int unsigned        step_kind  [MAX_STEPS];
  logic        [63:0] step_field [MAX_STEPS] [FIELDS];
  logic        [63:0] conv_words [ MAX_CONV];
  logic        [63:0] basis_words[     8192];
  int unsigned        bops;
  int unsigned        lops;
  int unsigned        ctx;

  task automatic open_or_fail(output int fd, input string name, input string mode);
    fd = $fopen(name, mode);
    if (fd == 0) begin
      $fatal(1, "cannot open %s", name);
    end
  endtask

  task automatic read_program();
    int                 fields;
    int unsigned        value  [10];
    logic        [63:0] word;
    open_or_fail(prog_fd, {dir, "/", kind, ".prog"}, "r");
    fields = $fscanf(
        prog_fd,
        "%h %h %h %h %h %h %h %h %h\n",
        value[0],
        value[1],
        value[2],
        value[3],
        value[4],
        value[5],
        value[6],
        value[7],
        value[8]
    );
    if (fields != 9) begin
      $fatal(1, "%s.prog: header has %0d fields", kind, fields);
    end
    polys      = value[0];
    src_limbs  = value[1];
    out_limbs  = value[2];
    src_row    = value[3];
    dst_row    = value[4];
    rows_limb  = value[5];
    log_n      = 5'(value[6]);
    step_count = value[7];
    conv_count = value[8];
    if (step_count > MAX_STEPS || conv_count > MAX_CONV) begin
      $fatal(1, "%s.prog: %0d steps and %0d conversion words exceed the testbench", kind,
             step_count, conv_count);
    end
    if (rows_limb * ROW_COEFS != (1 << log_n)) begin
      $fatal(1, "%s.prog: %0d rows of %0d coefficients per limb at N = 2^%0d", kind, rows_limb,
             ROW_COEFS, log_n);
    end
    for (int unsigned step = 0; step < step_count; step++) begin
      fields = $fscanf(
          prog_fd,
          "%h %h %h %h %h %h %h %h %h %h %h\n",
          step_kind[step],
          step_field[step][0],
          step_field[step][1],
          step_field[step][2],
          step_field[step][3],
          step_field[step][4],
          step_field[step][5],
          step_field[step][6],
          step_field[step][7],
          step_field[step][8],
          step_field[step][9]
      );
      if (fields != FIELDS + 1) begin
        $fatal(1, "%s.prog: step %0d has %0d fields", kind, step, fields);
      end
    end
    for (int unsigned index = 0; index < conv_count; index++) begin
      if ($fscanf(prog_fd, "%h\n", word) != 1) begin
        $fatal(1, "%s.prog: conversion word %0d missing", kind, index);
      end
      conv_words[index] = word;
    end
    $fclose(prog_fd);
  endtask

  task automatic read_basis();
    int          fd;
    logic [63:0] word;
    open_or_fail(fd, {dir, "/", basis_name}, "r");
    for (int unsigned index = 0; index < 8192; index++) begin
      if ($fscanf(fd, "%h\n", word) != 1) begin
        $fatal(1, "%s: word %0d missing", basis_name, index);
      end
      basis_words[index] = word;
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Scratchpad image
  // ---------------------------------------------------------------------------

  task automatic load_source(input int unsigned poly);
    logic [ROW_BITS-1:0] row;
    logic [        63:0] value;
    for (int unsigned line = 0; line < src_limbs * rows_limb; line++) begin
      row = '0;
      for (int unsigned position = 0; position < ROW_COEFS; position++) begin
        if ($fscanf(src_fd, "%h\n", value) != 1) begin
          $fatal(1, "%s.src: polynomial %0d ends at row %0d", kind, poly, line);
        end
        row[position*WORD_BITS+:WORD_BITS] = WORD_BITS'(value);
      end
      u_path.mem[src_row+line] = row;
    end
  endtask

  task automatic dump_result();
    logic [ROW_BITS-1:0] row;
    for (int unsigned line = 0; line < out_limbs * rows_limb; line++) begin
      row = u_path.mem[dst_row+line];
      for (int unsigned position = 0; position < ROW_COEFS; position++) begin
        $fwrite(out_fd, "%h\n", row[position*WORD_BITS+:WORD_BITS]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  // Inputs change on the falling edge and ready is sampled 1 ns later, so the
  // handshake completes on the rising edge that follows a sampled ready.
  task automatic broadcast_basis();
    for (int unsigned index = 0; index < 8192; index++) begin
      wr_valid      = 1'b1;
      wr_conv_valid = 1'b0;
      wr_set        = 3'(SET);
      wr_slot       = 1'b0;
      wr_ctx        = rp_pkg::RP_CTX_W'($urandom_range(7));
      wr_index      = 13'(index);
      wr_data       = basis_words[index];
      @(negedge clk);
    end
    wr_valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // A table broadcast writes words first to first + count - 1 of the program into the
  // slot from index 0, as the table reader numbers the words of each part it reads.
  task automatic broadcast_table(input logic [63:0] field[FIELDS], input int unsigned slot_ctx);
    int unsigned first;
    int unsigned count;
    first = 32'(field[1]);
    count = 32'(field[2]);
    if (first + count > conv_count) begin
      $fatal(1, "%s.prog: table words %0d to %0d past the %0d given", kind, first, first + count - 1,
             conv_count);
    end
    for (int unsigned index = 0; index < count; index++) begin
      wr_valid      = 1'b0;
      wr_conv_valid = 1'b1;
      wr_set        = 3'(SET);
      wr_slot       = field[0][0];
      wr_ctx        = rp_pkg::RP_CTX_W'(slot_ctx);
      wr_index      = 13'(index);
      wr_data       = conv_words[first+index];
      @(negedge clk);
    end
    wr_conv_valid = 1'b0;
    wr_slot       = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  task automatic send_bop(input logic [63:0] field[FIELDS]);
    bop_op      = 4'(field[0]);
    bop_ctx     = rp_pkg::RP_CTX_W'(ctx);
    bop_level   = 7'(field[1]);
    bop_p_count = 7'(field[2]);
    bop_q_count = 7'(field[3]);
    bop_src_row = 16'(field[4]);
    bop_aux_row = 16'(field[5]);
    bop_dst_row = 16'(field[6]);
    bop_a_count = 7'(field[7]);
    bop_lift_e  = 6'(field[8]);
    bop_slot    = 8'(field[9]);
    bop_valid   = 1'b1;
    forever begin
      #1;
      if (bop_ready) begin
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    bop_valid = 1'b0;
    bops++;
    progress++;
  endtask

  task automatic send_lop(input logic [63:0] field[FIELDS]);
    lop_op       = 4'(field[0]);
    lop_ctx      = rp_pkg::RP_CTX_W'(ctx);
    lop_prime    = 6'(field[1]);
    lop_src_a    = 16'(field[2]);
    lop_src_b    = 16'(field[3]);
    lop_dst      = 16'(field[4]);
    lop_lookup   = field[5][0];
    lop_constant = field[6];
    lop_valid    = 1'b1;
    forever begin
      #1;
      if (lop_ready) begin
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    lop_valid = 1'b0;
    lops++;
    progress++;
  endtask

  task automatic drain(input longint unsigned limit);
    longint unsigned waited = 0;
    while (bop_dones < bops || lop_dones < lops) begin
      if (waited > limit) begin
        $fatal(
            1,
            "%s: %0d of %0d conversion and %0d of %0d lane micro-operations done after %0d cycles",
            kind, bop_dones, bops, lop_dones, lops, limit);
      end
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    if (errors != 0) begin
      $fatal(1, "%s: %0d error reports from the conversion path", kind, errors);
    end
    progress++;
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned     seed;
    int unsigned     stall;
    longint unsigned start;

    if (!$value$plusargs("dir=%s", dir) || !$value$plusargs("kind=%s", kind)) begin
      $fatal(1, {"usage: +dir=FOLDER +kind=COMMAND [+basis=FILE] [+seed=N] [+stall=PERCENT]",
                 " [+watchdog=CYCLES]"});
    end
    if (!$value$plusargs("basis=%s", basis_name)) begin
      basis_name = "basis.hex";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("stall=%d", stall)) begin
      stall = 10;
    end
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($urandom(seed));

    read_basis();
    read_program();
    open_or_fail(src_fd, {dir, "/", kind, ".src"}, "r");
    open_or_fail(out_fd, {dir, "/", kind, ".out"}, "w");

    // reset and idle inputs
    rst_n         = 1'b0;
    wr_valid      = 1'b0;
    wr_conv_valid = 1'b0;
    wr_set        = '0;
    wr_ctx        = '0;
    wr_slot       = 1'b0;
    wr_index      = '0;
    wr_data       = '0;
    bop_valid     = 1'b0;
    bop_op        = '0;
    bop_ctx       = '0;
    bop_level     = '0;
    bop_p_count   = '0;
    bop_q_count   = '0;
    bop_a_count   = '0;
    bop_lift_e    = '0;
    bop_slot      = '0;
    bop_src_row   = '0;
    bop_aux_row   = '0;
    bop_dst_row   = '0;
    lop_valid     = 1'b0;
    lop_op        = '0;
    lop_ctx       = '0;
    lop_prime     = '0;
    lop_src_a     = '0;
    lop_src_b     = '0;
    lop_dst       = '0;
    lop_lookup    = 1'b0;
    lop_constant  = '0;
    stall_percent = 7'(stall);
    bops          = 0;
    lops          = 0;
    ctx           = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (32'(word_bits) != WORD_BITS || 32'(banks) != BANKS) begin
      $fatal(1, "path has %0d-bit words and %0d banks, the testbench %0d and %0d", word_bits,
             banks, WORD_BITS, BANKS);
    end
    if (dst_row + out_limbs * rows_limb > 32'(model_rows)) begin
      $fatal(1, "%s: the output rows end past the %0d rows of the scratchpad model", kind,
             model_rows);
    end

    broadcast_basis();
    start = 64'(cycles);

    for (int unsigned poly = 0; poly < polys; poly++) begin
      load_source(poly);
      for (int unsigned step = 0; step < step_count; step++) begin
        case (step_kind[step])
          STEP_CONV:  broadcast_table(step_field[step], ctx);
          STEP_BOP:   send_bop(step_field[step]);
          STEP_LOP:   send_lop(step_field[step]);
          STEP_DRAIN: drain(step_field[step][0]);
          default:    $fatal(1, "%s.prog: step %0d has kind %0d", kind, step, step_kind[step]);
        endcase
      end
      dump_result();
      ctx = (ctx + 1) % 8;
    end

    $fclose(src_fd);
    $fclose(out_fd);
    $display("exact_count: %s %0d polynomials, %0d cycles from the first command, %0d in all",
             kind, polys, 64'(cycles) - start, cycles);
    $finish;
  end

endmodule
