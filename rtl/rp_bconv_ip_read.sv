// =============================================================================
// rp_bconv_ip_read.sv : inner-product read sequence of one block
// =============================================================================

module rp_bconv_ip_read (
    input  logic                                                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                            start_i,
    input  logic                         [            rp_pkg::RP_ROW_W-1:0] start_row_i,
    input  logic                                                            step_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the fields of the other modes
    input  rp_bconv_pkg::rp_bconv_pass_t                                    pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         [                             3:0] limb_shift_i,
    output logic                         [            rp_pkg::RP_ROW_W-1:0] row_o,
    output logic                         [rp_bconv_pkg::RP_BCONV_IDX_W-1:0] entry_o,
    output logic                                                            key_o,
    output logic                                                            last_o
);

  import rp_pkg::*;
  import rp_bconv_pkg::*;

  typedef logic [RP_ROW_W-1:0] row_t;
  typedef logic [RP_BCONV_IDX_W-1:0] index_t;

  typedef enum logic [1:0] {
    IP_DIGIT,
    IP_KEY0,
    IP_KEY1,
    IP_SUM
  } ip_phase_e;

  // A block reads its digits, the keys of half 0, the keys of half 1 and then
  // the partial sums. base_q holds the limb row of the next read, so the read
  // address is one add, and window slots wrap by compare instead of a modulo.
  // A paired pass keeps both halves in the window at aux_row: half 0 on the
  // even slots from slot, half 1 on the odd slots from slot + 1, so each half
  // steps by two and the window is even.
  ip_phase_e       phase_q;
  index_t          index_q;
  logic      [7:0] slot_q;
  row_t            base_q;
  logic            phase_last;
  logic      [7:0] slot_wrap;
  logic      [7:0] slot_next;
  logic      [7:0] half1_slot;
  row_t            half1_base;
  row_t            key_base_next;
  ip_phase_e       phase_next;
  row_t            base_next;

  assign phase_last = (phase_q == IP_SUM) ? index_q[0] : (index_q == pass_i.src_count - 1'b1);
  assign last_o = phase_last && ((phase_q == IP_SUM) || ((phase_q == IP_KEY1) && !pass_i.partial));
  assign entry_o = (phase_q inside {IP_KEY1, IP_SUM}) ? pass_i.src_count + index_q : index_q;
  assign key_o = (phase_q inside {IP_KEY0, IP_KEY1});
  assign row_o = base_q;
  assign half1_slot = {pass_i.slot[7:1], pass_i.slot[0] | pass_i.pair};
  assign half1_base = pass_i.pair ? pass_i.aux_row : pass_i.aux2_row;

  always_comb begin
    if (!pass_i.pair) begin
      slot_wrap = (slot_q == pass_i.window - 1'b1) ? '0 : slot_q + 1'b1;
    end else if (slot_q >= pass_i.window - 8'd2) begin
      slot_wrap = slot_q + 8'd2 - pass_i.window;
    end else begin
      slot_wrap = slot_q + 8'd2;
    end
  end

  // ---------------------------------------------------------------------------
  // Next read
  // ---------------------------------------------------------------------------

  always_comb begin
    slot_next     = slot_wrap;
    key_base_next = half1_base;
    phase_next    = phase_q;
    unique case (phase_q)
      IP_DIGIT: begin
        slot_next     = pass_i.slot;
        key_base_next = pass_i.aux_row;
        if (phase_last) begin
          phase_next = IP_KEY0;
        end
      end
      IP_KEY0: begin
        if (phase_last) begin
          slot_next  = half1_slot;
          phase_next = IP_KEY1;
        end else begin
          key_base_next = pass_i.aux_row;
        end
      end
      IP_KEY1: begin
        if (phase_last) begin
          phase_next = pass_i.partial ? IP_SUM : IP_DIGIT;
        end
      end
      default: begin
        if (phase_last) begin
          phase_next = IP_DIGIT;
        end
      end
    endcase

    if (last_o) begin
      base_next = pass_i.src_row;
    end else if (phase_next == IP_DIGIT) begin
      base_next = base_q + pass_i.src_step;
    end else if (phase_next == IP_SUM) begin
      base_next = (phase_q == IP_SUM) ? pass_i.dst2_row : pass_i.dst_row;
    end else begin
      base_next = key_base_next + (row_t'(slot_next) << limb_shift_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= IP_DIGIT;
      index_q <= '0;
      slot_q  <= '0;
      base_q  <= '0;
    end else if (start_i) begin
      phase_q <= IP_DIGIT;
      index_q <= '0;
      base_q  <= start_row_i;
    end else if (step_i) begin
      phase_q <= phase_next;
      index_q <= phase_last ? '0 : index_q + 1'b1;
      base_q  <= base_next;
      if (phase_next inside {IP_KEY0, IP_KEY1}) begin
        slot_q <= slot_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  slot_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i && (phase_next inside {IP_KEY0, IP_KEY1})) |-> slot_next < pass_i.window);

  index_in_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_i |-> ((phase_q == IP_SUM) ? (index_q < index_t'(2)) : (index_q < pass_i.src_count)));

  // half 0 on the even slots, half 1 on the odd ones
  paired_slot_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_i && pass_i.pair && (phase_next inside {IP_KEY0, IP_KEY1})) |->
      (slot_next[0] == (phase_next == IP_KEY1)) && !pass_i.window[0]);

  sums_only_when_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (step_i && phase_q == IP_SUM) |-> pass_i.partial);
`endif

endmodule
