// =============================================================================
// pt_l1tlb.sv : fully associative ITLB or DTLB
// =============================================================================

`include "pt_assert.svh"

module pt_l1tlb
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter int unsigned ENTRIES = 48
) (
  input  logic          clk_i,
  input  logic          rst_ni,

  // Hart port
  input  logic          req_valid_i,
  output logic          req_ready_o,
  input  pt_xlate_req_t req_i,
  input  pt_hart_ctx_t  csr_i,
  output logic          rsp_valid_o,
  output pt_xlate_rsp_t rsp_o,

  // Misses to the L2 slice
  output logic          miss_valid_o,
  input  logic          miss_ready_i,
  output pt_miss_req_t  miss_o,
  input  logic          fill_valid_i,
  input  pt_fill_t      fill_i,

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
