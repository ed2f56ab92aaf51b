// =============================================================================
// pt_walker.sv : shared page-table walker, eight walks in flight
// =============================================================================

`include "pt_assert.svh"

module pt_walker
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter int unsigned NUM_HARTS = 16
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Walk requests, one port per hart
  input  logic         [NUM_HARTS-1:0]  walk_valid_i,
  output logic         [NUM_HARTS-1:0]  walk_ready_o,
  input  pt_walk_req_t [NUM_HARTS-1:0]  walk_i,

  // Walk results, one hart per cycle
  output logic         [NUM_HARTS-1:0]  walk_rsp_valid_o,
  input  logic         [NUM_HARTS-1:0]  walk_rsp_ready_i,
  output pt_fill_t                      walk_rsp_o,

  // Memory
  output logic                          mem_valid_o,
  input  logic                          mem_ready_i,
  output pt_walk_mem_req_t              mem_o,
  input  logic                          mem_rsp_valid_i,
  input  pt_walk_mem_rsp_t              mem_rsp_i,

  // Purge port, on the dispatch bus
  input  logic                          purge_valid_i,
  output logic                          purge_ready_o,
  input  pt_sd_disp_t                   purge_i,
  input  logic         [NUM_HARTS-1:0]  purge_targets_i,
  output logic         [DSEQ_W-1:0]     purge_done_dseq_o,

  // Walk-cache partitions
  input  pt_part_cfg_t                  part_i
);

endmodule
