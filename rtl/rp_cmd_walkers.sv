// =============================================================================
// rp_cmd_walkers.sv : walked job queues and their walkers
// =============================================================================

module rp_cmd_walkers
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // each queue keeps the fields its walker reads
    input  rp_cmd_job_t                 job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        row_push_i,
    output logic                        row_ready_o,
    input  logic                        lane_push_i,
    output logic                        lane_ready_o,
    input  logic                        ct_ready_i,
    output logic                        row_fire_o,
    output logic                        row_last_o,
    output logic         [RP_CTX_W-1:0] row_ctx_o,
    output rp_dma_uop_t                 row_uop_o,
    input  logic                        walk_ready_i,
    output logic                        lane_fire_o,
    output logic                        lane_last_o,
    output logic         [RP_CTX_W-1:0] lane_ctx_o,
    output rp_lane_uop_t                lane_uop_o
);

  // ---------------------------------------------------------------------------
  // Loads and stores
  // ---------------------------------------------------------------------------

  rp_cmd_row_job_t                row_push;
  logic                           row_valid;
  rp_cmd_row_job_t                row_head;
  rp_cmd_job_t                    row_job;
  logic                           row_take;
  logic                           row_active;
  rp_unit_e                       row_unit;
  logic            [RP_UNITS-1:0] row_push_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // the ct queue keeps the header apart; no lane or csr jobs here
  rp_uop_hdr_t                    row_hdr;
  rp_lane_uop_t                   row_lane;
  rp_csr_uop_t                    row_csr;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    row_push               = '0;
    row_push.ctx           = job_i.ctx;
    row_push.unit          = job_i.unit;
    row_push.write         = job_i.write;
    row_push.log_n         = job_i.log_n;
    row_push.addr          = job_i.addr;
    row_push.addr_high_inc = job_i.addr_high_inc;
    row_push.addr_shift    = job_i.addr_shift;
    row_push.polys         = job_i.polys;
    row_push.limbs         = job_i.limbs;
    row_push.row_step      = job_i.row_step;
    row_push.origin        = job_i.origin[OPD_A];
    row_push.stride        = job_i.stride[OPD_A];
  end

  rp_cmd_fifo #(
      .DEPTH (RP_CTX),
      .data_t(rp_cmd_row_job_t)
  ) u_row_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (row_push_i),
      .push_data_i (row_push),
      .push_ready_o(row_ready_o),
      .pop_valid_o (row_valid),
      .pop_data_o  (row_head),
      .pop_i       (row_take)
  );

  assign row_take = row_valid && (!row_active || (row_fire_o && row_last_o));

  // fields the queue does not keep are zero
  always_comb begin
    row_job               = '0;
    row_job.ctx           = row_head.ctx;
    row_job.unit          = row_head.unit;
    row_job.write         = row_head.write;
    row_job.log_n         = row_head.log_n;
    row_job.addr          = row_head.addr;
    row_job.addr_high_inc = row_head.addr_high_inc;
    row_job.addr_shift    = row_head.addr_shift;
    row_job.polys         = row_head.polys;
    row_job.limbs         = row_head.limbs;
    row_job.row_step      = row_head.row_step;
    row_job.origin[OPD_A] = row_head.origin;
    row_job.stride[OPD_A] = row_head.stride;
  end

  always_comb begin
    row_push_ready              = '0;
    row_push_ready[UNIT_DMA_CT] = ct_ready_i;
  end

  rp_cmd_walk u_row_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (row_take),
      .run_i       (1'b1),
      .job_i       (row_job),
      .push_ready_i(row_push_ready),
      .active_o    (row_active),
      .fire_o      (row_fire_o),
      .last_o      (row_last_o),
      .unit_o      (row_unit),
      .ctx_o       (row_ctx_o),
      .hdr_o       (row_hdr),
      .dma_o       (row_uop_o),
      .lane_o      (row_lane),
      .csr_o       (row_csr)
  );

  // ---------------------------------------------------------------------------
  // Transforms and element-wise commands
  // ---------------------------------------------------------------------------

  rp_cmd_lane_job_t                lane_push;
  logic                            lane_valid;
  rp_cmd_lane_job_t                lane_head;
  rp_cmd_job_t                     lane_job;
  logic                            lane_take;
  logic                            lane_active;
  rp_unit_e                        lane_unit;
  logic             [RP_UNITS-1:0] lane_push_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // the walk queue keeps the header apart; no dma or csr jobs here
  rp_uop_hdr_t                     lane_hdr;
  rp_dma_uop_t                     lane_dma;
  rp_csr_uop_t                     lane_csr;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    lane_push           = '0;
    lane_push.ctx       = job_i.ctx;
    lane_push.unit      = job_i.unit;
    lane_push.op        = job_i.op;
    lane_push.set       = job_i.set;
    lane_push.log_n     = job_i.log_n;
    lane_push.polys     = job_i.polys;
    lane_push.limbs     = job_i.limbs;
    lane_push.level     = job_i.level;
    lane_push.ext_prime = job_i.ext_prime;
    lane_push.first_prime = job_i.first_prime;
    lane_push.row_step  = job_i.row_step;
    lane_push.origin    = job_i.origin;
    lane_push.stride    = job_i.stride;
    lane_push.use_b     = job_i.use_b;
    lane_push.use_c     = job_i.use_c;
  end

  rp_cmd_fifo #(
      .DEPTH (RP_CTX),
      .data_t(rp_cmd_lane_job_t)
  ) u_lane_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (lane_push_i),
      .push_data_i (lane_push),
      .push_ready_o(lane_ready_o),
      .pop_valid_o (lane_valid),
      .pop_data_o  (lane_head),
      .pop_i       (lane_take)
  );

  assign lane_take = lane_valid && (!lane_active || (lane_fire_o && lane_last_o));

  // fields the queue does not keep are zero
  always_comb begin
    lane_job           = '0;
    lane_job.ctx       = lane_head.ctx;
    lane_job.unit      = lane_head.unit;
    lane_job.op        = lane_head.op;
    lane_job.set       = lane_head.set;
    lane_job.log_n     = lane_head.log_n;
    lane_job.polys     = lane_head.polys;
    lane_job.limbs     = lane_head.limbs;
    lane_job.level     = lane_head.level;
    lane_job.ext_prime = lane_head.ext_prime;
    lane_job.first_prime = lane_head.first_prime;
    lane_job.row_step  = lane_head.row_step;
    lane_job.origin    = lane_head.origin;
    lane_job.stride    = lane_head.stride;
    lane_job.use_b     = lane_head.use_b;
    lane_job.use_c     = lane_head.use_c;
  end

  always_comb begin
    lane_push_ready            = '0;
    lane_push_ready[UNIT_LANE] = walk_ready_i;
  end

  rp_cmd_walk u_lane_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (lane_take),
      .run_i       (1'b1),
      .job_i       (lane_job),
      .push_ready_i(lane_push_ready),
      .active_o    (lane_active),
      .fire_o      (lane_fire_o),
      .last_o      (lane_last_o),
      .unit_o      (lane_unit),
      .ctx_o       (lane_ctx_o),
      .hdr_o       (lane_hdr),
      .dma_o       (lane_dma),
      .lane_o      (lane_uop_o),
      .csr_o       (lane_csr)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  row_walk_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !row_active || row_unit == UNIT_DMA_CT);
  lane_walk_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lane_active || lane_unit == UNIT_LANE);
`endif

endmodule
