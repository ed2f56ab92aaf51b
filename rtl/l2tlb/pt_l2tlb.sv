// =============================================================================
// pt_l2tlb.sv : per-hart L2 TLB slice
// =============================================================================

`include "pt_assert.svh"

module pt_l2tlb
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,

  // ITLB misses
  input  logic          imiss_valid_i,
  output logic          imiss_ready_o,
  input  pt_miss_req_t  imiss_i,
  output logic          ifill_valid_o,
  output pt_fill_t      ifill_o,

  // DTLB misses
  input  logic          dmiss_valid_i,
  output logic          dmiss_ready_o,
  input  pt_miss_req_t  dmiss_i,
  output logic          dfill_valid_o,
  output pt_fill_t      dfill_o,

  // Walker
  output logic          walk_valid_o,
  input  logic          walk_ready_i,
  output pt_walk_req_t  walk_o,
  input  logic          walk_rsp_valid_i,
  output logic          walk_rsp_ready_o,
  input  pt_fill_t      walk_rsp_i,

  // Shootdown agent
  input  logic          hold_i,
  input  logic          epoch_bump_i,
  input  logic          flush_i,
  output logic          drained_o,
  output logic          busy_o,
  output logic          starving_o,
  input  logic          purge_valid_i,
  output logic          purge_ready_o,
  input  pt_purge_t     purge_i,
  output logic [AGENT_FIFO-1:0] purge_done_o,

  // Error log
  output logic          err_valid_o,
  output pt_err_t       err_o
);

endmodule
