// =============================================================================
// tb_netlist_reset.sv : netlist leaves reset from X with known controls
// =============================================================================

`timescale 1ns / 1ps

module tb_netlist_reset;

  import pt_cfg_pkg::*;

  localparam int unsigned NUM_HARTS      = 4;
  localparam int unsigned RESET_CYCLES   = 4;
  localparam int unsigned RELEASE_CYCLES = 2;
  localparam int unsigned IDLE_CYCLES    = 60;
  localparam int unsigned SETTLE_CYCLES  = 20;
  localparam int unsigned ANSWER_LIMIT   = 200;
  localparam int unsigned CYCLE_LIMIT    = 20000;
  localparam int unsigned ERROR_PRINTS   = 40;

  // Link
  localparam logic [2:0]  CLUSTER        = 3'd5;
  localparam int unsigned CLUSTERS       = 8;
  localparam int unsigned LINK_CREDITS   = 4;
  localparam int unsigned HELLO_LIMIT    = 16;
  localparam logic [3:0]  TYPE_HELLO     = 4'd3;
  localparam logic [3:0]  TYPE_HELLO_ACK = 4'd4;
  localparam bit          VC_REQ         = 1'b0;
  localparam bit          VC_ACK         = 1'b1;

  // Registers
  localparam logic [APB_ADDR_W-1:0] REG_ID         = 'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD      = 'h004;
  localparam logic [APB_ADDR_W-1:0] REG_ONLINE     = 'h008;
  localparam logic [APB_ADDR_W-1:0] REG_SD_TIMEOUT = 'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SEL    = 'h100;
  localparam logic [31:0]           ID_VALUE       = 32'h5054_4C42;
  localparam logic [31:0]           TIMEOUT_RESET  = 32'h0001_0000;
  localparam logic [31:0]           TIMEOUT_WRITE  = 32'h0000_0340;
  localparam logic [31:0]           CNT_SEL_MASK   = 32'h0000_1F1F;
  localparam logic [31:0]           CNT_SEL_WRITE  = 32'h0000_1203;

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
    cluster_id_i      = CLUSTER;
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
  // Errors and reset phase
  // ===========================================================================
  int unsigned errors;
  int unsigned cycle;
  string       phase_name;
  bit          in_reset;
  int unsigned release_left;
  int          life_cycle;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $display("ERROR cycle %0d, %s: %s", cycle, phase_name, message);
    end
  endfunction

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  typedef struct {
    string                name;
    logic [NUM_HARTS-1:0] value;
    bit                   low_in_reset;
  } control_t;

  // Valids, readies and the interrupt are low in reset and in the release
  // cycles. The receive credits need only be known, because the fabric's
  // port is in reset with the block and takes no credit then.
  function automatic void controls(output control_t list[$]);
    list = '{
        '{"itlb_req_ready_o", itlb_req_ready_o, 1'b1},
        '{"itlb_rsp_valid_o", itlb_rsp_valid_o, 1'b1},
        '{"dtlb_req_ready_o", dtlb_req_ready_o, 1'b1},
        '{"dtlb_rsp_valid_o", dtlb_rsp_valid_o, 1'b1},
        '{"axi_awvalid_o", NUM_HARTS'(axi_awvalid_o), 1'b1},
        '{"axi_wvalid_o", NUM_HARTS'(axi_wvalid_o), 1'b1},
        '{"axi_arvalid_o", NUM_HARTS'(axi_arvalid_o), 1'b1},
        '{"axi_bready_o", NUM_HARTS'(axi_bready_o), 1'b1},
        '{"axi_rready_o", NUM_HARTS'(axi_rready_o), 1'b1},
        '{"apb_pready_o", NUM_HARTS'(apb_pready_o), 1'b1},
        '{"xc_tx_valid_o", NUM_HARTS'(xc_tx_valid_o), 1'b1},
        '{"xc_rx_credit_o", NUM_HARTS'(xc_rx_credit_o), 1'b0},
        '{"irq_o", NUM_HARTS'(irq_o), 1'b1}
    };
  endfunction

  function automatic void check_controls();
    control_t list[$];
    bit       quiet;
    quiet = in_reset || release_left != 0;
    controls(list);
    foreach (list[i]) begin
      if ($isunknown(list[i].value)) begin
        fail($sformatf("%s is %b", list[i].name, list[i].value));
      end else if (quiet && list[i].low_in_reset && list[i].value != '0) begin
        fail($sformatf("%s is %b, expected low", list[i].name, list[i].value));
      end
    end

    // Nothing here walks or shoots down, so the AXI port stays idle
    if (!quiet && (axi_awvalid_o || axi_wvalid_o || axi_arvalid_o)) begin
      fail($sformatf("AXI request with nothing to fetch (aw %b w %b ar %b)", axi_awvalid_o,
                     axi_wvalid_o, axi_arvalid_o));
    end
  endfunction

  // ===========================================================================
  // Translation responses
  // ===========================================================================
  typedef struct {
    logic [TAG_W-1:0] tag;
    logic             fault;
    logic [PA_W-1:0]  paddr;
  } answer_t;

  bit      outstanding[2][NUM_HARTS];
  bit      answered[2][NUM_HARTS];
  answer_t answers[2][NUM_HARTS];

  function automatic void take_answers(input bit data_port);
    logic [NUM_HARTS-1:0] valid;
    string                name;
    valid = data_port ? dtlb_rsp_valid_o : itlb_rsp_valid_o;
    for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
      if (valid[hart] !== 1'b1) begin
        continue;
      end
      name = $sformatf("hart %0d %s", hart, data_port ? "DTLB" : "ITLB");
      if (!outstanding[data_port][hart]) begin
        fail($sformatf("%s answers no request", name));
      end
      outstanding[data_port][hart] = 1'b0;
      answered[data_port][hart]    = 1'b1;
      answers[data_port][hart].tag   = data_port ? dtlb_rsp_tag_o[hart] : itlb_rsp_tag_o[hart];
      answers[data_port][hart].fault = data_port ? dtlb_rsp_fault_o[hart] : itlb_rsp_fault_o[hart];
      answers[data_port][hart].paddr = data_port ? dtlb_rsp_paddr_o[hart] : itlb_rsp_paddr_o[hart];
    end
  endfunction

  // ===========================================================================
  // Link model: a fabric that takes every flit and returns its credit
  // ===========================================================================
  typedef struct {
    logic                 vc;
    logic                 head;
    logic                 tail;
    logic [XC_FLIT_W-1:0] flit;
    int                   cycle;
  } flit_t;

  flit_t       sent_flits[$];
  int unsigned tx_credits[2];
  logic [1:0]  credit_due;
  int unsigned rx_flits[2];
  int unsigned rx_credits[2];

  function automatic void clear_link();
    sent_flits.delete();
    credit_due = '0;
    for (int vc = 0; vc < 2; vc++) begin
      tx_credits[vc] = LINK_CREDITS;
      rx_flits[vc]   = 0;
      rx_credits[vc] = 0;
    end
  endfunction

  // Flits are taken at the rising edge after the sample, and the credit
  // comes back one cycle later.
  function automatic void take_flits();
    flit_t flit;
    for (int vc = 0; vc < 2; vc++) begin
      if (xc_rx_credit_o[vc] === 1'b1 && ++rx_credits[vc] > rx_flits[vc]) begin
        fail($sformatf("credit %0d returned for no flit, %0d flits sent", vc, rx_flits[vc]));
      end
    end
    if (xc_tx_valid_o === 1'b1) begin
      flit = '{xc_tx_vc_o, xc_tx_head_o, xc_tx_tail_o, xc_tx_flit_o, life_cycle};
      if ($isunknown({flit.vc, flit.head, flit.tail, flit.flit})) begin
        fail($sformatf("flit unknown: vc %b head %b tail %b flit %h", flit.vc, flit.head,
                       flit.tail, flit.flit));
      end else if (tx_credits[flit.vc] == 0) begin
        fail($sformatf("flit sent on VC %0d without a credit", flit.vc));
      end else begin
        tx_credits[flit.vc]--;
        credit_due[flit.vc] = 1'b1;
      end
      sent_flits.push_back(flit);
    end
    for (int vc = 0; vc < 2; vc++) begin
      if (xc_tx_credit_i[vc]) begin
        tx_credits[vc]++;
      end
    end
  endfunction

  function automatic logic [XC_FLIT_W-1:0] head_flit(input logic [3:0] kind,
                                                     input logic [2:0] source,
                                                     input logic [2:0] destination,
                                                     input logic [3:0] generation);
    head_flit        = '0;
    head_flit[3:0]   = kind;
    head_flit[6:4]   = source;
    head_flit[9:7]   = destination;
    head_flit[14:11] = generation;
  endfunction

  // ===========================================================================
  // Monitor: one sample just before each rising edge
  // ===========================================================================
  initial begin
    forever begin
      @(negedge clk_i);
      xc_tx_credit_i = in_reset ? 2'b00 : credit_due;
      credit_due     = '0;
      #0.9;
      cycle++;
      check_controls();
      if (in_reset || release_left != 0) begin
        clear_link();
        if (release_left != 0) begin
          release_left--;
        end
        continue;
      end
      take_answers(1'b0);
      take_answers(1'b1);
      take_flits();
      life_cycle++;
    end
  end

  initial begin
    #(2 * CYCLE_LIMIT);
    $fatal(1, "FAIL netlist reset: watchdog after %0d cycles, %s", CYCLE_LIMIT, phase_name);
  end

  // Stimulus tasks look at the results just after the monitor's sample
  task automatic after_sample();
    @(negedge clk_i);
    #0.95;
  endtask

  // ===========================================================================
  // One Bare translation on one port
  // ===========================================================================
  task automatic translate_bare(input int unsigned hart, input bit data_port, input bit at_once);
    logic [XLEN-1:0] vaddr;
    int unsigned     waited;
    bit              taken;
    string           name;

    vaddr = XLEN'(64'h8000_1000 + 64'h1_0000 * hart + (data_port ? 64'h40 : 64'h0));
    name  = $sformatf("hart %0d %s", hart, data_port ? "DTLB" : "ITLB");
    answered[data_port][hart] = 1'b0;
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
    taken = 1'b0;
    for (waited = 0; waited < ANSWER_LIMIT && !taken; waited++) begin
      #0.95;
      taken = (data_port ? dtlb_req_ready_o[hart] : itlb_req_ready_o[hart]) === 1'b1;
      @(negedge clk_i);
    end
    if (data_port) begin
      dtlb_req_valid_i[hart] = 1'b0;
      dtlb_req_tag_i[hart]   = 'x;
      dtlb_req_vaddr_i[hart] = 'x;
    end else begin
      itlb_req_valid_i[hart] = 1'b0;
      itlb_req_tag_i[hart]   = 'x;
      itlb_req_vaddr_i[hart] = 'x;
    end
    if (!taken) begin
      fail($sformatf("%s request not taken in %0d cycles", name, ANSWER_LIMIT));
      return;
    end
    if (at_once && waited != 1) begin
      fail($sformatf("%s request in the first cycle out of reset taken %0d cycles late", name,
                     waited - 1));
    end
    outstanding[data_port][hart] = 1'b1;

    for (waited = 0; waited < ANSWER_LIMIT && !answered[data_port][hart]; waited++) begin
      #0.95;
      if (!answered[data_port][hart]) begin
        @(negedge clk_i);
      end
    end
    if (!answered[data_port][hart]) begin
      fail($sformatf("%s no answer in %0d cycles", name, ANSWER_LIMIT));
    end else if (answers[data_port][hart].fault !== 1'b0
                 || answers[data_port][hart].paddr !== PA_W'(vaddr)
                 || answers[data_port][hart].tag !== TAG_W'(hart)) begin
      fail($sformatf("%s answer fault %b paddr %h tag %h, expected paddr %h tag %h", name,
                     answers[data_port][hart].fault, answers[data_port][hart].paddr,
                     answers[data_port][hart].tag, PA_W'(vaddr), TAG_W'(hart)));
    end
  endtask

  // Bare translations on each port: misses that fill the L1 from the L2
  // and the walker, then hits
  task automatic translate_all();
    phase_name = $sformatf("%s, translations", phase_name);
    repeat (2) begin
      for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
        translate_bare(hart, 1'b0, 1'b0);
        translate_bare(hart, 1'b1, 1'b0);
      end
    end
  endtask

  // ===========================================================================
  // Register port
  // ===========================================================================
  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] address,
                            input logic [31:0] write_data, output logic [31:0] read_data);
    int unsigned waits;
    string       name;

    name = $sformatf("APB %s 0x%03h", write ? "write" : "read", address);
    @(negedge clk_i);
    apb_psel_i    = 1'b1;
    apb_penable_i = 1'b0;
    apb_pwrite_i  = write;
    apb_paddr_i   = address;
    apb_pwdata_i  = write ? write_data : 'x;
    apb_pstrb_i   = {(APB_DATA_W / 8){write}};
    apb_pprot_i   = 3'b000;
    @(negedge clk_i);
    apb_penable_i = 1'b1;

    for (waits = 0; waits < ANSWER_LIMIT; waits++) begin
      #0.95;
      if (apb_pready_o === 1'b1) begin
        break;
      end
      @(negedge clk_i);
    end
    read_data = apb_prdata_o;
    if (waits == ANSWER_LIMIT) begin
      fail($sformatf("%s not completed in %0d cycles", name, ANSWER_LIMIT));
    end else if (waits != (write ? 0 : 1)) begin
      fail($sformatf("%s took %0d wait states on a global register", name, waits));
    end else if (apb_pslverr_o !== 1'b0) begin
      fail($sformatf("%s completed with PSLVERR %b", name, apb_pslverr_o));
    end else if (!write && $isunknown(read_data)) begin
      fail($sformatf("%s read data %h", name, read_data));
    end

    @(negedge clk_i);
    apb_psel_i    = 1'b0;
    apb_penable_i = 1'b0;
    apb_pwrite_i  = 'x;
    apb_paddr_i   = 'x;
    apb_pwdata_i  = 'x;
    apb_pstrb_i   = 'x;
    apb_pprot_i   = 'x;
  endtask

  task automatic expect_register(input logic [APB_ADDR_W-1:0] address,
                                 input logic [31:0] mask, input logic [31:0] expected);
    logic [31:0] value;
    apb_access(1'b0, address, 'x, value);
    if ((value & mask) !== (expected & mask)) begin
      fail($sformatf("register 0x%03h reads %h, expected %h under mask %h", address, value,
                     expected, mask));
    end
  endtask

  task automatic write_register(input logic [APB_ADDR_W-1:0] address, input logic [31:0] value);
    logic [31:0] unused;
    apb_access(1'b1, address, value, unused);
  endtask

  task automatic check_reset_registers();
    logic [31:0] build;
    phase_name = $sformatf("%s, registers", phase_name);
    build        = '0;
    build[0]     = HYP;
    build[1]     = 1'b1;
    build[2]     = HYP;
    build[15:8]  = 8'(NUM_HARTS);
    build[18:16] = CLUSTER;
    build[27:24] = 4'd1;
    build[31:28] = 4'd1;
    expect_register(REG_ID, '1, ID_VALUE);
    expect_register(REG_BUILD, 32'hFF07_FF07, build);
    expect_register(REG_ONLINE, 32'(2 ** NUM_HARTS - 1), '1);
    expect_register(REG_SD_TIMEOUT, '1, TIMEOUT_RESET);
    expect_register(REG_CNT_SEL, CNT_SEL_MASK, '0);
  endtask

  // Values that the next reset must restore
  task automatic change_registers();
    write_register(REG_SD_TIMEOUT, TIMEOUT_WRITE);
    write_register(REG_CNT_SEL, CNT_SEL_WRITE);
    expect_register(REG_SD_TIMEOUT, '1, TIMEOUT_WRITE);
    expect_register(REG_CNT_SEL, CNT_SEL_MASK, CNT_SEL_WRITE);
  endtask

  // ===========================================================================
  // Link exchanges
  // ===========================================================================
  function automatic string flit_text(input flit_t flit);
    return $sformatf("vc %b head %b tail %b flit %h", flit.vc, flit.head, flit.tail, flit.flit);
  endfunction

  function automatic bit is_head(input flit_t flit, input logic vc,
                                 input logic [XC_FLIT_W-1:0] expected);
    return flit.vc === vc && flit.head === 1'b1 && flit.tail === 1'b1 && flit.flit === expected;
  endfunction

  // One HELLO to every other cluster, the first one in time
  task automatic check_hellos(input logic [3:0] generation);
    bit seen[CLUSTERS];
    bit found;
    phase_name = $sformatf("%s, HELLOs", phase_name);
    repeat (IDLE_CYCLES) begin
      after_sample();
    end
    if (sent_flits.size() == 0) begin
      fail($sformatf("no HELLO in %0d cycles", IDLE_CYCLES));
      return;
    end
    if (sent_flits[0].cycle > HELLO_LIMIT) begin
      fail($sformatf("first HELLO %0d cycles after reset, limit %0d", sent_flits[0].cycle,
                     HELLO_LIMIT));
    end
    foreach (sent_flits[i]) begin
      found = 1'b0;
      for (int unsigned peer = 0; peer < CLUSTERS; peer++) begin
        if (peer != CLUSTER && !seen[peer]
            && is_head(sent_flits[i], VC_REQ,
                       head_flit(TYPE_HELLO, CLUSTER, 3'(peer), generation))) begin
          seen[peer] = 1'b1;
          found      = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf("flit %s is no expected HELLO of generation %0d",
                       flit_text(sent_flits[i]), generation));
      end
    end
    for (int unsigned peer = 0; peer < CLUSTERS; peer++) begin
      if (peer != CLUSTER && !seen[peer]) begin
        fail($sformatf("no HELLO to cluster %0d", peer));
      end
    end
    sent_flits.delete();
  endtask

  task automatic send_flit(input logic vc, input logic [XC_FLIT_W-1:0] flit);
    @(negedge clk_i);
    xc_rx_valid_i = 1'b1;
    xc_rx_vc_i    = vc;
    xc_rx_head_i  = 1'b1;
    xc_rx_tail_i  = 1'b1;
    xc_rx_flit_i  = flit;
    rx_flits[vc]++;
    @(negedge clk_i);
    xc_rx_valid_i = 1'b0;
    xc_rx_vc_i    = 'x;
    xc_rx_head_i  = 'x;
    xc_rx_tail_i  = 'x;
    xc_rx_flit_i  = 'x;
  endtask

  // A HELLO from a peer that has not answered ours brings our HELLO_ACK
  // and our HELLO again. Its HELLO_ACK then brings nothing.
  task automatic hello_exchange(input logic [2:0] peer, input logic [3:0] peer_generation,
                                input logic [3:0] generation);
    bit ack_seen;
    bit hello_seen;
    phase_name = $sformatf("%s, HELLO of cluster %0d", phase_name, peer);
    foreach (sent_flits[i]) begin
      fail($sformatf("unexpected flit %s before the HELLO", flit_text(sent_flits[i])));
    end
    sent_flits.delete();
    send_flit(VC_REQ, head_flit(TYPE_HELLO, peer, CLUSTER, peer_generation));
    for (int unsigned waited = 0; waited < ANSWER_LIMIT && sent_flits.size() < 2; waited++) begin
      after_sample();
    end
    repeat (SETTLE_CYCLES) begin
      after_sample();
    end
    ack_seen   = 1'b0;
    hello_seen = 1'b0;
    foreach (sent_flits[i]) begin
      if (!ack_seen
          && is_head(sent_flits[i], VC_ACK,
                     head_flit(TYPE_HELLO_ACK, CLUSTER, peer, peer_generation))) begin
        ack_seen = 1'b1;
      end else if (!hello_seen
                   && is_head(sent_flits[i], VC_REQ,
                              head_flit(TYPE_HELLO, CLUSTER, peer, generation))) begin
        hello_seen = 1'b1;
      end else begin
        fail($sformatf("unexpected flit %s", flit_text(sent_flits[i])));
      end
    end
    if (!ack_seen) begin
      fail($sformatf("no HELLO_ACK of generation %0d to cluster %0d", peer_generation, peer));
    end
    if (!hello_seen) begin
      fail($sformatf("HELLO of generation %0d to cluster %0d not sent again", generation, peer));
    end

    sent_flits.delete();
    send_flit(VC_ACK, head_flit(TYPE_HELLO_ACK, peer, CLUSTER, generation));
    repeat (SETTLE_CYCLES) begin
      after_sample();
    end
    foreach (sent_flits[i]) begin
      fail($sformatf("flit %s after the HELLO_ACK", flit_text(sent_flits[i])));
    end
    for (int vc = 0; vc < 2; vc++) begin
      if (rx_credits[vc] != rx_flits[vc]) begin
        fail($sformatf("%0d credits of VC %0d returned for %0d flits", rx_credits[vc], vc,
                       rx_flits[vc]));
      end
    end
  endtask

  // ===========================================================================
  // Reset: the cold reset from power-up, or the cluster reset alone
  // ===========================================================================
  task automatic reset_block(input bit cold);
    string name;
    name = cold ? "cold reset" : "cluster reset";
    phase_name = name;
    @(negedge clk_i);
    #0.3;
    in_reset = 1'b1;
    rst_ni   = 1'b0;
    if (cold) begin
      cold_rst_ni = 1'b0;
    end
    #0.2;
    check_controls();
    repeat (RESET_CYCLES) begin
      @(negedge clk_i);
    end

    // The block leaves reset at the second rising edge after the release
    rst_ni       = 1'b1;
    cold_rst_ni  = 1'b1;
    in_reset     = 1'b0;
    release_left = RELEASE_CYCLES;
    life_cycle   = 0;
    phase_name   = $sformatf("after the %s", name);
  endtask

  // One life of the block: a request in the first cycle out of reset, link
  // start, registers, translations and a peer
  task automatic run_life(input logic [3:0] generation, input logic [2:0] peer,
                          input logic [3:0] peer_generation, input bit change);
    string name;
    name = phase_name;
    @(negedge clk_i);
    translate_bare(0, 1'b1, 1'b1);
    check_hellos(generation);
    phase_name = name;
    check_reset_registers();
    phase_name = name;
    translate_all();
    phase_name = name;
    hello_exchange(peer, peer_generation, generation);
    if (change) begin
      phase_name = name;
      change_registers();
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // Both resets are low from time zero, when every flop is unknown. The
  // cluster reset is given again alone once the block has run, and the
  // link generation steps from 1 to 2.
  initial begin
    errors      = 0;
    cycle       = 0;
    phase_name  = "cold reset from X";
    in_reset    = 1'b1;
    rst_ni      = 1'b0;
    cold_rst_ni = 1'b0;
    clear_link();
    #0.5;
    check_controls();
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
    run_life(4'd1, 3'd2, 4'd7, 1'b1);

    reset_block(1'b0);
    run_life(4'd2, 3'd6, 4'd11, 1'b0);

    if (errors != 0) begin
      $fatal(1, "FAIL netlist reset: %0d errors", errors);
    end
    $display("PASS netlist reset: control outputs known from X through the cold reset and %s",
             $sformatf("a cluster reset alone, %0d Bare translations, registers and HELLOs",
                       2 * (4 * NUM_HARTS + 1)));
    $finish;
  end

endmodule
