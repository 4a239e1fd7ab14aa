// =============================================================================
// rp_typedef.svh : request and response types sized by the configuration
// =============================================================================

`ifndef RP_TYPEDEF_SVH
`define RP_TYPEDEF_SVH

// Scratchpad port. Every access touches every bank once, at its own row.
// gnt is combinational on valid; read data follows the grant by RP_SPAD_LAT.
`define RP_SPAD_TYPEDEFS(CFG) \
  typedef struct packed { \
    logic                                                        valid; \
    logic                                                        write; \
    logic [rp_pkg::RP_CTX_W-1:0]                                 ctx; \
    logic [CFG.banks-1:0][rp_pkg::rp_bank_aw(CFG)-1:0]         addr; \
    logic [CFG.banks-1:0][rp_pkg::RP_BANK_BITS-1:0]            wdata; \
  } spad_req_t; \
  typedef struct packed { \
    logic                                                        gnt; \
    logic                                                        rvalid; \
    logic [rp_pkg::RP_CTX_W-1:0]                                 rctx; \
    logic [CFG.banks-1:0][rp_pkg::RP_BANK_BITS-1:0]            rdata; \
    logic                                                        err_double; \
  } spad_rsp_t;

// Lane array. No backpressure: results follow the request by RP_LANE_LAT.
// tag returns with the results unchanged.
`define RP_LANE_TYPEDEFS(CFG) \
  typedef struct packed { \
    logic                                                        valid; \
    rp_pkg::rp_lane_op_e                                         op; \
    logic [rp_pkg::RP_SET_W-1:0]                                 set; \
    logic [rp_pkg::RP_PRIME_W-1:0]                               prime; \
    logic [15:0]                                                 tag; \
    logic [CFG.lanes-1:0][CFG.word_bits-1:0]                 a; \
    logic [CFG.lanes-1:0][CFG.word_bits-1:0]                 b; \
    logic [CFG.lanes-1:0][CFG.word_bits-1:0]                 c; \
    logic [CFG.lanes-1:0][CFG.word_bits-1:0]                 d; \
  } lane_req_t; \
  typedef struct packed { \
    logic                                                        valid; \
    logic [15:0]                                                 tag; \
    logic [CFG.lanes-1:0][CFG.word_bits-1:0]                 x; \
    logic [CFG.lanes-1:0][CFG.word_bits-1:0]                 y; \
  } lane_rsp_t;

`endif
