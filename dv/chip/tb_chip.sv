// =============================================================================
// tb_chip.sv : eight clusters with their ports brought out
// =============================================================================

module tb_chip
  import pt_cfg_pkg::*;
#(
  parameter int unsigned NUM_CLUSTERS = MAX_CLUSTERS,
  parameter int unsigned NUM_HARTS    = 2
) (
  input  logic                                                  clk_i,
  input  logic [NUM_CLUSTERS-1:0]                               rst_ni,
  input  logic [NUM_CLUSTERS-1:0]                               cold_rst_ni,

  // ---------------------------------------------------------------------------
  // ITLB ports
  // ---------------------------------------------------------------------------
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                itlb_req_valid_i,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                itlb_req_ready_o,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][TAG_W-1:0]     itlb_req_tag_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][XLEN-1:0]      itlb_req_vaddr_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                itlb_req_priv_u_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                itlb_req_virt_i,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                itlb_rsp_valid_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][TAG_W-1:0]     itlb_rsp_tag_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                itlb_rsp_fault_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][PA_W-1:0]      itlb_rsp_paddr_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][4:0]           itlb_rsp_cause_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][XLEN-1:0]      itlb_rsp_tval_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][XLEN-1:0]      itlb_rsp_tval2_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                itlb_rsp_implicit_o,

  // ---------------------------------------------------------------------------
  // DTLB ports
  // ---------------------------------------------------------------------------
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                dtlb_req_valid_i,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                dtlb_req_ready_o,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][TAG_W-1:0]     dtlb_req_tag_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][XLEN-1:0]      dtlb_req_vaddr_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                dtlb_req_store_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                dtlb_req_priv_u_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                dtlb_req_virt_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                dtlb_req_hlvx_i,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                dtlb_rsp_valid_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][TAG_W-1:0]     dtlb_rsp_tag_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                dtlb_rsp_fault_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][PA_W-1:0]      dtlb_rsp_paddr_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][4:0]           dtlb_rsp_cause_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][XLEN-1:0]      dtlb_rsp_tval_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][XLEN-1:0]      dtlb_rsp_tval2_o,
  output logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                dtlb_rsp_implicit_o,

  // ---------------------------------------------------------------------------
  // Hart context
  // ---------------------------------------------------------------------------
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][XLEN-1:0]      hart_satp_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][XLEN-1:0]      hart_vsatp_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0][XLEN-1:0]      hart_hgatp_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                hart_sum_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                hart_mxr_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                hart_vsum_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                hart_vmxr_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                hart_adue_i,
  input  logic [NUM_CLUSTERS-1:0][NUM_HARTS-1:0]                hart_hadue_i,

  // ---------------------------------------------------------------------------
  // AXI5 managers
  // ---------------------------------------------------------------------------
  output logic [NUM_CLUSTERS-1:0]                               axi_awvalid_o,
  input  logic [NUM_CLUSTERS-1:0]                               axi_awready_i,
  output logic [NUM_CLUSTERS-1:0][AXI_ID_W-1:0]                 axi_awid_o,
  output logic [NUM_CLUSTERS-1:0][AXI_ADDR_W-1:0]               axi_awaddr_o,
  output logic [NUM_CLUSTERS-1:0][7:0]                          axi_awlen_o,
  output logic [NUM_CLUSTERS-1:0][2:0]                          axi_awsize_o,
  output logic [NUM_CLUSTERS-1:0][1:0]                          axi_awburst_o,
  output logic [NUM_CLUSTERS-1:0]                               axi_awlock_o,
  output logic [NUM_CLUSTERS-1:0][3:0]                          axi_awcache_o,
  output logic [NUM_CLUSTERS-1:0][2:0]                          axi_awprot_o,
  output logic [NUM_CLUSTERS-1:0][3:0]                          axi_awqos_o,
  output logic [NUM_CLUSTERS-1:0][5:0]                          axi_awatop_o,
  output logic [NUM_CLUSTERS-1:0]                               axi_wvalid_o,
  input  logic [NUM_CLUSTERS-1:0]                               axi_wready_i,
  output logic [NUM_CLUSTERS-1:0][AXI_DATA_W-1:0]               axi_wdata_o,
  output logic [NUM_CLUSTERS-1:0][AXI_STRB_W-1:0]               axi_wstrb_o,
  output logic [NUM_CLUSTERS-1:0]                               axi_wlast_o,
  input  logic [NUM_CLUSTERS-1:0]                               axi_bvalid_i,
  output logic [NUM_CLUSTERS-1:0]                               axi_bready_o,
  input  logic [NUM_CLUSTERS-1:0][AXI_ID_W-1:0]                 axi_bid_i,
  input  logic [NUM_CLUSTERS-1:0][1:0]                          axi_bresp_i,
  output logic [NUM_CLUSTERS-1:0]                               axi_arvalid_o,
  input  logic [NUM_CLUSTERS-1:0]                               axi_arready_i,
  output logic [NUM_CLUSTERS-1:0][AXI_ID_W-1:0]                 axi_arid_o,
  output logic [NUM_CLUSTERS-1:0][AXI_ADDR_W-1:0]               axi_araddr_o,
  output logic [NUM_CLUSTERS-1:0][7:0]                          axi_arlen_o,
  output logic [NUM_CLUSTERS-1:0][2:0]                          axi_arsize_o,
  output logic [NUM_CLUSTERS-1:0][1:0]                          axi_arburst_o,
  output logic [NUM_CLUSTERS-1:0]                               axi_arlock_o,
  output logic [NUM_CLUSTERS-1:0][3:0]                          axi_arcache_o,
  output logic [NUM_CLUSTERS-1:0][2:0]                          axi_arprot_o,
  output logic [NUM_CLUSTERS-1:0][3:0]                          axi_arqos_o,
  input  logic [NUM_CLUSTERS-1:0]                               axi_rvalid_i,
  output logic [NUM_CLUSTERS-1:0]                               axi_rready_o,
  input  logic [NUM_CLUSTERS-1:0][AXI_ID_W-1:0]                 axi_rid_i,
  input  logic [NUM_CLUSTERS-1:0][AXI_DATA_W-1:0]               axi_rdata_i,
  input  logic [NUM_CLUSTERS-1:0][1:0]                          axi_rresp_i,
  input  logic [NUM_CLUSTERS-1:0]                               axi_rlast_i,

  // ---------------------------------------------------------------------------
  // APB4 register ports
  // ---------------------------------------------------------------------------
  input  logic [NUM_CLUSTERS-1:0]                               apb_psel_i,
  input  logic [NUM_CLUSTERS-1:0]                               apb_penable_i,
  input  logic [NUM_CLUSTERS-1:0]                               apb_pwrite_i,
  input  logic [NUM_CLUSTERS-1:0][APB_ADDR_W-1:0]               apb_paddr_i,
  input  logic [NUM_CLUSTERS-1:0][APB_DATA_W-1:0]               apb_pwdata_i,
  input  logic [NUM_CLUSTERS-1:0][APB_DATA_W/8-1:0]             apb_pstrb_i,
  input  logic [NUM_CLUSTERS-1:0][2:0]                          apb_pprot_i,
  output logic [NUM_CLUSTERS-1:0]                               apb_pready_o,
  output logic [NUM_CLUSTERS-1:0][APB_DATA_W-1:0]               apb_prdata_o,
  output logic [NUM_CLUSTERS-1:0]                               apb_pslverr_o,

  // ---------------------------------------------------------------------------
  // Inter-cluster links, toward the fabric model
  // ---------------------------------------------------------------------------
  output logic [NUM_CLUSTERS-1:0]                               xc_tx_valid_o,
  output logic [NUM_CLUSTERS-1:0][XC_FLIT_W-1:0]                xc_tx_flit_o,
  output logic [NUM_CLUSTERS-1:0]                               xc_tx_vc_o,
  output logic [NUM_CLUSTERS-1:0]                               xc_tx_head_o,
  output logic [NUM_CLUSTERS-1:0]                               xc_tx_tail_o,
  input  logic [NUM_CLUSTERS-1:0][1:0]                          xc_tx_credit_i,
  input  logic [NUM_CLUSTERS-1:0]                               xc_rx_valid_i,
  input  logic [NUM_CLUSTERS-1:0][XC_FLIT_W-1:0]                xc_rx_flit_i,
  input  logic [NUM_CLUSTERS-1:0]                               xc_rx_vc_i,
  input  logic [NUM_CLUSTERS-1:0]                               xc_rx_head_i,
  input  logic [NUM_CLUSTERS-1:0]                               xc_rx_tail_i,
  output logic [NUM_CLUSTERS-1:0][1:0]                          xc_rx_credit_o,

  output logic [NUM_CLUSTERS-1:0]                               irq_o
);

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    pt_top #(
      .NUM_HARTS (NUM_HARTS)
    ) u_cluster (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni[c]),
      .cold_rst_ni         (cold_rst_ni[c]),
      .cluster_id_i        (3'(c)),

      .itlb_req_valid_i    (itlb_req_valid_i[c]),
      .itlb_req_ready_o    (itlb_req_ready_o[c]),
      .itlb_req_tag_i      (itlb_req_tag_i[c]),
      .itlb_req_vaddr_i    (itlb_req_vaddr_i[c]),
      .itlb_req_priv_u_i   (itlb_req_priv_u_i[c]),
      .itlb_req_virt_i     (itlb_req_virt_i[c]),
      .itlb_rsp_valid_o    (itlb_rsp_valid_o[c]),
      .itlb_rsp_tag_o      (itlb_rsp_tag_o[c]),
      .itlb_rsp_fault_o    (itlb_rsp_fault_o[c]),
      .itlb_rsp_paddr_o    (itlb_rsp_paddr_o[c]),
      .itlb_rsp_cause_o    (itlb_rsp_cause_o[c]),
      .itlb_rsp_tval_o     (itlb_rsp_tval_o[c]),
      .itlb_rsp_tval2_o    (itlb_rsp_tval2_o[c]),
      .itlb_rsp_implicit_o (itlb_rsp_implicit_o[c]),

      .dtlb_req_valid_i    (dtlb_req_valid_i[c]),
      .dtlb_req_ready_o    (dtlb_req_ready_o[c]),
      .dtlb_req_tag_i      (dtlb_req_tag_i[c]),
      .dtlb_req_vaddr_i    (dtlb_req_vaddr_i[c]),
      .dtlb_req_store_i    (dtlb_req_store_i[c]),
      .dtlb_req_priv_u_i   (dtlb_req_priv_u_i[c]),
      .dtlb_req_virt_i     (dtlb_req_virt_i[c]),
      .dtlb_req_hlvx_i     (dtlb_req_hlvx_i[c]),
      .dtlb_rsp_valid_o    (dtlb_rsp_valid_o[c]),
      .dtlb_rsp_tag_o      (dtlb_rsp_tag_o[c]),
      .dtlb_rsp_fault_o    (dtlb_rsp_fault_o[c]),
      .dtlb_rsp_paddr_o    (dtlb_rsp_paddr_o[c]),
      .dtlb_rsp_cause_o    (dtlb_rsp_cause_o[c]),
      .dtlb_rsp_tval_o     (dtlb_rsp_tval_o[c]),
      .dtlb_rsp_tval2_o    (dtlb_rsp_tval2_o[c]),
      .dtlb_rsp_implicit_o (dtlb_rsp_implicit_o[c]),

      .hart_satp_i         (hart_satp_i[c]),
      .hart_vsatp_i        (hart_vsatp_i[c]),
      .hart_hgatp_i        (hart_hgatp_i[c]),
      .hart_sum_i          (hart_sum_i[c]),
      .hart_mxr_i          (hart_mxr_i[c]),
      .hart_vsum_i         (hart_vsum_i[c]),
      .hart_vmxr_i         (hart_vmxr_i[c]),
      .hart_adue_i         (hart_adue_i[c]),
      .hart_hadue_i        (hart_hadue_i[c]),

      .axi_awvalid_o       (axi_awvalid_o[c]),
      .axi_awready_i       (axi_awready_i[c]),
      .axi_awid_o          (axi_awid_o[c]),
      .axi_awaddr_o        (axi_awaddr_o[c]),
      .axi_awlen_o         (axi_awlen_o[c]),
      .axi_awsize_o        (axi_awsize_o[c]),
      .axi_awburst_o       (axi_awburst_o[c]),
      .axi_awlock_o        (axi_awlock_o[c]),
      .axi_awcache_o       (axi_awcache_o[c]),
      .axi_awprot_o        (axi_awprot_o[c]),
      .axi_awqos_o         (axi_awqos_o[c]),
      .axi_awatop_o        (axi_awatop_o[c]),
      .axi_wvalid_o        (axi_wvalid_o[c]),
      .axi_wready_i        (axi_wready_i[c]),
      .axi_wdata_o         (axi_wdata_o[c]),
      .axi_wstrb_o         (axi_wstrb_o[c]),
      .axi_wlast_o         (axi_wlast_o[c]),
      .axi_bvalid_i        (axi_bvalid_i[c]),
      .axi_bready_o        (axi_bready_o[c]),
      .axi_bid_i           (axi_bid_i[c]),
      .axi_bresp_i         (axi_bresp_i[c]),
      .axi_arvalid_o       (axi_arvalid_o[c]),
      .axi_arready_i       (axi_arready_i[c]),
      .axi_arid_o          (axi_arid_o[c]),
      .axi_araddr_o        (axi_araddr_o[c]),
      .axi_arlen_o         (axi_arlen_o[c]),
      .axi_arsize_o        (axi_arsize_o[c]),
      .axi_arburst_o       (axi_arburst_o[c]),
      .axi_arlock_o        (axi_arlock_o[c]),
      .axi_arcache_o       (axi_arcache_o[c]),
      .axi_arprot_o        (axi_arprot_o[c]),
      .axi_arqos_o         (axi_arqos_o[c]),
      .axi_rvalid_i        (axi_rvalid_i[c]),
      .axi_rready_o        (axi_rready_o[c]),
      .axi_rid_i           (axi_rid_i[c]),
      .axi_rdata_i         (axi_rdata_i[c]),
      .axi_rresp_i         (axi_rresp_i[c]),
      .axi_rlast_i         (axi_rlast_i[c]),

      .apb_psel_i          (apb_psel_i[c]),
      .apb_penable_i       (apb_penable_i[c]),
      .apb_pwrite_i        (apb_pwrite_i[c]),
      .apb_paddr_i         (apb_paddr_i[c]),
      .apb_pwdata_i        (apb_pwdata_i[c]),
      .apb_pstrb_i         (apb_pstrb_i[c]),
      .apb_pprot_i         (apb_pprot_i[c]),
      .apb_pready_o        (apb_pready_o[c]),
      .apb_prdata_o        (apb_prdata_o[c]),
      .apb_pslverr_o       (apb_pslverr_o[c]),

      .xc_tx_valid_o       (xc_tx_valid_o[c]),
      .xc_tx_flit_o        (xc_tx_flit_o[c]),
      .xc_tx_vc_o          (xc_tx_vc_o[c]),
      .xc_tx_head_o        (xc_tx_head_o[c]),
      .xc_tx_tail_o        (xc_tx_tail_o[c]),
      .xc_tx_credit_i      (xc_tx_credit_i[c]),
      .xc_rx_valid_i       (xc_rx_valid_i[c]),
      .xc_rx_flit_i        (xc_rx_flit_i[c]),
      .xc_rx_vc_i          (xc_rx_vc_i[c]),
      .xc_rx_head_i        (xc_rx_head_i[c]),
      .xc_rx_tail_i        (xc_rx_tail_i[c]),
      .xc_rx_credit_o      (xc_rx_credit_o[c]),

      .irq_o               (irq_o[c])
    );
  end

endmodule
