// =============================================================================
// pt_sd_agent.sv : per-hart shootdown recipient
// =============================================================================

`include "pt_assert.svh"

module pt_sd_agent
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // Online control
  input  logic                    online_i,
  output logic                    offline_o,

  // Dispatch bus
  input  logic                    disp_valid_i,
  input  pt_sd_disp_t             disp_i,
  input  logic                    disp_target_i,
  output logic                    disp_ready_o,
  input  logic [DSEQ_W-1:0]       last_dseq_i,
  input  logic [DSEQ_W-1:0]       walker_done_dseq_i,

  // Ack to pt_sd_dist
  output logic                    ack_valid_o,
  output pt_sd_ack_t              ack_o,

  // ITLB (0), DTLB (1) and L2 slice (2)
  output logic                    hold_o,
  output logic                    epoch_bump_o,
  output logic                    flush_o,
  input  logic [2:0]              drained_i,
  input  logic [2:0]              busy_i,
  input  logic [2:0]              starving_i,
  output logic [2:0]              purge_valid_o,
  input  logic [2:0]              purge_ready_i,
  output pt_purge_t               purge_o,
  input  logic [2:0][AGENT_FIFO-1:0] purge_done_i
);

endmodule
