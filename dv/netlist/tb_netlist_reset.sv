// =============================================================================
// tb_netlist_reset.sv : netlist leaves reset from X with known controls
// =============================================================================

`timescale 1ns / 1ps

module tb_netlist_reset;

  import pt_cfg_pkg::*;

  localparam int unsigned NUM_HARTS = 4;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned RELEASE_CYCLES = 2;
  localparam int unsigned IDLE_CYCLES = 40;
  localparam int unsigned ANSWER_LIMIT = 200;

  // ===========================================================================
  // Ports
  // ===========================================================================
  logic                                clk_i;
  logic                                rst_ni;
  logic                                cold_rst_ni;
  logic [2:0]                          cluster_id_i;

  logic [NUM_HARTS-1:0]                itlb_req_valid_i;
  logic [NUM_HARTS-1:0]                itlb_req_ready_o;
  logic [NUM_HARTS-1:0][TAG_W-1:0]     itlb_req_tag_i;
  logic [NUM_HARTS-1:0][XLEN-1:0]      itlb_req_vaddr_i;
  logic [NUM_HARTS-1:0]                itlb_req_priv_u_i;
  logic [NUM_HARTS-1:0]                itlb_req_virt_i;
  logic [NUM_HARTS-1:0]                itlb_rsp_valid_o;
  logic [NUM_HARTS-1:0][TAG_W-1:0]     itlb_rsp_tag_o;
  logic [NUM_HARTS-1:0]                itlb_rsp_fault_o;
  logic [NUM_HARTS-1:0][PA_W-1:0]      itlb_rsp_paddr_o;
  logic [NUM_HARTS-1:0][4:0]           itlb_rsp_cause_o;
  logic [NUM_HARTS-1:0][XLEN-1:0]      itlb_rsp_tval_o;
  logic [NUM_HARTS-1:0][XLEN-1:0]      itlb_rsp_tval2_o;
  logic [NUM_HARTS-1:0]                itlb_rsp_implicit_o;

  logic [NUM_HARTS-1:0]                dtlb_req_valid_i;
  logic [NUM_HARTS-1:0]                dtlb_req_ready_o;
  logic [NUM_HARTS-1:0][TAG_W-1:0]     dtlb_req_tag_i;
  logic [NUM_HARTS-1:0][XLEN-1:0]      dtlb_req_vaddr_i;
  logic [NUM_HARTS-1:0]                dtlb_req_store_i;
  logic [NUM_HARTS-1:0]                dtlb_req_priv_u_i;
  logic [NUM_HARTS-1:0]                dtlb_req_virt_i;
  logic [NUM_HARTS-1:0]                dtlb_req_hlvx_i;
  logic [NUM_HARTS-1:0]                dtlb_rsp_valid_o;
  logic [NUM_HARTS-1:0][TAG_W-1:0]     dtlb_rsp_tag_o;
  logic [NUM_HARTS-1:0]                dtlb_rsp_fault_o;
  logic [NUM_HARTS-1:0][PA_W-1:0]      dtlb_rsp_paddr_o;
  logic [NUM_HARTS-1:0][4:0]           dtlb_rsp_cause_o;
  logic [NUM_HARTS-1:0][XLEN-1:0]      dtlb_rsp_tval_o;
  logic [NUM_HARTS-1:0][XLEN-1:0]      dtlb_rsp_tval2_o;
  logic [NUM_HARTS-1:0]                dtlb_rsp_implicit_o;

  logic [NUM_HARTS-1:0][XLEN-1:0]      hart_satp_i;
  logic [NUM_HARTS-1:0][XLEN-1:0]      hart_vsatp_i;
  logic [NUM_HARTS-1:0][XLEN-1:0]      hart_hgatp_i;
  logic [NUM_HARTS-1:0]                hart_sum_i;
  logic [NUM_HARTS-1:0]                hart_mxr_i;
  logic [NUM_HARTS-1:0]                hart_vsum_i;
  logic [NUM_HARTS-1:0]                hart_vmxr_i;
  logic [NUM_HARTS-1:0]                hart_adue_i;
  logic [NUM_HARTS-1:0]                hart_hadue_i;

  logic                                axi_awvalid_o;
  logic                                axi_awready_i;
  logic [AXI_ID_W-1:0]                 axi_awid_o;
  logic [AXI_ADDR_W-1:0]               axi_awaddr_o;
  logic [7:0]                          axi_awlen_o;
  logic [2:0]                          axi_awsize_o;
  logic [1:0]                          axi_awburst_o;
  logic                                axi_awlock_o;
  logic [3:0]                          axi_awcache_o;
  logic [2:0]                          axi_awprot_o;
  logic [3:0]                          axi_awqos_o;
  logic [5:0]                          axi_awatop_o;
  logic                                axi_wvalid_o;
  logic                                axi_wready_i;
  logic [AXI_DATA_W-1:0]               axi_wdata_o;
  logic [AXI_STRB_W-1:0]               axi_wstrb_o;
  logic                                axi_wlast_o;
  logic                                axi_bvalid_i;
  logic                                axi_bready_o;
  logic [AXI_ID_W-1:0]                 axi_bid_i;
  logic [1:0]                          axi_bresp_i;
  logic                                axi_arvalid_o;
  logic                                axi_arready_i;
  logic [AXI_ID_W-1:0]                 axi_arid_o;
  logic [AXI_ADDR_W-1:0]               axi_araddr_o;
  logic [7:0]                          axi_arlen_o;
  logic [2:0]                          axi_arsize_o;
  logic [1:0]                          axi_arburst_o;
  logic                                axi_arlock_o;
  logic [3:0]                          axi_arcache_o;
  logic [2:0]                          axi_arprot_o;
  logic [3:0]                          axi_arqos_o;
  logic                                axi_rvalid_i;
  logic                                axi_rready_o;
  logic [AXI_ID_W-1:0]                 axi_rid_i;
  logic [AXI_DATA_W-1:0]               axi_rdata_i;
  logic [1:0]                          axi_rresp_i;
  logic                                axi_rlast_i;

  logic                                apb_psel_i;
  logic                                apb_penable_i;
  logic                                apb_pwrite_i;
  logic [APB_ADDR_W-1:0]               apb_paddr_i;
  logic [APB_DATA_W-1:0]               apb_pwdata_i;
  logic [APB_DATA_W/8-1:0]             apb_pstrb_i;
  logic [2:0]                          apb_pprot_i;
  logic                                apb_pready_o;
  logic [APB_DATA_W-1:0]               apb_prdata_o;
  logic                                apb_pslverr_o;

  logic                                xc_tx_valid_o;
  logic [XC_FLIT_W-1:0]                xc_tx_flit_o;
  logic                                xc_tx_vc_o;
  logic                                xc_tx_head_o;
  logic                                xc_tx_tail_o;
  logic [1:0]                          xc_tx_credit_i;
  logic                                xc_rx_valid_i;
  logic [XC_FLIT_W-1:0]                xc_rx_flit_i;
  logic                                xc_rx_vc_i;
  logic                                xc_rx_head_i;
  logic                                xc_rx_tail_i;
  logic [1:0]                          xc_rx_credit_o;

  logic                                irq_o;

  pt_top dut (.*);

  // ===========================================================================
  // Clock and idle inputs
  // ===========================================================================
  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  // Every valid is low and every ready high. Data inputs stay unknown, since
  // no control output may depend on them while the block is idle.
  initial begin
    cluster_id_i      = '0;
    itlb_req_valid_i  = '0;
    dtlb_req_valid_i  = '0;
    axi_awready_i     = 1'b1;
    axi_wready_i      = 1'b1;
    axi_bvalid_i      = 1'b0;
    axi_arready_i     = 1'b1;
    axi_rvalid_i      = 1'b0;
    apb_psel_i        = 1'b0;
    apb_penable_i     = 1'b0;
    xc_tx_credit_i    = '0;
    xc_rx_valid_i     = 1'b0;
    itlb_req_tag_i    = 'x;
    itlb_req_vaddr_i  = 'x;
    itlb_req_priv_u_i = 'x;
    itlb_req_virt_i   = 'x;
    dtlb_req_tag_i    = 'x;
    dtlb_req_vaddr_i  = 'x;
    dtlb_req_store_i  = 'x;
    dtlb_req_priv_u_i = 'x;
    dtlb_req_virt_i   = 'x;
    dtlb_req_hlvx_i   = 'x;
    hart_satp_i       = 'x;
    hart_vsatp_i      = 'x;
    hart_hgatp_i      = 'x;
    hart_sum_i        = 'x;
    hart_mxr_i        = 'x;
    hart_vsum_i       = 'x;
    hart_vmxr_i       = 'x;
    hart_adue_i       = 'x;
    hart_hadue_i      = 'x;
    axi_bid_i         = 'x;
    axi_bresp_i       = 'x;
    axi_rid_i         = 'x;
    axi_rdata_i       = 'x;
    axi_rresp_i       = 'x;
    axi_rlast_i       = 'x;
    apb_pwrite_i      = 'x;
    apb_paddr_i       = 'x;
    apb_pwdata_i      = 'x;
    apb_pstrb_i       = 'x;
    apb_pprot_i       = 'x;
    xc_rx_flit_i      = 'x;
    xc_rx_vc_i        = 'x;
    xc_rx_head_i      = 'x;
    xc_rx_tail_i      = 'x;
  end

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  typedef struct {
    string name;
    logic [NUM_HARTS-1:0] value;
  } control_t;

  function automatic void controls(output control_t list[$]);
    list = '{
        '{"itlb_req_ready_o", itlb_req_ready_o},
        '{"itlb_rsp_valid_o", itlb_rsp_valid_o},
        '{"dtlb_req_ready_o", dtlb_req_ready_o},
        '{"dtlb_rsp_valid_o", dtlb_rsp_valid_o},
        '{"axi_awvalid_o", NUM_HARTS'(axi_awvalid_o)},
        '{"axi_wvalid_o", NUM_HARTS'(axi_wvalid_o)},
        '{"axi_arvalid_o", NUM_HARTS'(axi_arvalid_o)},
        '{"axi_bready_o", NUM_HARTS'(axi_bready_o)},
        '{"axi_rready_o", NUM_HARTS'(axi_rready_o)},
        '{"apb_pready_o", NUM_HARTS'(apb_pready_o)},
        '{"xc_tx_valid_o", NUM_HARTS'(xc_tx_valid_o)},
        '{"xc_rx_credit_o", NUM_HARTS'(xc_rx_credit_o)},
        '{"irq_o", NUM_HARTS'(irq_o)}
    };
  endfunction

  int unsigned errors;

  // In reset and in the release cycles every control output is known and
  // low; after that it is known
  task automatic check(input string when, input bit low);
    control_t list[$];
    controls(list);
    foreach (list[i]) begin
      if ($isunknown(list[i].value)) begin
        errors++;
        $display("ERROR %s: %s is %b", when, list[i].name, list[i].value);
      end else if (low && list[i].value != '0 && list[i].name != "xc_rx_credit_o") begin
        errors++;
        $display("ERROR %s: %s is %b, expected low", when, list[i].name, list[i].value);
      end
    end
  endtask

  // ===========================================================================
  // One Bare translation on one port, every control output known meanwhile
  // ===========================================================================
  task automatic translate_bare(input int unsigned hart, input bit data_port);
    logic [XLEN-1:0] vaddr;
    int unsigned     waited;
    bit              answered;
    string           name;

    vaddr = XLEN'(64'h8000_1000 + 64'h1_0000 * hart + (data_port ? 64'h40 : 64'h0));
    name  = $sformatf("hart %0d %s", hart, data_port ? "DTLB" : "ITLB");
    @(negedge clk_i);
    if (data_port) begin
      dtlb_req_valid_i[hart] = 1'b1;
      dtlb_req_tag_i[hart]   = TAG_W'(hart);
      dtlb_req_vaddr_i[hart] = vaddr;
    end else begin
      itlb_req_valid_i[hart] = 1'b1;
      itlb_req_tag_i[hart]   = TAG_W'(hart);
      itlb_req_vaddr_i[hart] = vaddr;
    end

    // The request is taken at the first rising edge with ready high
    waited = 0;
    forever begin
      #0.1;
      check(name, 1'b0);
      if ((data_port ? dtlb_req_ready_o[hart] : itlb_req_ready_o[hart]) === 1'b1) begin
        break;
      end
      if (++waited == ANSWER_LIMIT) begin
        errors++;
        $display("ERROR %s: request not taken in %0d cycles", name, ANSWER_LIMIT);
        break;
      end
      @(negedge clk_i);
    end
    @(negedge clk_i);
    itlb_req_valid_i[hart] = 1'b0;
    dtlb_req_valid_i[hart] = 1'b0;

    answered = 1'b0;
    for (int unsigned i = 0; i < ANSWER_LIMIT && !answered; i++) begin
      #0.1;
      check(name, 1'b0);
      if ((data_port ? dtlb_rsp_valid_o[hart] : itlb_rsp_valid_o[hart]) === 1'b1) begin
        answered = 1'b1;
        if ((data_port ? dtlb_rsp_fault_o[hart] : itlb_rsp_fault_o[hart]) !== 1'b0
            || (data_port ? dtlb_rsp_paddr_o[hart] : itlb_rsp_paddr_o[hart]) !== PA_W'(vaddr)
            || (data_port ? dtlb_rsp_tag_o[hart] : itlb_rsp_tag_o[hart]) !== TAG_W'(hart)) begin
          errors++;
          $display("ERROR %s: answer fault %b paddr %h tag %h, expected paddr %h", name,
                   data_port ? dtlb_rsp_fault_o[hart] : itlb_rsp_fault_o[hart],
                   data_port ? dtlb_rsp_paddr_o[hart] : itlb_rsp_paddr_o[hart],
                   data_port ? dtlb_rsp_tag_o[hart] : itlb_rsp_tag_o[hart], PA_W'(vaddr));
        end
      end
      @(negedge clk_i);
    end
    if (!answered) begin
      errors++;
      $display("ERROR %s: no answer in %0d cycles", name, ANSWER_LIMIT);
    end
  endtask

  // ===========================================================================
  // Reset: the cold reset from power-up, or the cluster reset alone
  // ===========================================================================
  task automatic reset_block(input bit cold);
    string name;
    name = cold ? "cold reset" : "cluster reset";
    @(negedge clk_i);
    #0.3;
    rst_ni = 1'b0;
    if (cold) begin
      cold_rst_ni = 1'b0;
    end
    #0.2;
    check({name, " asserted"}, 1'b1);
    repeat (RESET_CYCLES) begin
      @(negedge clk_i);
      check({"in ", name}, 1'b1);
    end

    // The release cycles are those before the next two rising edges
    rst_ni      = 1'b1;
    cold_rst_ni = 1'b1;
    for (int unsigned i = 0; i < RELEASE_CYCLES; i++) begin
      if (i != 0) begin
        @(negedge clk_i);
      end
      #0.1;
      check({name, " release"}, 1'b1);
    end
    repeat (IDLE_CYCLES) begin
      @(negedge clk_i);
      check({"after ", name}, 1'b0);
    end
  endtask

  // Bare translations on each port: misses that fill the L1 from the L2
  // and the walker, then hits
  task automatic translate_all();
    repeat (2) begin
      for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
        translate_bare(hart, 1'b0);
        translate_bare(hart, 1'b1);
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // Both resets are low from time zero, when every flop is unknown. The
  // cluster reset is given again alone once the block has run.
  initial begin
    errors      = 0;
    rst_ni      = 1'b0;
    cold_rst_ni = 1'b0;
    #0.5;
    check("cold reset from X", 1'b1);
    reset_block(1'b1);

    hart_satp_i       = '0;
    hart_vsatp_i      = '0;
    hart_hgatp_i      = '0;
    hart_sum_i        = '0;
    hart_mxr_i        = '0;
    hart_vsum_i       = '0;
    hart_vmxr_i       = '0;
    hart_adue_i       = '0;
    hart_hadue_i      = '0;
    itlb_req_priv_u_i = '0;
    itlb_req_virt_i   = '0;
    dtlb_req_store_i  = '0;
    dtlb_req_priv_u_i = '0;
    dtlb_req_virt_i   = '0;
    dtlb_req_hlvx_i   = '0;
    translate_all();

    reset_block(1'b0);
    translate_all();

    if (errors != 0) begin
      $fatal(1, "FAIL netlist reset: %0d unknown or wrong control outputs", errors);
    end
    $display("PASS netlist reset: control outputs known from X through the cold reset, %s",
             $sformatf("a cluster reset alone and %0d Bare translations", 8 * NUM_HARTS));
    $finish;
  end

endmodule
