// =============================================================================
// pt_sd_dist.sv : dispatch, ack collection, status and completion
// =============================================================================

`include "pt_assert.svh"

module pt_sd_dist
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter int unsigned NUM_HARTS = 16
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic [2:0]                      cluster_id_i,

  // Requests from pt_sd_init
  input  logic                            rq_valid_i,
  output logic                            rq_ready_o,
  input  pt_sd_req_t                      rq_i,
  output logic                            act_rd_valid_o,
  output logic [SLOT_W-1:0]               act_rd_slot_o,
  output logic [ACT_IX_W-1:0]             act_rd_index_o,
  input  pt_action_t                      act_rd_i,
  output logic                            done_valid_o,
  output logic [SLOT_W-1:0]               done_slot_o,
  output logic                            done_wr_err_o,

  // Dispatch bus to the agents and the walker
  output logic                            disp_valid_o,
  output pt_sd_disp_t                     disp_o,
  output logic [NUM_HARTS-1:0]            disp_targets_o,
  input  logic [NUM_HARTS-1:0]            agent_ready_i,
  input  logic                            walker_ready_i,
  output logic [DSEQ_W-1:0]               last_dseq_o,
  input  logic [DSEQ_W-1:0]               walker_done_dseq_i,

  // Acks and hart state from the agents
  input  logic [NUM_HARTS-1:0]            ack_valid_i,
  input  pt_sd_ack_t [NUM_HARTS-1:0]      ack_i,
  input  logic [NUM_HARTS-1:0]            offline_i,

  // Configuration
  input  logic [31:0]                     timeout_i,

  // Status and completion writes
  output logic                            wr_valid_o,
  input  logic                            wr_ready_i,
  output pt_sd_wr_t                       wr_o,
  input  logic                            wr_rsp_valid_i,
  input  pt_sd_wr_rsp_t                   wr_rsp_i,

  // Error log
  output logic                            err_valid_o,
  input  logic                            err_ready_i,
  output pt_err_t                         err_o
);

endmodule
