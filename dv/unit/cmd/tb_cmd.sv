// =============================================================================
// tb_cmd.sv : rp_cmd testbench over every configuration
// =============================================================================

// One rp_cmd per configuration. The test picks one with cfg_sel during
// reset, and the others are held in reset.
module tb_cmd (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] cfg_sel,

    // ring configuration
    input logic        ring_enable,
    input logic        ring_halt,
    input logic        ring_resume,
    input logic [63:0] ring_cmd_base,
    input logic [ 4:0] ring_cmd_log_size,
    input logic [31:0] ring_cmd_prod,
    input logic [63:0] ring_cpl_base,

    // parameter sets
    input logic [  7:0] set_valid,
    input logic [ 39:0] set_log_n,
    input logic [ 63:0] set_q_count,
    input logic [ 63:0] set_p_count,
    input logic [ 63:0] set_a_count,
    input logic [511:0] set_t,
    input logic [ 55:0] set_tiles,
    input logic [ 55:0] set_own_q_first,
    input logic [ 55:0] set_own_q_count,
    input logic [ 55:0] set_own_p_first,
    input logic [ 55:0] set_own_p_count,
    input logic [ 55:0] set_q_share_max,
    input logic [ 55:0] set_p_share_max,

    // tile link
    input  logic [ 5:0] link_tile,
    input  logic [ 6:0] link_tiles,
    input  logic        link_enable,
    input  logic [15:0] link_seq_base,
    input  logic        link_halt_at_en,
    input  logic [31:0] link_halt_at,
    output logic [15:0] seq_next,
    output logic        open_valid,
    input  logic        open_ready,
    output logic [rp_pkg::RP_CTX_W-1:0] open_ctx,
    output logic [15:0] open_seq,
    output logic [15:0] open_tag,
    output logic        open_failed,
    output logic [ 6:0] open_xchgs,
    output logic [63:0] open_expect_mask,
    output logic [15:0] open_base_row,
    output logic [15:0] open_xchg_rows,
    output logic        link_valid,
    input  logic        link_ready,
    output logic [rp_pkg::RP_CTX_W-1:0] link_ctx,
    output logic        link_skip,
    output logic [ 3:0] link_wait_unit,
    output logic [13:0] link_wait_count,
    output logic [ 5:0] link_xchg,
    output logic [ 5:0] link_dst,
    output logic        link_bcast,
    output logic [15:0] link_first,
    output logic [15:0] link_packets,
    output logic [15:0] link_src_row,

    // status
    output logic [31:0] st_retired,
    output logic        st_retire_pulse,
    output logic        st_retire_error,
    output logic        st_fetch_error,
    output logic [31:0] st_fetch_err_index,
    output logic        st_idle,
    output logic        st_drained,
    output logic [rp_pkg::RP_CTX_COUNT_W-1:0] st_in_flight,

    // descriptor reads
    output logic         drd_valid,
    output logic [ 63:0] drd_addr,
    output logic [  4:0] drd_beats,
    output logic         drd_data_ready,
    input  logic         drd_ready,
    input  logic         drd_data_valid,
    input  logic [511:0] drd_data,
    input  logic         drd_last,
    input  logic         drd_err,

    // completion writes
    output logic         cwr_valid,
    output logic [ 63:0] cwr_addr,
    output logic [511:0] cwr_data,
    output logic [ 63:0] cwr_strb,
    input  logic         cwr_ready,
    input  logic         cwr_done,
    input  logic         cwr_err,

    // DMA ct micro-operations
    output logic        ct_valid,
    input  logic        ct_ready,
    output logic [rp_pkg::RP_CTX_W-1:0] ct_ctx,
    output logic        ct_skip,
    output logic [ 3:0] ct_wait_unit,
    output logic [13:0] ct_wait_count,
    output logic        ct_write,
    output logic [63:0] ct_addr,
    output logic [15:0] ct_row,
    output logic [ 4:0] ct_log_n,

    // key streams: DMA key and PRNG
    output logic         key_valid,
    input  logic         key_ready,
    output logic [rp_pkg::RP_CTX_W-1:0] key_ctx,
    output logic         key_skip,
    output logic [  3:0] key_wait_unit,
    output logic [ 13:0] key_wait_count,
    output logic [  2:0] key_set,
    output logic [  4:0] key_log_n,
    output logic [ 63:0] key_addr,
    output logic [ 31:0] key_digit_bytes,
    output logic [255:0] key_seed,
    output logic [  6:0] key_level,
    output logic [  6:0] key_key_level,
    output logic [  6:0] key_q_count,
    output logic [  6:0] key_p_count,
    output logic [  6:0] key_digits,
    output logic [  6:0] key_group,
    output logic [  7:0] key_window,
    output logic [ 15:0] key_window_row,
    output logic         prng_valid,
    input  logic         prng_ready,
    output logic [rp_pkg::RP_CTX_W-1:0] prng_ctx,
    output logic         prng_skip,
    output logic [  3:0] prng_wait_unit,
    output logic [ 13:0] prng_wait_count,
    output logic [  2:0] prng_set,
    output logic [  4:0] prng_log_n,
    output logic [ 63:0] prng_addr,
    output logic [ 31:0] prng_digit_bytes,
    output logic [255:0] prng_seed,
    output logic [  6:0] prng_level,
    output logic [  6:0] prng_key_level,
    output logic [  6:0] prng_q_count,
    output logic [  6:0] prng_p_count,
    output logic [  6:0] prng_digits,
    output logic [  6:0] prng_group,
    output logic [  7:0] prng_window,
    output logic [ 15:0] prng_window_row,

    // automorphism micro-operations
    output logic        auto_valid,
    input  logic        auto_ready,
    output logic [rp_pkg::RP_CTX_W-1:0] auto_ctx,
    output logic        auto_skip,
    output logic [ 3:0] auto_wait_unit,
    output logic [13:0] auto_wait_count,
    output logic [ 4:0] auto_log_n,
    output logic [16:0] auto_k,
    output logic [15:0] auto_src_row,
    output logic [15:0] auto_dst_row,

    // key record reads
    output logic         rrd_valid,
    output logic [ 63:0] rrd_addr,
    output logic [  4:0] rrd_beats,
    output logic         rrd_data_ready,
    input  logic         rrd_ready,
    input  logic         rrd_data_valid,
    input  logic [511:0] rrd_data,
    input  logic         rrd_last,
    input  logic         rrd_err,
    output logic [rp_pkg::RP_CTX-1:0] ctx_abort,

    // lane micro-operations
    output logic        lane_valid,
    input  logic        lane_ready,
    output logic [rp_pkg::RP_CTX_W-1:0] lane_ctx,
    output logic        lane_skip,
    output logic [ 3:0] lane_wait_unit,
    output logic [13:0] lane_wait_count,
    output logic [ 3:0] lane_op,
    output logic [ 2:0] lane_set,
    output logic [ 5:0] lane_prime,
    output logic [ 4:0] lane_log_n,
    output logic [15:0] lane_src_a,
    output logic [15:0] lane_src_b,
    output logic [15:0] lane_src_c,
    output logic [15:0] lane_dst,
    output logic        lane_lookup,
    output logic [63:0] lane_constant,
    // walked lane micro-operations
    output logic        walk_valid,
    input  logic        walk_ready,
    output logic [rp_pkg::RP_CTX_W-1:0] walk_ctx,
    output logic        walk_skip,
    output logic [ 3:0] walk_wait_unit,
    output logic [13:0] walk_wait_count,
    output logic [ 3:0] walk_op,
    output logic [ 2:0] walk_set,
    output logic [ 5:0] walk_prime,
    output logic [ 4:0] walk_log_n,
    output logic [15:0] walk_src_a,
    output logic [15:0] walk_src_b,
    output logic [15:0] walk_src_c,
    output logic [15:0] walk_dst,
    output logic        walk_lookup,
    output logic [63:0] walk_constant,

    // basis micro-operations
    output logic        csr_valid,
    input  logic        csr_ready,
    output logic [rp_pkg::RP_CTX_W-1:0] csr_ctx,
    output logic        csr_skip,
    output logic [ 3:0] csr_wait_unit,
    output logic [13:0] csr_wait_count,
    output logic [ 1:0] csr_op,
    output logic [ 2:0] csr_set,
    output logic [63:0] csr_addr,
    output logic [12:0] csr_words,
    output logic [ 6:0] csr_size,
    output logic [ 6:0] csr_targets,
    output logic        csr_slot,

    // basis conversion micro-operations
    output logic        bconv_valid,
    input  logic        bconv_ready,
    output logic [rp_pkg::RP_CTX_W-1:0] bconv_ctx,
    output logic        bconv_skip,
    output logic [ 3:0] bconv_wait_unit,
    output logic [13:0] bconv_wait_count,
    output logic [ 3:0] bconv_op,
    output logic [ 2:0] bconv_set,
    output logic [ 4:0] bconv_log_n,
    output logic [ 6:0] bconv_level,
    output logic [ 6:0] bconv_p_count,
    output logic [ 6:0] bconv_q_count,
    output logic [ 6:0] bconv_a_count,
    output logic [ 5:0] bconv_lift_e,
    output logic [15:0] bconv_src_row,
    output logic [15:0] bconv_aux_row,
    output logic [15:0] bconv_dst_row,
    output logic [ 6:0] bconv_first,
    output logic [ 6:0] bconv_count,
    output logic        bconv_partial,
    output logic        bconv_pair,
    output logic [ 6:0] bconv_tgt_first,
    output logic [ 6:0] bconv_tgt_count,
    output logic [ 7:0] bconv_window,
    output logic [ 7:0] bconv_slot,
    output logic [15:0] bconv_src_step,
    output logic [15:0] bconv_aux2_row,
    output logic [15:0] bconv_dst2_row,

    // unit events, one per unit
    input logic [ 9:0] done_valid,
    input logic [rp_pkg::RP_UNITS*rp_pkg::RP_CTX_W-1:0] done_ctx,
    input logic [ 9:0] err_valid,
    input logic [rp_pkg::RP_UNITS*rp_pkg::RP_CTX_W-1:0] err_ctx,
    input logic [29:0] err_code,
    input logic        dma_idle,

    // time and internal probes
    output logic [63:0] cycle,
    output logic        issued,
    output logic [rp_pkg::RP_CTX_W-1:0] issued_ctx,
    output logic        freed,
    output logic [rp_pkg::RP_CTX_W-1:0] freed_ctx,

    // expander pushes of the cycle before
    output logic        pushed_walk,
    output logic        pushed_program,
    output logic        pushed_program_last,
    output logic [rp_pkg::RP_CTX_W-1:0] pushed_program_ctx,
    output logic        pushed_ksw,
    output logic [ 9:0] pushed_units,
    output logic        program_busy
);

  import rp_pkg::*;

  localparam int unsigned INSTANCES = 4;

  function automatic rp_cfg_t cfg_of(int unsigned sel);
    case (sel)
      0:       return RP_CFG_W64_FULL;
      1:       return RP_CFG_W32_FULL;
      2:       return RP_CFG_W64_LAYOUT;
      default: return RP_CFG_W32_LAYOUT;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Shared inputs
  // ---------------------------------------------------------------------------

  rp_ring_cfg_t                ring;
  rp_set_info_t [         7:0] set_info;
  rp_mrd_rsp_t                 drd_rsp;
  rp_mwr_rsp_t                 cwr_rsp;
  rp_mrd_rsp_t                 rrd_rsp;
  rp_done_t     [RP_UNITS-1:0] done;
  rp_err_t      [RP_UNITS-1:0] err;
  rp_link_cfg_t                link_cfg;

  always_comb begin
    ring              = '0;
    ring.enable       = ring_enable;
    ring.halt         = ring_halt;
    ring.resume       = ring_resume;
    ring.cmd_base     = ring_cmd_base;
    ring.cmd_log_size = ring_cmd_log_size;
    ring.cmd_prod     = ring_cmd_prod;
    ring.cpl_base     = ring_cpl_base;

    for (int set = 0; set < 8; set++) begin
      set_info[set].valid   = set_valid[set];
      set_info[set].log_n   = set_log_n[set*5+:5];
      set_info[set].q_count = set_q_count[set*8+:8];
      set_info[set].p_count = set_p_count[set*8+:8];
      set_info[set].a_count = set_a_count[set*8+:8];
      set_info[set].t       = set_t[set*64+:64];
      set_info[set].tiles       = set_tiles[set*7+:7];
      set_info[set].own_q_first = set_own_q_first[set*7+:7];
      set_info[set].own_q_count = set_own_q_count[set*7+:7];
      set_info[set].own_p_first = set_own_p_first[set*7+:7];
      set_info[set].own_p_count = set_own_p_count[set*7+:7];
      set_info[set].q_share_max = set_q_share_max[set*7+:7];
      set_info[set].p_share_max = set_p_share_max[set*7+:7];
    end

    link_cfg            = '0;
    link_cfg.tile       = link_tile;
    link_cfg.tiles      = link_tiles;
    link_cfg.enable     = link_enable;
    link_cfg.seq_base   = link_seq_base;
    link_cfg.halt_at_en = link_halt_at_en;
    link_cfg.halt_at    = link_halt_at;

    drd_rsp            = '0;
    drd_rsp.ready      = drd_ready;
    drd_rsp.data_valid = drd_data_valid;
    drd_rsp.data       = drd_data;
    drd_rsp.last       = drd_last;
    drd_rsp.err        = drd_err;

    rrd_rsp            = '0;
    rrd_rsp.ready      = rrd_ready;
    rrd_rsp.data_valid = rrd_data_valid;
    rrd_rsp.data       = rrd_data;
    rrd_rsp.last       = rrd_last;
    rrd_rsp.err        = rrd_err;

    cwr_rsp            = '0;
    cwr_rsp.ready      = cwr_ready;
    cwr_rsp.done       = cwr_done;
    cwr_rsp.err        = cwr_err;

    for (int unit = 0; unit < RP_UNITS; unit++) begin
      done[unit].valid = done_valid[unit];
      done[unit].ctx   = done_ctx[unit*rp_pkg::RP_CTX_W +: rp_pkg::RP_CTX_W];
      err[unit].valid  = err_valid[unit];
      err[unit].ctx    = err_ctx[unit*rp_pkg::RP_CTX_W +: rp_pkg::RP_CTX_W];
      err[unit].code   = rp_err_code_e'(err_code[unit*3 +: 3]);
    end
  end

  // ---------------------------------------------------------------------------
  // Instances
  // ---------------------------------------------------------------------------

  rp_cmd_status_t [INSTANCES-1:0] status;
  rp_mrd_req_t    [INSTANCES-1:0] drd_req;
  rp_mwr_req_t    [INSTANCES-1:0] cwr_req;
  logic           [INSTANCES-1:0] ct_v;
  rp_dma_uop_t    [INSTANCES-1:0] ct_uop;
  logic           [INSTANCES-1:0] key_v;
  rp_stream_uop_t [INSTANCES-1:0] key_uop;
  logic           [INSTANCES-1:0] prng_v;
  rp_stream_uop_t [INSTANCES-1:0] prng_uop;
  logic           [INSTANCES-1:0] auto_v;
  rp_auto_uop_t   [INSTANCES-1:0] auto_uop;
  rp_mrd_req_t    [INSTANCES-1:0] rrd_req;
  logic           [INSTANCES-1:0][rp_pkg::RP_CTX-1:0] abort;
  logic           [INSTANCES-1:0] lane_v;
  rp_lane_uop_t   [INSTANCES-1:0] lane_uop;
  logic           [INSTANCES-1:0] walk_v;
  rp_lane_uop_t   [INSTANCES-1:0] walk_uop;
  logic           [INSTANCES-1:0] csr_v;
  rp_csr_uop_t    [INSTANCES-1:0] csr_uop;
  logic           [INSTANCES-1:0] bconv_v;
  rp_bconv_uop_t  [INSTANCES-1:0] bconv_uop;
  logic           [INSTANCES-1:0] issue;
  logic           [INSTANCES-1:0][rp_pkg::RP_CTX_W-1:0] issue_ctx;
  logic           [INSTANCES-1:0] free;
  logic           [INSTANCES-1:0][rp_pkg::RP_CTX_W-1:0] free_ctx;
  logic           [INSTANCES-1:0] walk_fire;
  logic           [INSTANCES-1:0] program_fire;
  logic           [INSTANCES-1:0] program_last;
  logic           [INSTANCES-1:0][rp_pkg::RP_CTX_W-1:0] program_ctx;
  logic           [INSTANCES-1:0] ksw_fire;
  logic           [INSTANCES-1:0][RP_UNITS-1:0] push;
  logic           [INSTANCES-1:0] program_run;
  logic           [INSTANCES-1:0][15:0] seq_n;
  rp_link_open_t  [INSTANCES-1:0] link_open;
  logic           [INSTANCES-1:0] link_v;
  rp_link_uop_t   [INSTANCES-1:0] link_uop;

  logic           [          1:0] sel;
  assign sel = cfg_sel;

  for (genvar inst = 0; inst < INSTANCES; inst++) begin : g_dut
    localparam rp_cfg_t CFG = cfg_of(inst);

    logic rst_inst_n;
    assign rst_inst_n = rst_n && (sel == 2'(inst));

    rp_cmd #(
        .CFG(CFG)
    ) u_cmd (
        .clk_i            (clk),
        .rst_ni           (rst_inst_n),
        .ring_i           (ring),
        .status_o         (status[inst]),
        .set_info_i       (set_info[CFG.sets-1:0]),
        .cycle_i          (cycle),
        .desc_rd_req_o    (drd_req[inst]),
        .desc_rd_rsp_i    (drd_rsp),
        .cpl_wr_req_o     (cwr_req[inst]),
        .cpl_wr_rsp_i     (cwr_rsp),
        .ct_uop_valid_o   (ct_v[inst]),
        .ct_uop_o         (ct_uop[inst]),
        .ct_uop_ready_i   (ct_ready),
        .key_uop_valid_o  (key_v[inst]),
        .key_uop_o        (key_uop[inst]),
        .key_uop_ready_i  (key_ready),
        .prng_uop_valid_o (prng_v[inst]),
        .prng_uop_o       (prng_uop[inst]),
        .prng_uop_ready_i (prng_ready),
        .auto_uop_valid_o (auto_v[inst]),
        .auto_uop_o       (auto_uop[inst]),
        .auto_uop_ready_i (auto_ready),
        .rec_rd_req_o     (rrd_req[inst]),
        .rec_rd_rsp_i     (rrd_rsp),
        .ctx_abort_o      (abort[inst]),
        .lane_uop_valid_o (lane_v[inst]),
        .lane_uop_o       (lane_uop[inst]),
        .lane_uop_ready_i (lane_ready),
        .walk_uop_valid_o (walk_v[inst]),
        .walk_uop_o       (walk_uop[inst]),
        .walk_uop_ready_i (walk_ready),
        .csr_uop_valid_o  (csr_v[inst]),
        .csr_uop_o        (csr_uop[inst]),
        .csr_uop_ready_i  (csr_ready),
        .bconv_uop_valid_o(bconv_v[inst]),
        .bconv_uop_o      (bconv_uop[inst]),
        .bconv_uop_ready_i(bconv_ready),
        .done_i           (done),
        .err_i            (err),
        .dma_idle_i       (dma_idle),
        .link_cfg_i       (link_cfg),
        .seq_next_o       (seq_n[inst]),
        .link_open_o      (link_open[inst]),
        .link_open_ready_i(open_ready),
        .link_uop_valid_o (link_v[inst]),
        .link_uop_o       (link_uop[inst]),
        .link_uop_ready_i (link_ready)
    );

    assign issue[inst]    = u_cmd.issue;
    assign issue_ctx[inst] = u_cmd.issue_ctx;
    assign free[inst]     = u_cmd.free;
    assign free_ctx[inst] = u_cmd.free_ctx;

    assign walk_fire[inst]    = u_cmd.u_expand.fire;
    assign program_fire[inst] = u_cmd.u_expand.program_fire;
    assign program_last[inst] = u_cmd.u_expand.program_last;
    assign program_ctx[inst]  = u_cmd.u_expand.program_hdr.ctx;
    assign ksw_fire[inst]     = u_cmd.u_expand.ksw_fire;
    assign push[inst]         = u_cmd.u_expand.push_o;
    assign program_run[inst]  = u_cmd.u_expand.program_busy;

