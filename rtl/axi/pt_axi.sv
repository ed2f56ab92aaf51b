// =============================================================================
// pt_axi.sv : AXI5 manager for walks and shootdown traffic
// =============================================================================

`include "pt_assert.svh"

module pt_axi
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // Walker
  input  logic                   walk_valid_i,
  output logic                   walk_ready_o,
  input  pt_walk_mem_req_t       walk_i,
  output logic                   walk_rsp_valid_o,
  output pt_walk_mem_rsp_t       walk_rsp_o,

  // Payload reads
  input  logic                   pl_valid_i,
  output logic                   pl_ready_o,
  input  pt_pl_req_t             pl_i,
  output logic                   pl_rsp_valid_o,
  input  logic                   pl_rsp_ready_i,
  output pt_pl_rsp_t             pl_rsp_o,

  // Status and completion writes
  input  logic                   wr_valid_i,
  output logic                   wr_ready_o,
  input  pt_sd_wr_t              wr_i,
  output logic                   wr_rsp_valid_o,
  output pt_sd_wr_rsp_t          wr_rsp_o,

  // AXI5 manager
  output logic                   axi_awvalid_o,
  input  logic                   axi_awready_i,
  output logic [AXI_ID_W-1:0]    axi_awid_o,
  output logic [AXI_ADDR_W-1:0]  axi_awaddr_o,
  output logic [7:0]             axi_awlen_o,
  output logic [2:0]             axi_awsize_o,
  output logic [1:0]             axi_awburst_o,
  output logic                   axi_awlock_o,
  output logic [3:0]             axi_awcache_o,
  output logic [2:0]             axi_awprot_o,
  output logic [3:0]             axi_awqos_o,
  output logic [5:0]             axi_awatop_o,
  output logic                   axi_wvalid_o,
  input  logic                   axi_wready_i,
  output logic [AXI_DATA_W-1:0]  axi_wdata_o,
  output logic [AXI_STRB_W-1:0]  axi_wstrb_o,
  output logic                   axi_wlast_o,
  input  logic                   axi_bvalid_i,
  output logic                   axi_bready_o,
  input  logic [AXI_ID_W-1:0]    axi_bid_i,
  input  logic [1:0]             axi_bresp_i,
  output logic                   axi_arvalid_o,
  input  logic                   axi_arready_i,
  output logic [AXI_ID_W-1:0]    axi_arid_o,
  output logic [AXI_ADDR_W-1:0]  axi_araddr_o,
  output logic [7:0]             axi_arlen_o,
  output logic [2:0]             axi_arsize_o,
  output logic [1:0]             axi_arburst_o,
  output logic                   axi_arlock_o,
  output logic [3:0]             axi_arcache_o,
  output logic [2:0]             axi_arprot_o,
  output logic [3:0]             axi_arqos_o,
  input  logic                   axi_rvalid_i,
  output logic                   axi_rready_o,
  input  logic [AXI_ID_W-1:0]    axi_rid_i,
  input  logic [AXI_DATA_W-1:0]  axi_rdata_i,
  input  logic [1:0]             axi_rresp_i,
  input  logic                   axi_rlast_i
);

endmodule
