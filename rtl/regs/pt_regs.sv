// =============================================================================
// pt_regs.sv : APB4 register block
// =============================================================================

`include "pt_assert.svh"

module pt_regs
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter int unsigned NUM_HARTS = 16,
  parameter int unsigned NUM_ERR   = ERR_SRCS
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic [2:0]                cluster_id_i,

  // APB4 slave
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [APB_ADDR_W-1:0]     paddr_i,
  input  logic [APB_DATA_W-1:0]     pwdata_i,
  input  logic [APB_DATA_W/8-1:0]   pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic                      pready_o,
  output logic [APB_DATA_W-1:0]     prdata_o,
  output logic                      pslverr_o,

  // Command pages, served by pt_sd_init
  output logic                      cmd_valid_o,
  output pt_cmd_req_t               cmd_o,
  input  logic                      cmd_ready_i,
  input  logic [31:0]               cmd_rdata_i,
  input  logic                      cmd_err_i,

  // Configuration
  output logic [NUM_HARTS-1:0]      online_o,
  output logic [31:0]               sd_timeout_o,
  output pt_part_cfg_t              part_o,

  // Error log sources
  input  logic [NUM_ERR-1:0]        err_valid_i,
  output logic [NUM_ERR-1:0]        err_ready_o,
  input  pt_err_t [NUM_ERR-1:0]     err_i,
  input  logic                      err_lost_i,
  output logic                      irq_o
);

endmodule