`ifdef RP_GATE_CMD
    // -------------------------------------------------------------------------
    // Netlist in lockstep
    // -------------------------------------------------------------------------
    // The synthesized netlist of rp_cmd_syn for configuration RP_GATE_CMD gets
    // the inputs of the RTL instance and starts from X. The bench follows the
    // RTL. After reset every control output of the netlist must be known and
    // equal to that of the RTL, and a descriptor request or ct micro-operation
    // it offers must be known.
    if (inst == `RP_GATE_CMD) begin : g_gate
      rp_cmd_status_t  status_gate;
      rp_mrd_req_t     drd_gate;
      rp_mwr_req_t     cwr_gate;
      logic            ct_v_gate;
      rp_dma_uop_t     ct_uop_gate;
      logic            key_v_gate;
      rp_stream_uop_t  key_uop_gate;
      logic            prng_v_gate;
      rp_stream_uop_t  prng_uop_gate;
      logic            auto_v_gate;
      rp_auto_uop_t    auto_uop_gate;
      rp_mrd_req_t     rrd_gate;
      logic [rp_pkg::RP_CTX-1:0] abort_gate;
      logic [15:0]     seq_gate;
      rp_link_open_t   open_gate;
      logic            link_v_gate;
      rp_link_uop_t    link_uop_gate;
      logic            lane_v_gate;
      rp_lane_uop_t    lane_uop_gate;
      logic            walk_v_gate;
      rp_lane_uop_t    walk_uop_gate;
      logic            csr_v_gate;
      rp_csr_uop_t     csr_uop_gate;
      logic            bconv_v_gate;
      rp_bconv_uop_t   bconv_uop_gate;
      logic            reset_seen;
      logic [18:0]     controls;
      logic [18:0]     controls_rtl;

      rp_cmd_syn u_cmd_gate (
          .clk_i            (clk),
          .rst_ni           (rst_inst_n),
          .ring_i           (ring),
          .status_o         (status_gate),
          .set_info_i       (set_info[CFG.sets-1:0]),
          .cycle_i          (cycle),
          .desc_rd_req_o    (drd_gate),
          .desc_rd_rsp_i    (drd_rsp),
          .cpl_wr_req_o     (cwr_gate),
          .cpl_wr_rsp_i     (cwr_rsp),
          .ct_uop_valid_o   (ct_v_gate),
          .ct_uop_o         (ct_uop_gate),
          .ct_uop_ready_i   (ct_ready),
          .key_uop_valid_o  (key_v_gate),
          .key_uop_o        (key_uop_gate),
          .key_uop_ready_i  (key_ready),
          .prng_uop_valid_o (prng_v_gate),
          .prng_uop_o       (prng_uop_gate),
          .prng_uop_ready_i (prng_ready),
          .auto_uop_valid_o (auto_v_gate),
          .auto_uop_o       (auto_uop_gate),
          .auto_uop_ready_i (auto_ready),
          .rec_rd_req_o     (rrd_gate),
          .rec_rd_rsp_i     (rrd_rsp),
          .ctx_abort_o      (abort_gate),
          .lane_uop_valid_o (lane_v_gate),
          .lane_uop_o       (lane_uop_gate),
          .lane_uop_ready_i (lane_ready),
          .walk_uop_valid_o (walk_v_gate),
          .walk_uop_o       (walk_uop_gate),
          .walk_uop_ready_i (walk_ready),
          .csr_uop_valid_o  (csr_v_gate),
          .csr_uop_o        (csr_uop_gate),
          .csr_uop_ready_i  (csr_ready),
          .bconv_uop_valid_o(bconv_v_gate),
          .bconv_uop_o      (bconv_uop_gate),
          .bconv_uop_ready_i(bconv_ready),
          .done_i           (done),
          .err_i            (err),
          .dma_idle_i       (dma_idle),
          .link_cfg_i       (link_cfg),
            .seq_next_o       (seq_gate),
          .link_open_o      (open_gate),
          .link_open_ready_i(open_ready),
          .link_uop_valid_o (link_v_gate),
          .link_uop_o       (link_uop_gate),
          .link_uop_ready_i (link_ready)
      );

      assign controls = {
        drd_gate.valid, cwr_gate.valid, ct_v_gate, key_v_gate, prng_v_gate, auto_v_gate,
        rrd_gate.valid, lane_v_gate, walk_v_gate, csr_v_gate, bconv_v_gate, status_gate.retire_pulse,
        status_gate.retire_error, status_gate.fetch_error, status_gate.idle, status_gate.drained,
        abort_gate != '0, open_gate.valid, link_v_gate
      };
      assign controls_rtl = {
        drd_req[inst].valid, cwr_req[inst].valid, ct_v[inst], key_v[inst], prng_v[inst],
        auto_v[inst], rrd_req[inst].valid, lane_v[inst], walk_v[inst], csr_v[inst], bconv_v[inst],
        status[inst].retire_pulse, status[inst].retire_error, status[inst].fetch_error,
        status[inst].idle, status[inst].drained, abort[inst] != '0, link_open[inst].valid, link_v[inst]
      };

      initial begin
        reset_seen = 1'b0;
      end

      always @(negedge rst_inst_n) begin
        reset_seen = 1'b1;
      end

      gate_controls_known :
      assert property (@(posedge clk) (reset_seen && rst_inst_n === 1'b1) |-> !$isunknown(controls))
      else $error("netlist control output unknown after reset: %b", controls);
      gate_controls_equal :
      assert property (@(posedge clk) (reset_seen && rst_inst_n === 1'b1) |-> controls === controls_rtl)
      else $error("netlist control outputs %b, RTL %b", controls, controls_rtl);
      gate_desc_known :
      assert property (@(posedge clk) (reset_seen && rst_inst_n === 1'b1) && drd_gate.valid === 1'b1
                       |-> !$isunknown({drd_gate.addr, drd_gate.beats}))
      else $error("netlist descriptor request unknown: %h", drd_gate);
      gate_ct_known :
      assert property (@(posedge clk) (reset_seen && rst_inst_n === 1'b1) && ct_v_gate === 1'b1
                       |-> !$isunknown({ct_uop_gate.hdr.skip, ct_uop_gate.hdr.ctx, ct_uop_gate.write,
                                        ct_uop_gate.addr, ct_uop_gate.row, ct_uop_gate.log_n}))
      else $error("netlist ct micro-operation unknown: %h", ct_uop_gate);
    end
`endif
  end

  // ---------------------------------------------------------------------------
  // Selected outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    st_retired         = status[sel].retired;
    st_retire_pulse    = status[sel].retire_pulse;
    st_retire_error    = status[sel].retire_error;
    st_fetch_error     = status[sel].fetch_error;
    st_fetch_err_index = status[sel].fetch_err_index;
    st_idle            = status[sel].idle;
    st_drained         = status[sel].drained;
    st_in_flight       = status[sel].in_flight;

    drd_valid          = drd_req[sel].valid;
    drd_addr           = drd_req[sel].addr;
    drd_beats          = drd_req[sel].beats;
    drd_data_ready     = drd_req[sel].data_ready;

    cwr_valid          = cwr_req[sel].valid;
    cwr_addr           = cwr_req[sel].addr;
    cwr_data           = cwr_req[sel].data;
    cwr_strb           = cwr_req[sel].strb;

    ct_valid           = ct_v[sel];
    ct_ctx             = ct_uop[sel].hdr.ctx;
    ct_skip            = ct_uop[sel].hdr.skip;
    ct_wait_unit       = ct_uop[sel].hdr.wait_unit;
    ct_wait_count      = ct_uop[sel].hdr.wait_count;
    ct_write           = ct_uop[sel].write;
    ct_addr            = ct_uop[sel].addr;
    ct_row             = ct_uop[sel].row;
    ct_log_n           = ct_uop[sel].log_n;

    key_valid          = key_v[sel];
    key_ctx            = key_uop[sel].hdr.ctx;
    key_skip           = key_uop[sel].hdr.skip;
    key_wait_unit      = key_uop[sel].hdr.wait_unit;
    key_wait_count     = key_uop[sel].hdr.wait_count;
    key_set            = key_uop[sel].set;
    key_log_n          = key_uop[sel].log_n;
    key_addr           = key_uop[sel].addr;
    key_digit_bytes    = key_uop[sel].digit_bytes;
    key_seed           = key_uop[sel].seed;
    key_level          = key_uop[sel].level;
    key_key_level      = key_uop[sel].key_level;
    key_q_count        = key_uop[sel].q_count;
    key_p_count        = key_uop[sel].p_count;
    key_digits         = key_uop[sel].digits;
    key_group          = key_uop[sel].group;
    key_window         = key_uop[sel].window;
    key_window_row     = key_uop[sel].window_row;

    prng_valid         = prng_v[sel];
    prng_ctx           = prng_uop[sel].hdr.ctx;
    prng_skip          = prng_uop[sel].hdr.skip;
    prng_wait_unit     = prng_uop[sel].hdr.wait_unit;
    prng_wait_count    = prng_uop[sel].hdr.wait_count;
    prng_set           = prng_uop[sel].set;
    prng_log_n         = prng_uop[sel].log_n;
    prng_addr          = prng_uop[sel].addr;
    prng_digit_bytes   = prng_uop[sel].digit_bytes;
    prng_seed          = prng_uop[sel].seed;
    prng_level         = prng_uop[sel].level;
    prng_key_level     = prng_uop[sel].key_level;
    prng_q_count       = prng_uop[sel].q_count;
    prng_p_count       = prng_uop[sel].p_count;
    prng_digits        = prng_uop[sel].digits;
    prng_group         = prng_uop[sel].group;
    prng_window        = prng_uop[sel].window;
    prng_window_row    = prng_uop[sel].window_row;

    auto_valid         = auto_v[sel];
    auto_ctx           = auto_uop[sel].hdr.ctx;
    auto_skip          = auto_uop[sel].hdr.skip;
    auto_wait_unit     = auto_uop[sel].hdr.wait_unit;
    auto_wait_count    = auto_uop[sel].hdr.wait_count;
    auto_log_n         = auto_uop[sel].log_n;
    auto_k             = auto_uop[sel].k;
    auto_src_row       = auto_uop[sel].src_row;
    auto_dst_row       = auto_uop[sel].dst_row;

    rrd_valid          = rrd_req[sel].valid;
    rrd_addr           = rrd_req[sel].addr;
    rrd_beats          = rrd_req[sel].beats;
    rrd_data_ready     = rrd_req[sel].data_ready;
    ctx_abort          = abort[sel];

    lane_valid         = lane_v[sel];
    lane_ctx           = lane_uop[sel].hdr.ctx;
    lane_skip          = lane_uop[sel].hdr.skip;
    lane_wait_unit     = lane_uop[sel].hdr.wait_unit;
    lane_wait_count    = lane_uop[sel].hdr.wait_count;
    lane_op            = lane_uop[sel].op;
    lane_set           = lane_uop[sel].set;
    lane_prime         = lane_uop[sel].prime;
    lane_log_n         = lane_uop[sel].log_n;
    lane_src_a         = lane_uop[sel].src_a;
    lane_src_b         = lane_uop[sel].src_b;
    lane_src_c         = lane_uop[sel].src_c;
    lane_dst           = lane_uop[sel].dst;
    lane_lookup        = lane_uop[sel].lookup;
    lane_constant      = lane_uop[sel].constant;

    walk_valid         = walk_v[sel];
    walk_ctx           = walk_uop[sel].hdr.ctx;
    walk_skip          = walk_uop[sel].hdr.skip;
    walk_wait_unit     = walk_uop[sel].hdr.wait_unit;
    walk_wait_count    = walk_uop[sel].hdr.wait_count;
    walk_op            = walk_uop[sel].op;
    walk_set           = walk_uop[sel].set;
    walk_prime         = walk_uop[sel].prime;
    walk_log_n         = walk_uop[sel].log_n;
    walk_src_a         = walk_uop[sel].src_a;
    walk_src_b         = walk_uop[sel].src_b;
    walk_src_c         = walk_uop[sel].src_c;
    walk_dst           = walk_uop[sel].dst;
    walk_lookup        = walk_uop[sel].lookup;
    walk_constant      = walk_uop[sel].constant;

    csr_valid          = csr_v[sel];
    csr_ctx            = csr_uop[sel].hdr.ctx;
    csr_skip           = csr_uop[sel].hdr.skip;
    csr_wait_unit      = csr_uop[sel].hdr.wait_unit;
    csr_wait_count     = csr_uop[sel].hdr.wait_count;
    csr_op             = csr_uop[sel].op;
    csr_set            = csr_uop[sel].set;
    csr_addr           = csr_uop[sel].addr;
    csr_words          = csr_uop[sel].words;
    csr_size           = csr_uop[sel].size;
    csr_targets        = csr_uop[sel].targets;
    csr_slot           = csr_uop[sel].slot;

    bconv_valid        = bconv_v[sel];
    bconv_ctx          = bconv_uop[sel].hdr.ctx;
    bconv_skip         = bconv_uop[sel].hdr.skip;
    bconv_wait_unit    = bconv_uop[sel].hdr.wait_unit;
    bconv_wait_count   = bconv_uop[sel].hdr.wait_count;
    bconv_op           = bconv_uop[sel].op;
    bconv_set          = bconv_uop[sel].set;
    bconv_log_n        = bconv_uop[sel].log_n;
    bconv_level        = bconv_uop[sel].level;
    bconv_p_count      = bconv_uop[sel].p_count;
    bconv_a_count      = bconv_uop[sel].a_count;
    bconv_lift_e       = bconv_uop[sel].lift_e;
    bconv_q_count      = bconv_uop[sel].q_count;
    bconv_src_row      = bconv_uop[sel].src_row;
    bconv_aux_row      = bconv_uop[sel].aux_row;
    bconv_dst_row      = bconv_uop[sel].dst_row;
    bconv_first        = bconv_uop[sel].first;
    bconv_count        = bconv_uop[sel].count;
    bconv_partial      = bconv_uop[sel].partial;
    bconv_pair         = bconv_uop[sel].pair;
    bconv_tgt_first    = bconv_uop[sel].tgt_first;
    bconv_tgt_count    = bconv_uop[sel].tgt_count;
    bconv_window       = bconv_uop[sel].window;
    bconv_slot         = bconv_uop[sel].slot;
    bconv_src_step     = bconv_uop[sel].src_step;
    bconv_aux2_row     = bconv_uop[sel].aux2_row;
    bconv_dst2_row     = bconv_uop[sel].dst2_row;

    seq_next           = seq_n[sel];
    open_valid         = link_open[sel].valid;
    open_ctx           = link_open[sel].ctx;
    open_seq           = link_open[sel].seq;
    open_tag           = link_open[sel].tag;
    open_failed        = link_open[sel].failed;
    open_xchgs         = link_open[sel].xchgs;
    open_expect_mask   = link_open[sel].expect_mask;
    open_base_row      = link_open[sel].base_row;
    open_xchg_rows     = link_open[sel].xchg_rows;

    link_valid         = link_v[sel];
    link_ctx           = link_uop[sel].hdr.ctx;
    link_skip          = link_uop[sel].hdr.skip;
    link_wait_unit     = link_uop[sel].hdr.wait_unit;
    link_wait_count    = link_uop[sel].hdr.wait_count;
    link_xchg          = link_uop[sel].xchg;
    link_dst           = link_uop[sel].dst;
    link_bcast         = link_uop[sel].bcast;
    link_first         = link_uop[sel].first;
    link_packets       = link_uop[sel].packets;
    link_src_row       = link_uop[sel].src_row;
  end

  // ---------------------------------------------------------------------------
  // Time, issue and free probes
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle     <= '0;
      issued    <= 1'b0;
      issued_ctx <= '0;
      freed     <= 1'b0;
      freed_ctx <= '0;
    end else begin
      cycle     <= cycle + 64'd1;
      issued    <= issue[sel];
      issued_ctx <= issue_ctx[sel];
      freed     <= free[sel];
      freed_ctx <= free_ctx[sel];
    end
  end

  // expander engines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_walk         <= 1'b0;
      pushed_program      <= 1'b0;
      pushed_program_last <= 1'b0;
      pushed_program_ctx  <= '0;
      pushed_ksw          <= 1'b0;
      pushed_units        <= '0;
      program_busy        <= 1'b0;
    end else begin
      pushed_walk         <= walk_fire[sel];
      pushed_program      <= program_fire[sel];
      pushed_program_last <= program_last[sel];
      pushed_program_ctx  <= program_ctx[sel];
      pushed_ksw          <= ksw_fire[sel];
      pushed_units        <= 10'(push[sel]);
      program_busy        <= program_run[sel];
    end
  end

endmodule
