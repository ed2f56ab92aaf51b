// =============================================================================
// pt_sd_init.sv : command pages, request table and payload fetch
// =============================================================================

`include "pt_assert.svh"

module pt_sd_init
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter int unsigned NUM_HARTS = 16
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [2:0]           cluster_id_i,

  // Command pages, from pt_regs
  input  logic                 cmd_valid_i,
  input  pt_cmd_req_t          cmd_i,
  output logic                 cmd_ready_o,
  output logic [31:0]          cmd_rdata_o,
  output logic                 cmd_err_o,

  // Payload reads
  output logic                 pl_valid_o,
  input  logic                 pl_ready_i,
  output pt_pl_req_t           pl_o,
  input  logic                 pl_rsp_valid_i,
  output logic                 pl_rsp_ready_o,
  input  pt_pl_rsp_t           pl_rsp_i,

  // Decoded requests to pt_sd_dist
  output logic                 rq_valid_o,
  input  logic                 rq_ready_i,
  output pt_sd_req_t           rq_o,

  // Action reads by pt_sd_dist, data one cycle later
  input  logic                 act_rd_valid_i,
  input  logic [SLOT_W-1:0]    act_rd_slot_i,
  input  logic [ACT_IX_W-1:0]  act_rd_index_i,
  output pt_action_t           act_rd_o,

  // Slot release after the completion write
  input  logic                 done_valid_i,
  input  logic [SLOT_W-1:0]    done_slot_i,
  input  logic                 done_wr_err_i,

  // Error log
  output logic                 err_valid_o,
  input  logic                 err_ready_i,
  output pt_err_t              err_o
);

endmodule
