// =============================================================================
// pt_top.sv : porthole-tlb cluster top level
// =============================================================================

`include "pt_assert.svh"

module pt_top
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter int unsigned NUM_HARTS = 16
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                cold_rst_ni,
  input  logic [2:0]                          cluster_id_i,

  // ---------------------------------------------------------------------------
  // ITLB ports
  // ---------------------------------------------------------------------------
  input  logic [NUM_HARTS-1:0]                itlb_req_valid_i,
  output logic [NUM_HARTS-1:0]                itlb_req_ready_o,
  input  logic [NUM_HARTS-1:0][TAG_W-1:0]     itlb_req_tag_i,
  input  logic [NUM_HARTS-1:0][XLEN-1:0]      itlb_req_vaddr_i,
  input  logic [NUM_HARTS-1:0]                itlb_req_priv_u_i,
  input  logic [NUM_HARTS-1:0]                itlb_req_virt_i,
  output logic [NUM_HARTS-1:0]                itlb_rsp_valid_o,
  output logic [NUM_HARTS-1:0][TAG_W-1:0]     itlb_rsp_tag_o,
  output logic [NUM_HARTS-1:0]                itlb_rsp_fault_o,
  output logic [NUM_HARTS-1:0][PA_W-1:0]      itlb_rsp_paddr_o,
  output logic [NUM_HARTS-1:0][4:0]           itlb_rsp_cause_o,
  output logic [NUM_HARTS-1:0][XLEN-1:0]      itlb_rsp_tval_o,
  output logic [NUM_HARTS-1:0][XLEN-1:0]      itlb_rsp_tval2_o,
  output logic [NUM_HARTS-1:0]                itlb_rsp_implicit_o,

  // ---------------------------------------------------------------------------
  // DTLB ports
  // ---------------------------------------------------------------------------
  input  logic [NUM_HARTS-1:0]                dtlb_req_valid_i,
  output logic [NUM_HARTS-1:0]                dtlb_req_ready_o,
  input  logic [NUM_HARTS-1:0][TAG_W-1:0]     dtlb_req_tag_i,
  input  logic [NUM_HARTS-1:0][XLEN-1:0]      dtlb_req_vaddr_i,
  input  logic [NUM_HARTS-1:0]                dtlb_req_store_i,
  input  logic [NUM_HARTS-1:0]                dtlb_req_priv_u_i,
  input  logic [NUM_HARTS-1:0]                dtlb_req_virt_i,
  input  logic [NUM_HARTS-1:0]                dtlb_req_hlvx_i,
  output logic [NUM_HARTS-1:0]                dtlb_rsp_valid_o,
  output logic [NUM_HARTS-1:0][TAG_W-1:0]     dtlb_rsp_tag_o,
  output logic [NUM_HARTS-1:0]                dtlb_rsp_fault_o,
  output logic [NUM_HARTS-1:0][PA_W-1:0]      dtlb_rsp_paddr_o,
  output logic [NUM_HARTS-1:0][4:0]           dtlb_rsp_cause_o,
  output logic [NUM_HARTS-1:0][XLEN-1:0]      dtlb_rsp_tval_o,
  output logic [NUM_HARTS-1:0][XLEN-1:0]      dtlb_rsp_tval2_o,
  output logic [NUM_HARTS-1:0]                dtlb_rsp_implicit_o,

  // ---------------------------------------------------------------------------
  // Translation context per hart
  // ---------------------------------------------------------------------------
  input  logic [NUM_HARTS-1:0][XLEN-1:0]      hart_satp_i,
  input  logic [NUM_HARTS-1:0][XLEN-1:0]      hart_vsatp_i,
  input  logic [NUM_HARTS-1:0][XLEN-1:0]      hart_hgatp_i,
  input  logic [NUM_HARTS-1:0]                hart_sum_i,
  input  logic [NUM_HARTS-1:0]                hart_mxr_i,
  input  logic [NUM_HARTS-1:0]                hart_vsum_i,
  input  logic [NUM_HARTS-1:0]                hart_vmxr_i,
  input  logic [NUM_HARTS-1:0]                hart_adue_i,
  input  logic [NUM_HARTS-1:0]                hart_hadue_i,

  // ---------------------------------------------------------------------------
  // AXI5 manager
  // ---------------------------------------------------------------------------
  output logic                                axi_awvalid_o,
  input  logic                                axi_awready_i,
  output logic [AXI_ID_W-1:0]                 axi_awid_o,
  output logic [AXI_ADDR_W-1:0]               axi_awaddr_o,
  output logic [7:0]                          axi_awlen_o,
  output logic [2:0]                          axi_awsize_o,
  output logic [1:0]                          axi_awburst_o,
  output logic                                axi_awlock_o,
  output logic [3:0]                          axi_awcache_o,
  output logic [2:0]                          axi_awprot_o,
  output logic [3:0]                          axi_awqos_o,
  output logic [5:0]                          axi_awatop_o,
  output logic                                axi_wvalid_o,
  input  logic                                axi_wready_i,
  output logic [AXI_DATA_W-1:0]               axi_wdata_o,
  output logic [AXI_STRB_W-1:0]               axi_wstrb_o,
  output logic                                axi_wlast_o,
  input  logic                                axi_bvalid_i,
  output logic                                axi_bready_o,
  input  logic [AXI_ID_W-1:0]                 axi_bid_i,
  input  logic [1:0]                          axi_bresp_i,
  output logic                                axi_arvalid_o,
  input  logic                                axi_arready_i,
  output logic [AXI_ID_W-1:0]                 axi_arid_o,
  output logic [AXI_ADDR_W-1:0]               axi_araddr_o,
  output logic [7:0]                          axi_arlen_o,
  output logic [2:0]                          axi_arsize_o,
  output logic [1:0]                          axi_arburst_o,
  output logic                                axi_arlock_o,
  output logic [3:0]                          axi_arcache_o,
  output logic [2:0]                          axi_arprot_o,
  output logic [3:0]                          axi_arqos_o,
  input  logic                                axi_rvalid_i,
  output logic                                axi_rready_o,
  input  logic [AXI_ID_W-1:0]                 axi_rid_i,
  input  logic [AXI_DATA_W-1:0]               axi_rdata_i,
  input  logic [1:0]                          axi_rresp_i,
  input  logic                                axi_rlast_i,

  // ---------------------------------------------------------------------------
  // APB4 slave
  // ---------------------------------------------------------------------------
  input  logic                                apb_psel_i,
  input  logic                                apb_penable_i,
  input  logic                                apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0]               apb_paddr_i,
  input  logic [APB_DATA_W-1:0]               apb_pwdata_i,
  input  logic [APB_DATA_W/8-1:0]             apb_pstrb_i,
  input  logic [2:0]                          apb_pprot_i,
  output logic                                apb_pready_o,
  output logic [APB_DATA_W-1:0]               apb_prdata_o,
  output logic                                apb_pslverr_o,

  // ---------------------------------------------------------------------------
  // Inter-cluster links
  // ---------------------------------------------------------------------------
  output logic                                xc_tx_valid_o,
  output logic [XC_FLIT_W-1:0]                xc_tx_flit_o,
  output logic                                xc_tx_vc_o,
  output logic                                xc_tx_head_o,
  output logic                                xc_tx_tail_o,
  input  logic [1:0]                          xc_tx_credit_i,
  input  logic                                xc_rx_valid_i,
  input  logic [XC_FLIT_W-1:0]                xc_rx_flit_i,
  input  logic                                xc_rx_vc_i,
  input  logic                                xc_rx_head_i,
  input  logic                                xc_rx_tail_i,
  output logic [1:0]                          xc_rx_credit_o,

  // ---------------------------------------------------------------------------
  // Error interrupt
  // ---------------------------------------------------------------------------
  output logic                                irq_o
);

  localparam int unsigned NUM_ERR = ERR_SRCS;
  localparam int unsigned LOST_W  = $clog2(4 * NUM_HARTS + 2);

  logic rst_any_n;
  logic rst_n;
  logic cold_n;

  // Walker side
  logic         [NUM_HARTS-1:0] walk_valid;
  logic         [NUM_HARTS-1:0] walk_ready;
  pt_walk_req_t [NUM_HARTS-1:0] walk_req;
  pt_hart_ctx_t [NUM_HARTS-1:0] live_csr;
  logic         [NUM_HARTS-1:0] walk_rsp_valid;
  pt_fill_t                     walk_rsp;
  logic         [NUM_HARTS-1:0] walk_rsp_credit;
  logic [NUM_HARTS-1:0][EPOCH_W-1:0] walk_epoch;
  logic         [NUM_HARTS-1:0] walk_stale;
  logic                         mem_valid;
  logic                         mem_ready;
  pt_walk_mem_req_t             mem_req;
  logic                         mem_rsp_valid;
  pt_walk_mem_rsp_t             mem_rsp;

  // Shootdown fabric
  logic                         cmd_valid;
  pt_cmd_req_t                  cmd_req;
  logic                         cmd_ready;
  logic [31:0]                  cmd_rdata;
  logic                         cmd_err;
  logic                         pl_valid;
  logic                         pl_ready;
  pt_pl_req_t                   pl_req;
  logic                         pl_rsp_valid;
  logic                         pl_rsp_ready;
  pt_pl_rsp_t                   pl_rsp;
  logic                         rq_valid;
  logic                         rq_ready;
  pt_sd_req_t                   rq;
  logic                         act_rd_valid;
  logic [SLOT_W-1:0]            act_rd_slot;
  logic [ACT_IX_W-1:0]          act_rd_index;
  pt_action_t                   act_rd;
  logic                         done_valid;
  logic [SLOT_W-1:0]            done_slot;
  logic                         done_wr_err;

  // Walker purge queue entry
  typedef struct packed {
    pt_sd_disp_t          disp;
    logic [NUM_HARTS-1:0] targets;
  } pt_sd_purge_entry_t;

  logic                         disp_valid;
  pt_sd_disp_t                  disp;
  logic [NUM_HARTS-1:0]         disp_targets;
  logic                         disp_stage_valid;
  pt_sd_disp_t                  disp_stage;
  logic [NUM_HARTS-1:0]         disp_stage_targets;
  logic [NUM_HARTS-1:0]         online_stage;
  logic [DSEQ_W-1:0]            last_dseq;
  logic [DSEQ_W-1:0]            last_dseq_stage;
  logic [NUM_HARTS-1:0]         agent_credit;
  logic [NUM_HARTS-1:0]         agent_credit_q;
  logic                         walker_credit_q;
  logic                         purge_q_valid;
  logic                         walker_purge_ready;
  logic                         walker_purge_pop;
  pt_sd_purge_entry_t           purge_q_head;
  logic [DSEQ_W-1:0]            walker_done_dseq;
  logic [DSEQ_W-1:0]            walker_done_q;
  logic [NUM_HARTS-1:0]         ack_valid;
  pt_sd_ack_t [NUM_HARTS-1:0]   ack;
  logic [NUM_HARTS-1:0]         ack_valid_q;
  pt_sd_ack_t [NUM_HARTS-1:0]   ack_q;
  logic [NUM_HARTS-1:0]         offline;
  logic                         wr_valid;
  logic                         wr_ready;
  pt_sd_wr_t                    wr_req;
  logic                         wr_rsp_valid;
  pt_sd_wr_rsp_t                wr_rsp;

  // Inter-cluster unit and the distributor
  logic                               rmt_valid;
  logic                               rmt_ready;
  pt_sd_req_t                         rmt;
  logic                               rmt_rd_valid;
  logic                               rmt_rd_ready;
  logic [SLOT_W-1:0]                  rmt_rd_ctx;
  logic [ACT_IX_W-1:0]                rmt_rd_index;
  pt_action_t                         rmt_rd;
  logic                               rmt_ack_valid;
  logic                               rmt_ack_ready;
  logic [SLOT_W-1:0]                  rmt_ack_ctx;
  logic [2*HARTS_PER_CL-1:0]          rmt_ack_word;
  logic [SLOTS-1:0][MAX_CLUSTERS-1:0] rmt_pend;
  logic                               rmt_take_valid;
  logic                               rmt_take_ready;
  logic [SLOT_W-1:0]                  rmt_take_slot;
  logic [2:0]                         rmt_take_cluster;
  logic [SEQ_W-1:0]                   rmt_take_seq;
  logic [3:0]                         rmt_take_origin;
  logic [ACT_IX_W:0]                  rmt_take_count;
  logic [HARTS_PER_CL-1:0]            rmt_take_harts;
  logic                               rmt_hold_valid;
  logic [SLOT_W-1:0]                  rmt_hold_slot;
  logic                               rmt_cancel_valid;
  logic [SLOT_W-1:0]                  rmt_cancel_slot;
  logic                               rmt_act_rd_valid;
  logic                               rmt_act_rd_grant;
  logic [SLOT_W-1:0]                  rmt_act_rd_slot;
  logic [ACT_IX_W-1:0]                rmt_act_rd_index;
  logic                               rmt_res_valid;
  logic                               rmt_res_ready;
  logic [SLOT_W-1:0]                  rmt_res_slot;
  logic [SEQ_W-1:0]                   rmt_res_seq;
  logic [2:0]                         rmt_res_cluster;
  logic [2*HARTS_PER_CL-1:0]          rmt_res_word;
  logic                               rmt_hello_valid;
  logic [2:0]                         rmt_hello_cluster;

  // Configuration and errors
  logic [NUM_HARTS-1:0]         online;
  logic [31:0]                  sd_timeout;
  pt_part_cfg_t                 part_cfg;
  logic [NUM_ERR-1:0]           err_valid;
  logic [NUM_ERR-1:0]           err_ready;
  pt_err_t [NUM_ERR-1:0]        err;
  logic [NUM_HARTS-1:0]         tlb_err_valid;
  pt_err_t [NUM_HARTS-1:0]      tlb_err;
  logic [NUM_HARTS-1:0]         tlb_err_ready;
  logic [NUM_HARTS-1:0][2:0]    tlb_err_lost;
  logic [NUM_HARTS-1:0]         tlb_err_lost_all;
  logic [4*NUM_HARTS-1:0]       err_lost_q;

  // Event counters
  pt_hart_event_t [NUM_HARTS-1:0] hart_event;
  logic                         walk_restart_event;
  logic                         sd_request_event_q;
  logic                         sd_timeout_event_q;
  logic                         ack_dropped_event;

  // ===========================================================================
  // Reset
  // ===========================================================================
  assign rst_any_n = rst_ni & cold_rst_ni;

  pt_reset_sync u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_any_n),
    .rst_no (rst_n)
  );

  // Cold reset alone, for the link generation
  pt_reset_sync u_cold_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (cold_rst_ni),
    .rst_no (cold_n)
  );

  // ===========================================================================
  // Per-hart translation path and agent
  // ===========================================================================
  for (genvar hart = 0; hart < NUM_HARTS; hart++) begin : g_hart
    pt_hart_ctx_t        csr;
    pt_xlate_req_t       ireq;
    pt_xlate_req_t       dreq;
    pt_xlate_rsp_t       irsp;
    pt_xlate_rsp_t       drsp;
    logic                imiss_valid;
    logic                imiss_ready;
    pt_miss_req_t        imiss;
    logic                ifill_valid;
    pt_fill_t            ifill;
    logic                dmiss_valid;
    logic                dmiss_ready;
    pt_miss_req_t        dmiss;
    logic                dfill_valid;
    pt_fill_t            dfill;
    logic                hold;
    logic                close;
    logic                itlb_ready;
    logic                dtlb_ready;
    logic                epoch_bump;
    logic                flush;
    logic [2:0]          drained;
    logic [2:0]          busy;
    logic [2:0]          starving;
    logic [2:0]          purge_valid;
    logic [2:0]          purge_ready;
    pt_purge_t           purge;
    logic [2:0][AGENT_FIFO-1:0] purge_done;
    logic [2:0]          array_err_valid;
    pt_err_t [2:0]       array_err;
    pt_err_t [2:0]       array_err_hart;
    pt_purge_count_t     itlb_count;
    pt_purge_count_t     dtlb_count;
    pt_purge_count_t     l2_count;
    logic                l2_miss_event;
    logic                l2_merge_event;
    logic                l2_stale_event;
    pt_hart_event_t      event_q;

    // Context and request fields
    assign csr.satp   = hart_satp_i[hart];
    assign csr.vsatp  = hart_vsatp_i[hart];
    assign csr.hgatp  = hart_hgatp_i[hart];
    assign csr.sum    = hart_sum_i[hart];
    assign csr.mxr    = hart_mxr_i[hart];
    assign csr.vsum   = hart_vsum_i[hart];
    assign csr.vmxr   = hart_vmxr_i[hart];
    assign csr.adue   = hart_adue_i[hart];
    assign csr.hadue  = hart_hadue_i[hart];

    // Registered view of the address translation registers, against which
    // the TLBs and the walker check a request's context before they fill. A
    // request is still accepted with the raw inputs.
    pt_hart_ctx_t        live_csr_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        live_csr_q <= '0;
      end else begin
        live_csr_q       <= '0;
        live_csr_q.satp  <= hart_satp_i[hart];
        live_csr_q.vsatp <= HYP ? hart_vsatp_i[hart] : '0;
        live_csr_q.hgatp <= HYP ? hart_hgatp_i[hart] : '0;
      end
    end

    assign live_csr[hart] = live_csr_q;

    assign ireq.tag    = itlb_req_tag_i[hart];
    assign ireq.vaddr  = itlb_req_vaddr_i[hart];
    assign ireq.access = ACC_FETCH;
    assign ireq.priv_u = itlb_req_priv_u_i[hart];
    assign ireq.virt   = HYP && itlb_req_virt_i[hart];
    assign ireq.hlvx   = 1'b0;

    assign dreq.tag    = dtlb_req_tag_i[hart];
    assign dreq.vaddr  = dtlb_req_vaddr_i[hart];
    assign dreq.access = dtlb_req_store_i[hart] ? ACC_STORE : ACC_LOAD;
    assign dreq.priv_u = dtlb_req_priv_u_i[hart];
    assign dreq.virt   = HYP && dtlb_req_virt_i[hart];
    assign dreq.hlvx   = HYP && dtlb_req_hlvx_i[hart];

    assign itlb_rsp_tag_o[hart]      = irsp.tag;
    assign itlb_rsp_fault_o[hart]    = irsp.fault;
    assign itlb_rsp_paddr_o[hart]    = irsp.paddr;
    assign itlb_rsp_cause_o[hart]    = irsp.cause;
    assign itlb_rsp_tval_o[hart]     = irsp.tval;
    assign itlb_rsp_tval2_o[hart]    = irsp.tval2;
    assign itlb_rsp_implicit_o[hart] = irsp.implicit;

    assign dtlb_rsp_tag_o[hart]      = drsp.tag;
    assign dtlb_rsp_fault_o[hart]    = drsp.fault;
    assign dtlb_rsp_paddr_o[hart]    = drsp.paddr;
    assign dtlb_rsp_cause_o[hart]    = drsp.cause;
    assign dtlb_rsp_tval_o[hart]     = drsp.tval;
    assign dtlb_rsp_tval2_o[hart]    = drsp.tval2;
    assign dtlb_rsp_implicit_o[hart] = drsp.implicit;

    // -------------------------------------------------------------------------
    // ITLB
    // -------------------------------------------------------------------------
    pt_l1tlb #(
      .ENTRIES (ITLB_ENTRIES)
    ) u_itlb (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .req_valid_i   (itlb_req_valid_i[hart] && !close),
      .req_ready_o   (itlb_ready),
      .req_i         (ireq),
      .csr_i         (csr),
      .live_csr_i    (live_csr_q),
      .rsp_valid_o   (itlb_rsp_valid_o[hart]),
      .rsp_o         (irsp),
      .miss_valid_o  (imiss_valid),
      .miss_ready_i  (imiss_ready),
      .miss_o        (imiss),
      .fill_valid_i  (ifill_valid),
      .fill_i        (ifill),
      .hold_i        (hold),
      .epoch_bump_i  (epoch_bump),
      .flush_i       (flush),
      .drained_o     (drained[0]),
      .busy_o        (busy[0]),
      .starving_o    (starving[0]),
      .purge_valid_i (purge_valid[0]),
      .purge_ready_o (purge_ready[0]),
      .purge_i       (purge),
      .purge_done_o  (purge_done[0]),
      .err_valid_o   (array_err_valid[0]),
      .err_o         (array_err[0]),
      .purge_count_o (itlb_count)
    );

    // -------------------------------------------------------------------------
    // DTLB
    // -------------------------------------------------------------------------
    pt_l1tlb #(
      .ENTRIES (DTLB_ENTRIES)
    ) u_dtlb (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .req_valid_i   (dtlb_req_valid_i[hart] && !close),
      .req_ready_o   (dtlb_ready),
      .req_i         (dreq),
      .csr_i         (csr),
      .live_csr_i    (live_csr_q),
      .rsp_valid_o   (dtlb_rsp_valid_o[hart]),
      .rsp_o         (drsp),
      .miss_valid_o  (dmiss_valid),
      .miss_ready_i  (dmiss_ready),
      .miss_o        (dmiss),
      .fill_valid_i  (dfill_valid),
      .fill_i        (dfill),
      .hold_i        (hold),
      .epoch_bump_i  (epoch_bump),
      .flush_i       (flush),
      .drained_o     (drained[1]),
      .busy_o        (busy[1]),
      .starving_o    (starving[1]),
      .purge_valid_i (purge_valid[1]),
      .purge_ready_o (purge_ready[1]),
      .purge_i       (purge),
      .purge_done_o  (purge_done[1]),
      .err_valid_o   (array_err_valid[1]),
      .err_o         (array_err[1]),
      .purge_count_o (dtlb_count)
    );

    // -------------------------------------------------------------------------
    // L2 slice
    // -------------------------------------------------------------------------
    logic [EPOCH_W-1:0] slice_epoch;
    logic               slice_credit;
    logic [EPOCH_W-1:0] walk_epoch_q;
    logic               walk_rsp_credit_q;

    // The slice's epoch and result credits are registered once on their way
    // across to the walker
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        walk_epoch_q      <= '0;
        walk_rsp_credit_q <= 1'b0;
      end else begin
        walk_epoch_q      <= slice_epoch;
        walk_rsp_credit_q <= slice_credit;
      end
    end

    assign walk_epoch[hart]      = walk_epoch_q;
    assign walk_rsp_credit[hart] = walk_rsp_credit_q;

    pt_l2tlb u_l2tlb (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .live_csr_i       (live_csr_q),
      .imiss_valid_i    (imiss_valid),
      .imiss_ready_o    (imiss_ready),
      .imiss_i          (imiss),
      .ifill_valid_o    (ifill_valid),
      .ifill_o          (ifill),
      .dmiss_valid_i    (dmiss_valid),
      .dmiss_ready_o    (dmiss_ready),
      .dmiss_i          (dmiss),
      .dfill_valid_o    (dfill_valid),
      .dfill_o          (dfill),
      .walk_valid_o     (walk_valid[hart]),
      .walk_ready_i     (walk_ready[hart]),
      .walk_o           (walk_req[hart]),
      .walk_rsp_valid_i (walk_rsp_valid[hart]),
      .walk_rsp_i       (walk_rsp),
      .walk_rsp_credit_o (slice_credit),
      .epoch_o          (slice_epoch),
      .hold_i           (hold),
      .epoch_bump_i     (epoch_bump),
      .flush_i          (flush),
      .drained_o        (drained[2]),
      .busy_o           (busy[2]),
      .starving_o       (starving[2]),
      .purge_valid_i    (purge_valid[2]),
      .purge_ready_o    (purge_ready[2]),
      .purge_i          (purge),
      .purge_done_o     (purge_done[2]),
      .err_valid_o      (array_err_valid[2]),
      .err_o            (array_err[2]),
      .miss_event_o     (l2_miss_event),
      .merge_event_o    (l2_merge_event),
      .stale_event_o    (l2_stale_event),
      .purge_count_o    (l2_count)
    );

    // -------------------------------------------------------------------------
    // Shootdown agent
    // -------------------------------------------------------------------------
    pt_sd_agent u_agent (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .online_i           (online_stage[hart]),
      .offline_o          (offline[hart]),
      .disp_valid_i       (disp_stage_valid),
      .disp_i             (disp_stage),
      .disp_target_i      (disp_stage_targets[hart]),
      .disp_credit_o      (agent_credit[hart]),
      .last_dseq_i        (last_dseq_stage),
      .walker_done_dseq_i (walker_done_q),
      .ack_valid_o        (ack_valid[hart]),
      .ack_o              (ack[hart]),
      .hold_o             (hold),
      .close_o            (close),
      .epoch_bump_o       (epoch_bump),
      .flush_o            (flush),
      .drained_i          (drained),
      .busy_i             (busy),
      .starving_i         (starving),
      .purge_valid_o      (purge_valid),
      .purge_ready_i      (purge_ready),
      .purge_o            (purge),
      .purge_done_i       (purge_done)
    );

    // A hart going offline or coming back takes no new request, while the
    // requests it has already accepted still finish.
    assign itlb_req_ready_o[hart] = itlb_ready && !close;
    assign dtlb_req_ready_o[hart] = dtlb_ready && !close;

    // Parity and multiple-hit reports, one per cycle per hart
    always_comb begin
      for (int unsigned array = 0; array < 3; array++) begin
        array_err_hart[array]      = array_err[array];
        array_err_hart[array].hart = 4'(hart);
      end
    end

    pt_err_merge #(
      .N (3)
    ) u_err_merge (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .err_valid_i     (array_err_valid),
      .err_i           (array_err_hart),
      .err_valid_o     (tlb_err_valid[hart]),
      .err_ready_i     (tlb_err_ready[hart]),
      .err_o           (tlb_err[hart]),
      // The lost count takes every report from the vector
      // verilator lint_off PINCONNECTEMPTY
      .err_lost_o      (),
      // verilator lint_on PINCONNECTEMPTY
      .err_lost_each_o (tlb_err_lost[hart])
    );

    // Events of the hart, registered before they travel to the counters
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        event_q <= '0;
      end else begin
        event_q.itlb_lookup <= itlb_req_valid_i[hart] && itlb_req_ready_o[hart];
        event_q.itlb_miss   <= imiss_valid && imiss_ready;
        event_q.dtlb_lookup <= dtlb_req_valid_i[hart] && dtlb_req_ready_o[hart];
        event_q.dtlb_miss   <= dmiss_valid && dmiss_ready;
        event_q.l2_lookup   <= 2'(imiss_valid && imiss_ready) + 2'(dmiss_valid && dmiss_ready);
        event_q.l2_miss     <= l2_miss_event;
        event_q.merged_miss <= l2_merge_event;
        event_q.walk        <= walk_valid[hart] && walk_ready[hart];
        event_q.walk_done   <= walk_rsp_valid[hart];
        event_q.walk_stale  <= walk_stale[hart];
        event_q.stale_fill  <= l2_stale_event;
        event_q.sd_action   <= disp_stage_valid && disp_stage_targets[hart];
        event_q.hold        <= hold;
        event_q.array_error <= 2'($countones(array_err_valid));
        event_q.purged      <= itlb_count.purged + dtlb_count.purged + l2_count.purged;
        event_q.overpurged  <= itlb_count.overpurged + dtlb_count.overpurged
                               + l2_count.overpurged;
      end
    end

    assign hart_event[hart] = event_q;
  end

  // ===========================================================================
  // Dispatch broadcast
  // ===========================================================================
  // The distributor sends an action only with a credit of every target and of
  // the walker's purge queue. One register stage carries it, with last_dseq and
  // the online mask, to every agent and the purge queue in the same cycle.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      disp_stage_valid   <= 1'b0;
      disp_stage_targets <= '0;
      last_dseq_stage    <= '0;
      online_stage       <= '1;
    end else begin
      disp_stage_valid   <= disp_valid;
      disp_stage_targets <= disp_valid ? disp_targets : '0;
      last_dseq_stage    <= last_dseq;
      online_stage       <= online;
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_valid) begin
      disp_stage <= disp;
    end
  end

  // Walker purge queue, never full thanks to the walker's credits
  logic                                  purge_q_push_ready;
  logic [$clog2(WALK_PURGE_Q + 1)-1:0]   purge_q_count;

  pt_fifo #(
    .DEPTH (WALK_PURGE_Q),
    .T     (pt_sd_purge_entry_t)
  ) u_purge_q (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .flush_i      (1'b0),
    .push_valid_i (disp_stage_valid),
    .push_ready_o (purge_q_push_ready),
    .push_i       ('{disp: disp_stage, targets: disp_stage_targets}),
    .pop_valid_o  (purge_q_valid),
    .pop_ready_i  (walker_purge_ready),
    .pop_o        (purge_q_head),
    .count_o      (purge_q_count)
  );

  assign walker_purge_pop = purge_q_valid && walker_purge_ready;

  // Credits, acks and the walker's done sequence, registered once on their
  // way back to the distributor. The agents read the same done register as
  // the distributor, so both see the walker's progress in the same cycle.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      agent_credit_q  <= '0;
      walker_credit_q <= 1'b0;
      walker_done_q   <= '0;
      ack_valid_q     <= '0;
    end else begin
      agent_credit_q  <= agent_credit;
      walker_credit_q <= walker_purge_pop;
      walker_done_q   <= walker_done_dseq;
      ack_valid_q     <= ack_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    ack_q <= ack;
  end

  `PT_ASSERT(purge_q_room, disp_stage_valid |-> purge_q_push_ready, clk_i, rst_n)
  `PT_ASSERT(purge_q_bound, 32'(purge_q_count) <= WALK_PURGE_Q, clk_i, rst_n)

  // ===========================================================================
  // Walker
  // ===========================================================================
  pt_walker #(
    .NUM_HARTS (NUM_HARTS)
  ) u_walker (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .walk_valid_i      (walk_valid),
    .walk_ready_o      (walk_ready),
    .walk_i            (walk_req),
    .walk_epoch_i      (walk_epoch),
    .walk_stale_o      (walk_stale),
    .walk_rsp_valid_o  (walk_rsp_valid),
    .walk_rsp_o        (walk_rsp),
    .walk_rsp_credit_i (walk_rsp_credit),
    .mem_valid_o       (mem_valid),
    .mem_ready_i       (mem_ready),
    .mem_o             (mem_req),
    .mem_rsp_valid_i   (mem_rsp_valid),
    .mem_rsp_i         (mem_rsp),
    .purge_valid_i     (purge_q_valid),
    .purge_ready_o     (walker_purge_ready),
    .purge_i           (purge_q_head.disp),
    .purge_targets_i   (purge_q_head.targets),
    .purge_done_dseq_o (walker_done_dseq),
    .part_i            (part_cfg),
    .hart_csr_i        (live_csr),
    .restart_event_o   (walk_restart_event)
  );

  // ===========================================================================
  // AXI manager
  // ===========================================================================
  pt_axi u_axi (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .walk_valid_i     (mem_valid),
    .walk_ready_o     (mem_ready),
    .walk_i           (mem_req),
    .walk_rsp_valid_o (mem_rsp_valid),
    .walk_rsp_o       (mem_rsp),
    .pl_valid_i       (pl_valid),
    .pl_ready_o       (pl_ready),
    .pl_i             (pl_req),
    .pl_rsp_valid_o   (pl_rsp_valid),
    .pl_rsp_ready_i   (pl_rsp_ready),
    .pl_rsp_o         (pl_rsp),
    .wr_valid_i       (wr_valid),
    .wr_ready_o       (wr_ready),
    .wr_i             (wr_req),
    .wr_rsp_valid_o   (wr_rsp_valid),
    .wr_rsp_o         (wr_rsp),
    .axi_awvalid_o    (axi_awvalid_o),
    .axi_awready_i    (axi_awready_i),
    .axi_awid_o       (axi_awid_o),
    .axi_awaddr_o     (axi_awaddr_o),
    .axi_awlen_o      (axi_awlen_o),
    .axi_awsize_o     (axi_awsize_o),
    .axi_awburst_o    (axi_awburst_o),
    .axi_awlock_o     (axi_awlock_o),
    .axi_awcache_o    (axi_awcache_o),
    .axi_awprot_o     (axi_awprot_o),
    .axi_awqos_o      (axi_awqos_o),
    .axi_awatop_o     (axi_awatop_o),
    .axi_wvalid_o     (axi_wvalid_o),
    .axi_wready_i     (axi_wready_i),
    .axi_wdata_o      (axi_wdata_o),
    .axi_wstrb_o      (axi_wstrb_o),
    .axi_wlast_o      (axi_wlast_o),
    .axi_bvalid_i     (axi_bvalid_i),
    .axi_bready_o     (axi_bready_o),
    .axi_bid_i        (axi_bid_i),
    .axi_bresp_i      (axi_bresp_i),
    .axi_arvalid_o    (axi_arvalid_o),
    .axi_arready_i    (axi_arready_i),
    .axi_arid_o       (axi_arid_o),
    .axi_araddr_o     (axi_araddr_o),
    .axi_arlen_o      (axi_arlen_o),
    .axi_arsize_o     (axi_arsize_o),
    .axi_arburst_o    (axi_arburst_o),
    .axi_arlock_o     (axi_arlock_o),
    .axi_arcache_o    (axi_arcache_o),
    .axi_arprot_o     (axi_arprot_o),
    .axi_arqos_o      (axi_arqos_o),
    .axi_rvalid_i     (axi_rvalid_i),
    .axi_rready_o     (axi_rready_o),
    .axi_rid_i        (axi_rid_i),
    .axi_rdata_i      (axi_rdata_i),
    .axi_rresp_i      (axi_rresp_i),
    .axi_rlast_i      (axi_rlast_i)
  );

  // ===========================================================================
  // Shootdown initiator and distributor
  // ===========================================================================
  pt_sd_init #(
    .NUM_HARTS (NUM_HARTS)
  ) u_sd_init (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cluster_id_i   (cluster_id_i),
    .cmd_valid_i    (cmd_valid),
    .cmd_i          (cmd_req),
    .cmd_ready_o    (cmd_ready),
    .cmd_rdata_o    (cmd_rdata),
    .cmd_err_o      (cmd_err),
    .pl_valid_o     (pl_valid),
    .pl_ready_i     (pl_ready),
    .pl_o           (pl_req),
    .pl_rsp_valid_i (pl_rsp_valid),
    .pl_rsp_ready_o (pl_rsp_ready),
    .pl_rsp_i       (pl_rsp),
    .rq_valid_o     (rq_valid),
    .rq_ready_i     (rq_ready),
    .rq_o           (rq),
    .act_rd_valid_i (act_rd_valid),
    .act_rd_slot_i  (act_rd_slot),
    .act_rd_index_i (act_rd_index),
    .act_rd_o       (act_rd),
    .done_valid_i   (done_valid),
    .done_slot_i    (done_slot),
    .done_wr_err_i  (done_wr_err),
    .hold_valid_i   (rmt_hold_valid),
    .hold_slot_i    (rmt_hold_slot),
    .err_valid_o    (err_valid[ERR_SRC_INIT]),
    .err_ready_i    (err_ready[ERR_SRC_INIT]),
    .err_o          (err[ERR_SRC_INIT])
  );

  pt_sd_dist #(
    .NUM_HARTS (NUM_HARTS)
  ) u_sd_dist (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .cluster_id_i       (cluster_id_i),
    .rq_valid_i         (rq_valid),
    .rq_ready_o         (rq_ready),
    .rq_i               (rq),
    .act_rd_valid_o     (act_rd_valid),
    .act_rd_slot_o      (act_rd_slot),
    .act_rd_index_o     (act_rd_index),
    .act_rd_i           (act_rd),
    .done_valid_o       (done_valid),
    .done_slot_o        (done_slot),
    .done_wr_err_o      (done_wr_err),
    .rmt_valid_i        (rmt_valid),
    .rmt_ready_o        (rmt_ready),
    .rmt_i              (rmt),
    .rmt_rd_valid_o     (rmt_rd_valid),
    .rmt_rd_ready_i     (rmt_rd_ready),
    .rmt_rd_ctx_o       (rmt_rd_ctx),
    .rmt_rd_index_o     (rmt_rd_index),
    .rmt_rd_i           (rmt_rd),
    .rmt_ack_valid_o    (rmt_ack_valid),
    .rmt_ack_ready_i    (rmt_ack_ready),
    .rmt_ack_ctx_o      (rmt_ack_ctx),
    .rmt_ack_word_o     (rmt_ack_word),
    .rmt_pend_o         (rmt_pend),
    .rmt_take_valid_i   (rmt_take_valid),
    .rmt_take_ready_o   (rmt_take_ready),
    .rmt_take_slot_i    (rmt_take_slot),
    .rmt_take_cluster_i (rmt_take_cluster),
    .rmt_take_seq_o     (rmt_take_seq),
    .rmt_take_origin_o  (rmt_take_origin),
    .rmt_take_count_o   (rmt_take_count),
    .rmt_take_harts_o   (rmt_take_harts),
    .rmt_cancel_valid_o (rmt_cancel_valid),
    .rmt_cancel_slot_o  (rmt_cancel_slot),
    .rmt_act_rd_valid_i (rmt_act_rd_valid),
    .rmt_act_rd_grant_o (rmt_act_rd_grant),
    .rmt_act_rd_slot_i  (rmt_act_rd_slot),
    .rmt_act_rd_index_i (rmt_act_rd_index),
    .rmt_res_valid_i    (rmt_res_valid),
    .rmt_res_ready_o    (rmt_res_ready),
    .rmt_res_slot_i     (rmt_res_slot),
    .rmt_res_seq_i      (rmt_res_seq),
    .rmt_res_cluster_i  (rmt_res_cluster),
    .rmt_res_word_i     (rmt_res_word),
    .rmt_hello_valid_i  (rmt_hello_valid),
    .rmt_hello_cluster_i(rmt_hello_cluster),
    .disp_valid_o       (disp_valid),
    .disp_o             (disp),
    .disp_targets_o     (disp_targets),
    .agent_credit_i     (agent_credit_q),
    .walker_credit_i    (walker_credit_q),
    .last_dseq_o        (last_dseq),
    .walker_done_dseq_i (walker_done_q),
    .ack_valid_i        (ack_valid_q),
    .ack_i              (ack_q),
    .offline_i          (offline),
    .timeout_i          (sd_timeout),
    .wr_valid_o         (wr_valid),
    .wr_ready_i         (wr_ready),
    .wr_o               (wr_req),
    .wr_rsp_valid_i     (wr_rsp_valid),
    .wr_rsp_i           (wr_rsp),
    .err_valid_o        (err_valid[ERR_SRC_DIST]),
    .err_ready_i        (err_ready[ERR_SRC_DIST]),
    .err_o              (err[ERR_SRC_DIST])
  );

  // ===========================================================================
  // Array errors of every hart, one per cycle into the log
  // ===========================================================================
  assign tlb_err_ready = '1;

  pt_err_merge #(
    .N (NUM_HARTS)
  ) u_tlb_err_merge (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .err_valid_i     (tlb_err_valid),
    .err_i           (tlb_err),
    .err_valid_o     (err_valid[ERR_SRC_TLB]),
    .err_ready_i     (err_ready[ERR_SRC_TLB]),
    .err_o           (err[ERR_SRC_TLB]),
    // verilator lint_off PINCONNECTEMPTY
    .err_lost_o      (),
    // verilator lint_on PINCONNECTEMPTY
    .err_lost_each_o (tlb_err_lost_all)
  );

  // ===========================================================================
  // Cluster events and lost error reports
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sd_request_event_q <= 1'b0;
      sd_timeout_event_q <= 1'b0;
      err_lost_q         <= '0;
    end else begin
      sd_request_event_q <= disp_stage_valid && disp_stage.first;
      sd_timeout_event_q <= err_valid[ERR_SRC_DIST] && err_ready[ERR_SRC_DIST]
                            && err[ERR_SRC_DIST].kind == ERR_SD_TIMEOUT;
      err_lost_q         <= {tlb_err_lost_all, tlb_err_lost};
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  pt_regs #(
    .NUM_HARTS (NUM_HARTS),
    .NUM_ERR   (NUM_ERR),
    .LOST_W    (LOST_W)
  ) u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cluster_id_i   (cluster_id_i),
    .psel_i         (apb_psel_i),
    .penable_i      (apb_penable_i),
    .pwrite_i       (apb_pwrite_i),
    .paddr_i        (apb_paddr_i),
    .pwdata_i       (apb_pwdata_i),
    .pstrb_i        (apb_pstrb_i),
    .pprot_i        (apb_pprot_i),
    .pready_o       (apb_pready_o),
    .prdata_o       (apb_prdata_o),
    .pslverr_o      (apb_pslverr_o),
    .cmd_valid_o    (cmd_valid),
    .cmd_o          (cmd_req),
    .cmd_ready_i    (cmd_ready),
    .cmd_rdata_i    (cmd_rdata),
    .cmd_err_i      (cmd_err),
    .online_o       (online),
    .sd_timeout_o   (sd_timeout),
    .part_o         (part_cfg),
    .err_valid_i    (err_valid),
    .err_ready_o    (err_ready),
    .err_i          (err),
    .err_lost_i     (LOST_W'($countones(err_lost_q))),
    .irq_o          (irq_o),
    .hart_event_i   (hart_event),
    .walk_restart_i (walk_restart_event),
    .sd_request_i   (sd_request_event_q),
    .sd_timeout_i   (sd_timeout_event_q),
    .ack_dropped_i  (ack_dropped_event)
  );

  // ===========================================================================
  // Inter-cluster links
  // ===========================================================================
  logic xc_late_ack;

  pt_xc u_xc (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .cold_rst_ni        (cold_n),
    .cluster_id_i       (cluster_id_i),
    .xc_tx_valid_o      (xc_tx_valid_o),
    .xc_tx_flit_o       (xc_tx_flit_o),
    .xc_tx_vc_o         (xc_tx_vc_o),
    .xc_tx_head_o       (xc_tx_head_o),
    .xc_tx_tail_o       (xc_tx_tail_o),
    .xc_tx_credit_i     (xc_tx_credit_i),
    .xc_rx_valid_i      (xc_rx_valid_i),
    .xc_rx_flit_i       (xc_rx_flit_i),
    .xc_rx_vc_i         (xc_rx_vc_i),
    .xc_rx_head_i       (xc_rx_head_i),
    .xc_rx_tail_i       (xc_rx_tail_i),
    .xc_rx_credit_o     (xc_rx_credit_o),
    .req_pend_i         (rmt_pend),
    .req_take_valid_o   (rmt_take_valid),
    .req_take_ready_i   (rmt_take_ready),
    .req_take_slot_o    (rmt_take_slot),
    .req_take_cluster_o (rmt_take_cluster),
    .req_seq_i          (rmt_take_seq),
    .req_origin_i       (rmt_take_origin),
    .req_count_i        (rmt_take_count),
    .req_harts_i        (rmt_take_harts),
    .req_hold_valid_o   (rmt_hold_valid),
    .req_hold_slot_o    (rmt_hold_slot),
    .req_cancel_valid_i (rmt_cancel_valid),
    .req_cancel_slot_i  (rmt_cancel_slot),
    .act_rd_valid_o     (rmt_act_rd_valid),
    .act_rd_grant_i     (rmt_act_rd_grant),
    .act_rd_slot_o      (rmt_act_rd_slot),
    .act_rd_index_o     (rmt_act_rd_index),
    .act_rd_i           (act_rd),
    .res_valid_o        (rmt_res_valid),
    .res_ready_i        (rmt_res_ready),
    .res_slot_o         (rmt_res_slot),
    .res_seq_o          (rmt_res_seq),
    .res_cluster_o      (rmt_res_cluster),
    .res_word_o         (rmt_res_word),
    .hello_valid_o      (rmt_hello_valid),
    .hello_cluster_o    (rmt_hello_cluster),
    .rmt_valid_o        (rmt_valid),
    .rmt_ready_i        (rmt_ready),
    .rmt_o              (rmt),
    .rmt_rd_valid_i     (rmt_rd_valid),
    .rmt_rd_ready_o     (rmt_rd_ready),
    .rmt_rd_ctx_i       (rmt_rd_ctx),
    .rmt_rd_index_i     (rmt_rd_index),
    .rmt_rd_o           (rmt_rd),
    .rmt_ack_valid_i    (rmt_ack_valid),
    .rmt_ack_ready_o    (rmt_ack_ready),
    .rmt_ack_ctx_i      (rmt_ack_ctx),
    .rmt_ack_word_i     (rmt_ack_word),
    .err_valid_o        (err_valid[ERR_SRC_XC]),
    .err_ready_i        (err_ready[ERR_SRC_XC]),
    .err_o              (err[ERR_SRC_XC]),
    .late_ack_o         (xc_late_ack)
  );

  assign ack_dropped_event = xc_late_ack;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(top_irq_known, irq_o, clk_i, rst_n)
  `PT_ASSERT_KNOWN(top_axi_valid_known, {axi_awvalid_o, axi_wvalid_o, axi_arvalid_o}, clk_i, rst_n)
  `PT_ASSERT_KNOWN(top_ready_known, {itlb_req_ready_o, dtlb_req_ready_o}, clk_i, rst_n)

endmodule
