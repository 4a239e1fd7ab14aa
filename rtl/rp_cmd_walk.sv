// =============================================================================
// rp_cmd_walk.sv : limb-wise micro-operation walker
// =============================================================================

module rp_cmd_walk
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        take_i,
    input  logic                        run_i,
    input  rp_cmd_job_t                 job_i,
    input  logic         [RP_UNITS-1:0] push_ready_i,
    output logic                        active_o,
    output logic                        fire_o,
    output logic                        last_o,
    output rp_unit_e                    unit_o,
    output logic         [RP_CTX_W-1:0] ctx_o,
    output rp_uop_hdr_t                 hdr_o,
    output rp_dma_uop_t                 dma_o,
    output rp_lane_uop_t                lane_o,
    output rp_csr_uop_t                 csr_o
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic                                           active_q;
  /* verilator lint_off UNUSEDSIGNAL */  // origins are copied to the row pointers
  rp_cmd_job_t                                    job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [               1:0]               poly_q;
  logic        [RP_CMD_LEVEL_W-1:0]               limb_q;
  logic        [RP_CMD_LEVEL_W-1:0]               prime_q;
  logic        [               3:0][RP_ROW_W-1:0] row_q;
  logic        [               3:0][RP_ROW_W-1:0] poly_row_q;
  logic        [  RP_CMD_IMAGE_W:0]               addr_low_q;
  logic        [RP_CMD_IMAGE_W-1:0]               addr_step_q;
  logic        [     RP_ADDR_W-1:0]               addr;

  logic                                           fire;
  logic                                           last_limb;
  logic                                           last;

  // Unit values past UNIT_NONE read a ready of 0, so the index stays in range.
  logic [RP_CMD_UNIT_SLOTS-1:0] ready_slots;

  assign ready_slots = RP_CMD_UNIT_SLOTS'(push_ready_i);

  assign fire = active_q && ready_slots[job_q.unit];
  assign last_limb = (limb_q + 1'b1) == job_q.limbs;
  assign last = last_limb && ((poly_q + 2'd1) == job_q.polys);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (take_i) begin
      active_q <= run_i;
    end else if (fire && last) begin
      active_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk over polynomials and limbs
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      job_q       <= job_i;
      poly_q      <= '0;
      limb_q      <= '0;
      prime_q     <= (job_i.level == '0) ? job_i.ext_prime : job_i.first_prime;
      row_q       <= job_i.origin;
      poly_row_q  <= job_i.origin;
      addr_low_q  <= {1'b0, job_i.addr[RP_CMD_IMAGE_W-1:0]};
      addr_step_q <= RP_CMD_IMAGE_W'(1) << job_i.addr_shift;
    end else if (fire) begin
      addr_low_q <= addr_low_q + {1'b0, addr_step_q};
      if (last_limb) begin
        poly_q  <= poly_q + 2'd1;
        limb_q  <= '0;
        prime_q <= (job_q.level == '0) ? job_q.ext_prime : job_q.first_prime;
        for (int operand = 0; operand < 4; operand++) begin
          poly_row_q[operand] <= poly_row_q[operand] + job_q.stride[operand];
          row_q[operand]      <= poly_row_q[operand] + job_q.stride[operand];
        end
      end else begin
        limb_q  <= limb_q + 1'b1;
        prime_q <= ((limb_q + 1'b1) == job_q.level) ? job_q.ext_prime : prime_q + 1'b1;
        for (int operand = 0; operand < 4; operand++) begin
          row_q[operand] <= row_q[operand] + job_q.row_step;
        end
      end
    end
  end

  // A job stays inside one memory image, so the address adds to its low bits
  // and carries at most once, into the upper bits plus one from decode.
  assign addr = {
    addr_low_q[RP_CMD_IMAGE_W] ? job_q.addr_high_inc : job_q.addr[RP_ADDR_W-1:RP_CMD_IMAGE_W],
    addr_low_q[RP_CMD_IMAGE_W-1:0]
  };

  // ---------------------------------------------------------------------------
  // Micro-operation
  // ---------------------------------------------------------------------------

  rp_uop_hdr_t hdr;

  always_comb begin
    hdr             = '0;
    hdr.ctx         = job_q.ctx;
    hdr.skip        = 1'b0;
    hdr.wait_unit   = UNIT_NONE;
    hdr.wait_count  = '0;

    dma_o           = '0;
    dma_o.hdr       = hdr;
    dma_o.write     = job_q.write;
    dma_o.addr      = addr;
    dma_o.row       = row_q[OPD_A];
    dma_o.log_n     = job_q.log_n;

    lane_o          = '0;
    lane_o.hdr      = hdr;
    lane_o.op       = job_q.op;
    lane_o.set      = job_q.set;
    lane_o.prime    = RP_PRIME_W'(prime_q);
    lane_o.log_n    = job_q.log_n;
    lane_o.src_a    = row_q[OPD_A];
    lane_o.src_b    = job_q.use_b ? row_q[OPD_B] : '0;
    lane_o.src_c    = job_q.use_c ? row_q[OPD_C] : '0;
    lane_o.dst      = row_q[OPD_D];
    lane_o.constant = '0;

    csr_o           = '0;
    csr_o.hdr       = hdr;
    csr_o.op        = CSR_BASIS;
    csr_o.set       = job_q.set;
    csr_o.addr      = job_q.addr;
  end

  assign active_o = active_q;
  assign fire_o   = fire;
  assign last_o   = last;
  assign unit_o   = job_q.unit;
  assign ctx_o    = job_q.ctx;
  assign hdr_o    = hdr;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  job_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q |-> (job_q.polys != '0 && job_q.limbs != '0 && job_q.unit != UNIT_NONE));
  csr_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && job_q.unit == UNIT_CSR) |-> last);
  one_carry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire |-> !(addr_low_q[RP_CMD_IMAGE_W] && (addr_low_q + {1'b0, addr_step_q}) < addr_low_q));
  dma_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && job_q.unit == UNIT_DMA_CT) |-> (dma_o.addr[5:0] == '0));
  take_when_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> (!active_q || (fire && last)));
  payload_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (active_q && !fire) |=> (active_q && $stable(
      hdr
  ) && $stable(
      dma_o
  ) && $stable(
      lane_o
  ) && $stable(
      csr_o
  )));
`endif

endmodule
