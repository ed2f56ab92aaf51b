// =============================================================================
// tb_walker.sv : unit testbench of the walker and walk caches
// =============================================================================

`timescale 1ns / 1ps

module tb_walker
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import tb_walker_ref_pkg::*;
;

  localparam int unsigned NUM_HARTS = 16;
  localparam longint MAX_CYCLES = 3_000_000;
  localparam longint WALK_LIMIT = 20_000;
  localparam int unsigned BUDGET = 96;
  localparam int unsigned HART_W = $clog2(NUM_HARTS);

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                             clk;
  logic                             rst_n;
  logic             [NUM_HARTS-1:0] walk_valid;
  logic             [NUM_HARTS-1:0] walk_ready;
  pt_walk_req_t     [NUM_HARTS-1:0] walk_req;
  logic             [NUM_HARTS-1:0] rsp_valid;
  pt_fill_t                         rsp;
  logic             [NUM_HARTS-1:0] rsp_credit;
  logic [NUM_HARTS-1:0][EPOCH_W-1:0] walk_epoch;
  logic             [NUM_HARTS-1:0] walk_stale;
  logic                             mem_valid;
  logic                             mem_ready;
  pt_walk_mem_req_t                 mem_req;
  logic                             mem_rsp_valid;
  pt_walk_mem_rsp_t                 mem_rsp;
  logic                             purge_valid;
  logic                             purge_ready;
  pt_sd_disp_t                      purge;
  logic             [NUM_HARTS-1:0] purge_targets;
  logic             [   DSEQ_W-1:0] done_dseq;
  pt_part_cfg_t                     part_cfg;
  pt_hart_ctx_t     [NUM_HARTS-1:0] hart_csr;

  // Each hart's registers follow the walk it shows, unless a test sets them
  logic             [NUM_HARTS-1:0] csr_forced;
  pt_hart_ctx_t     [NUM_HARTS-1:0] csr_force;

  function automatic logic [3:0] satp_field(input pt_mode_e mode);
    unique case (mode)
      MODE_SV39: return SATP_SV39;
      MODE_SV48: return SATP_SV48;
      MODE_SV57: return SATP_SV57;
      default:   return 4'd0;
    endcase
  endfunction

  function automatic pt_hart_ctx_t csr_of(input pt_wctx_t c);
    pt_hart_ctx_t csr;
    csr = '0;
    if (c.virt) begin
      csr.vsatp = {satp_field(c.s_mode), c.asid, c.s_root};
      csr.hgatp = {satp_field(c.g_mode), 2'b00, 14'(c.vmid), c.g_root};
    end else begin
      csr.satp = {satp_field(c.s_mode), c.asid, c.s_root};
    end
    return csr;
  endfunction

  always_comb begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      hart_csr[h] = csr_forced[h] ? csr_force[h] : csr_of(walk_req[h].ctx);
    end
  end

  pt_walker #(
      .NUM_HARTS(NUM_HARTS)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .walk_valid_i     (walk_valid),
      .walk_ready_o     (walk_ready),
      .walk_i           (walk_req),
      .walk_epoch_i     (walk_epoch),
      .walk_stale_o     (walk_stale),
      .walk_rsp_valid_o (rsp_valid),
      .walk_rsp_o       (rsp),
      .walk_rsp_credit_i(rsp_credit),
      .mem_valid_o      (mem_valid),
      .mem_ready_i      (mem_ready),
      .mem_o            (mem_req),
      .mem_rsp_valid_i  (mem_rsp_valid),
      .mem_rsp_i        (mem_rsp),
      .purge_valid_i    (purge_valid),
      .purge_ready_o    (purge_ready),
      .purge_i          (purge),
      .purge_targets_i  (purge_targets),
      .purge_done_dseq_o(done_dseq),
      .part_i           (part_cfg),
      .hart_csr_i       (hart_csr)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Second walker behind the AXI manager, for the walk figure at the AXI port
  // ===========================================================================
  logic             [NUM_HARTS-1:0] bus_walk_valid;
  logic             [NUM_HARTS-1:0] bus_walk_ready;
  pt_walk_req_t     [NUM_HARTS-1:0] bus_walk_req;
  logic             [NUM_HARTS-1:0] bus_rsp_valid;
  pt_fill_t                         bus_rsp;
  logic                             bus_mem_valid;
  logic                             bus_mem_ready;
  pt_walk_mem_req_t                 bus_mem_req;
  logic                             bus_mem_rsp_valid;
  pt_walk_mem_rsp_t                 bus_mem_rsp;
  logic                             bus_purge_ready;
  logic             [   DSEQ_W-1:0] bus_done_dseq;

  logic                             arvalid;
  logic                             arready;
  logic             [ AXI_ID_W-1:0] arid;
  logic             [AXI_ADDR_W-1:0] araddr;
  logic                             rvalid;
  logic                             rready;
  logic             [ AXI_ID_W-1:0] rid;
  logic             [AXI_DATA_W-1:0] rdata;
  logic                             awvalid;
  logic                             wvalid;
  pt_hart_ctx_t     [NUM_HARTS-1:0] bus_hart_csr;

  always_comb begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      bus_hart_csr[h] = csr_of(bus_walk_req[h].ctx);
    end
  end

  pt_walker #(
      .NUM_HARTS(NUM_HARTS)
  ) dut_bus (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .walk_valid_i     (bus_walk_valid),
      .walk_ready_o     (bus_walk_ready),
      .walk_i           (bus_walk_req),
      .walk_epoch_i     ('0),
      .walk_stale_o     (),
      .walk_rsp_valid_o (bus_rsp_valid),
      .walk_rsp_o       (bus_rsp),
      .walk_rsp_credit_i(bus_rsp_valid),
      .mem_valid_o      (bus_mem_valid),
      .mem_ready_i      (bus_mem_ready),
      .mem_o            (bus_mem_req),
      .mem_rsp_valid_i  (bus_mem_rsp_valid),
      .mem_rsp_i        (bus_mem_rsp),
      .purge_valid_i    (1'b0),
      .purge_ready_o    (bus_purge_ready),
      .purge_i          ('0),
      .purge_targets_i  ('0),
      .purge_done_dseq_o(bus_done_dseq),
      .part_i           (part_cfg),
      .hart_csr_i       (bus_hart_csr)
  );

  // Only PTE reads are used: the payload and write ports stay idle
  pt_axi u_axi (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .walk_valid_i    (bus_mem_valid),
      .walk_ready_o    (bus_mem_ready),
      .walk_i          (bus_mem_req),
      .walk_rsp_valid_o(bus_mem_rsp_valid),
      .walk_rsp_o      (bus_mem_rsp),
      .pl_valid_i      (1'b0),
      .pl_ready_o      (),
      .pl_i            ('0),
      .pl_rsp_valid_o  (),
      .pl_rsp_ready_i  (1'b1),
      .pl_rsp_o        (),
      .wr_valid_i      (1'b0),
      .wr_ready_o      (),
      .wr_i            ('0),
      .wr_rsp_valid_o  (),
      .wr_rsp_o        (),
      .axi_awvalid_o   (awvalid),
      .axi_awready_i   (1'b1),
      .axi_awid_o      (),
      .axi_awaddr_o    (),
      .axi_awlen_o     (),
      .axi_awsize_o    (),
      .axi_awburst_o   (),
      .axi_awlock_o    (),
      .axi_awcache_o   (),
      .axi_awprot_o    (),
      .axi_awqos_o     (),
      .axi_awatop_o    (),
      .axi_wvalid_o    (wvalid),
      .axi_wready_i    (1'b1),
      .axi_wdata_o     (),
      .axi_wstrb_o     (),
      .axi_wlast_o     (),
      .axi_bvalid_i    (1'b0),
      .axi_bready_o    (),
      .axi_bid_i       ('0),
      .axi_bresp_i     ('0),
      .axi_arvalid_o   (arvalid),
      .axi_arready_i   (arready),
      .axi_arid_o      (arid),
      .axi_araddr_o    (araddr),
      .axi_arlen_o     (),
      .axi_arsize_o    (),
      .axi_arburst_o   (),
      .axi_arlock_o    (),
      .axi_arcache_o   (),
      .axi_arprot_o    (),
      .axi_arqos_o     (),
      .axi_rvalid_i    (rvalid),
      .axi_rready_o    (rready),
      .axi_rid_i       (rid),
      .axi_rdata_i     (rdata),
      .axi_rresp_i     (2'b00),
      .axi_rlast_i     (1'b1)
  );

  // AXI subordinate: R handshake exactly BUS_LATENCY cycles after AR
  localparam int unsigned BUS_LATENCY = 40;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    addr_t               addr;
    longint              due;
  } bus_read_t;

  bus_read_t bus_reads[$];
  longint    bus_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready   <= 1'b0;
      rvalid    <= 1'b0;
      rid       <= '0;
      rdata     <= '0;
      bus_cycle = 0;
      bus_reads.delete();
    end else begin
      bus_cycle++;
      arready <= 1'b1;
      if (awvalid || wvalid) begin
        fail("walk behind the AXI manager issued a write");
      end
      if (arvalid && arready) begin
        bus_read_t read;
        read.id   = arid;
        read.addr = araddr;
        read.due  = bus_cycle + BUS_LATENCY - 1;
        bus_reads.push_back(read);
      end
      if (rvalid && rready) begin
        rvalid <= 1'b0;
      end
      if (!(rvalid && !rready)) begin
        foreach (bus_reads[i]) begin
          if (bus_reads[i].due <= bus_cycle) begin
            logic [63:0] value;
            value  = rd(bus_reads[i].addr);
            rvalid <= 1'b1;
            rid    <= bus_reads[i].id;
            rdata  <= bus_reads[i].addr[3] ? {value, 64'h0} : {64'h0, value};
            bus_reads.delete(i);
            break;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Testbench state
  // ===========================================================================
  longint      cycle;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;

  // Memory model settings and counters
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned mem_ready_pct;
  int unsigned rsp_take_pct;
  int unsigned reads;
  int unsigned atomics;
  int unsigned in_flight;
  int unsigned max_in_flight;

  typedef struct {
    logic [SLOT_ID_W-1:0] slot;
    addr_t                addr;
    bit                   atomic;
    logic [63:0]          compare;
    logic [63:0]          swap;
    longint               due;
  } mem_op_t;

  mem_op_t                      mem_ops         [        $];

  // Answers to the held slots wait, so that a test can time a walk's fill
  bit          [WALK_SLOTS-1:0] mem_hold;

  // Requests per hart, one walk outstanding per hart, or several in burst
  // mode, where the answers are matched by id
  pt_walk_req_t                 queue           [NUM_HARTS] [$];
  bit                           busy            [NUM_HARTS];
  bit                           burst_mode;
  pt_walk_req_t                 burst_req       [NUM_HARTS] [$];
  longint                       take_cycle      [NUM_HARTS] [$];
  pt_walk_req_t                 busy_req        [NUM_HARTS];
  longint                       busy_since      [NUM_HARTS];
  bit                           must_retry      [NUM_HARTS];
  bit                           may_leaf        [NUM_HARTS];
  int unsigned                  answered;
  int unsigned                  retries;
  longint                       last_latency;
  pt_fill_t                     last_rsp        [NUM_HARTS];
  bit                           check_ref;
  int unsigned                  kinds           [string];

  // Slice result buffers: the credit returns two cycles after an entry
  // leaves, through the slice's pulse flop and the register at the top
  int unsigned                  rsp_buffered    [NUM_HARTS];
  bit                           rsp_hold        [NUM_HARTS];
  logic         [NUM_HARTS-1:0] credit_pulse;
  bit                           stale_ok        [NUM_HARTS];
  int unsigned                  stale_events    [NUM_HARTS];
  int unsigned                  slot_takes      [NUM_HARTS];

  // Purge requests
  pt_sd_disp_t                  purge_q         [        $];
  logic         [NUM_HARTS-1:0] purge_tq        [        $];
  logic         [   DSEQ_W-1:0] last_fired_dseq;
  logic         [   DSEQ_W-1:0] prev_done;

  // Walk-cache hits that a walk takes: the VS and nested banks at its start,
  // the G bank at the start of a G-stage translation. Read through the
  // hierarchy, by the level of the hit.
  int unsigned                  vs_look_hits    [8];
  int unsigned                  nest_look_hits  [8];
  int unsigned                  g_start_hits    [8];

  always @(posedge clk) begin
    if (rst_n && dut.s2_live && !dut.s2_chk_q.fault) begin
      if (dut.s2_state.phase == pt_walker_pkg::PH_LOOK) begin
        if (dut.s2_vs_hit) begin
          vs_look_hits[dut.vs_level]++;
        end
        if (dut.s2_nest_hit && dut.s2_state.req.ctx.virt) begin
          nest_look_hits[dut.nest_level]++;
        end
      end
      if (dut.s2_g_hit && (dut.s2_state.phase == pt_walker_pkg::PH_GLOOK
          || (dut.s2_state.phase == pt_walker_pkg::PH_VS_PTE && dut.s2_state.req.ctx.virt))) begin
        g_start_hits[dut.g_level]++;
      end
    end
  end

  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  // ===========================================================================
  // Walk-cache roots
  // ===========================================================================
  // The context of the walk that filled each entry, taken from its slot in
  // S2 and kept when the fill is written in the next cycle. Every hit read in
  // S2 must come from a walk with the roots of the walk that reads it, and
  // the root bits that S1 reads must agree with the stored tags.
  pt_wctx_t    fill_ctx;
  pt_wctx_t    vs_filled   [PWC_VS];
  int unsigned root_checks;
  int unsigned root_bits;

  function automatic bit same_g_root(input pt_wctx_t a, input pt_wctx_t b);
    return a.g_mode == b.g_mode && a.g_root[PPN_W-1:2] == b.g_root[PPN_W-1:2];
  endfunction

  // A VS entry of a V=1 walk also depends on the G stage of its tables
  function automatic bit vs_roots_match(input pt_wctx_t entry, input pt_wctx_t walk);
    return entry.virt == walk.virt && entry.s_root == walk.s_root
        && (!walk.virt || same_g_root(entry, walk));
  endfunction

  function automatic void check_roots(input string bank, input int index, input bit same);
    root_checks++;
    if (!same) begin
      fail($sformatf("slot %0d hit %s entry %0d of a walk under other roots", dut.s2_slot_q,
                     bank, index));
    end
  endfunction

`ifndef PT_NATIVE
  pt_wctx_t g_filled    [PWC_G];
  pt_wctx_t nest_filled [PWC_NEST];
`endif

  // Each valid entry's root bit of the S1 slot must equal a compare of the
  // whole tag
  function automatic void check_root_bit(input string bank, input int index, input bit bit_ok,
                                         input bit tag_same);
    root_bits++;
    if (bit_ok != tag_same) begin
      fail($sformatf("%s entry %0d root bit %0d for slot %0d, tag compare %0d", bank, index,
                     bit_ok, dut.s1_slot_q, tag_same));
    end
  endfunction

  // A fill into a full mask gives up an entry of its own level or above when
  // the mask holds one
  int unsigned victim_checks;
  int unsigned victim_choices;

  function automatic void check_victim(input string bank, input bit write, input int entries,
                                       input logic [31:0] mask, input logic [31:0] valid,
                                       input logic [31:0] victim, input logic [31:0] upper);
    if (!write) return;
    victim_checks++;
    if (victim == '0) fail($sformatf("%s fill without a victim", bank));
    if ((mask & ~valid) != '0) return;
    if ((upper & mask) != '0 && (upper & mask) != mask) victim_choices++;
    if ((upper & mask) != '0 && (victim & upper) == '0) begin
      fail($sformatf("%s fill of level %0d gave up a deeper entry (victim 0x%08x, level or above 0x%08x)",
                     bank, dut.u_pwc.fill_q.level, victim, upper & mask));
    end
  endfunction

  function automatic logic [31:0] upper_entries(input int entries, input logic [2:0] levels[32],
                                                input logic [2:0] fill_level);
    logic [31:0] upper;
    upper = '0;
    for (int i = 0; i < entries; i++) upper[i] = levels[i] >= fill_level;
    return upper;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      logic [2:0] levels[32];
      for (int i = 0; i < PWC_VS; i++) levels[i] = dut.u_pwc.u_vs.entry_q[i].level;
      check_victim("VS", dut.u_pwc.u_vs.fill_write, PWC_VS, 32'(dut.u_pwc.u_vs.fill_mask_i),
                   32'(dut.u_pwc.u_vs.valid_q), 32'(dut.u_pwc.u_vs.victim),
                   upper_entries(PWC_VS, levels, dut.u_pwc.u_vs.fill_level_i));
`ifndef PT_NATIVE
      for (int i = 0; i < PWC_G; i++) levels[i] = dut.u_pwc.g_hyp.u_g.entry_q[i].level;
      check_victim("G", dut.u_pwc.g_hyp.u_g.fill_write, PWC_G, 32'(dut.u_pwc.g_hyp.u_g.fill_mask_i),
                   32'(dut.u_pwc.g_hyp.u_g.valid_q), 32'(dut.u_pwc.g_hyp.u_g.victim),
                   upper_entries(PWC_G, levels, dut.u_pwc.g_hyp.u_g.fill_level_i));
      for (int i = 0; i < PWC_NEST; i++) levels[i] = dut.u_pwc.g_hyp.u_nest.entry_q[i].level;
      check_victim("nested", dut.u_pwc.g_hyp.u_nest.fill_write, PWC_NEST,
                   32'(dut.u_pwc.g_hyp.u_nest.fill_mask_i), 32'(dut.u_pwc.g_hyp.u_nest.valid_q),
                   32'(dut.u_pwc.g_hyp.u_nest.victim),
                   upper_entries(PWC_NEST, levels, dut.u_pwc.g_hyp.u_nest.fill_level_i));
`endif
    end
  end

  // Hits are checked before the writes of the same edge, which land after
  // the S2 read
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < PWC_VS; i++) begin
        if (dut.s1_valid_q && dut.u_pwc.u_vs.valid_q[i]) begin
          check_root_bit("VS", i, dut.u_pwc.u_vs.root_ok[i], dut.u_pwc.u_vs.entry_q[i].root
                         == pt_walker_pkg::pt_vs_tag(dut.s1_key_state.req.ctx));
        end
        if (dut.s2_valid_q && dut.vs_hit && dut.u_pwc.u_vs.chosen[i]) begin
          check_roots("VS", i, vs_roots_match(vs_filled[i], dut.s2_state.req.ctx));
        end
        if (dut.u_pwc.u_vs.fill_write && dut.u_pwc.u_vs.victim[i]) vs_filled[i] = fill_ctx;
      end
`ifndef PT_NATIVE
      for (int i = 0; i < PWC_G; i++) begin
        if (dut.s1_valid_q && dut.u_pwc.g_hyp.u_g.valid_q[i]) begin
          check_root_bit("G", i, dut.u_pwc.g_hyp.u_g.root_ok[i], dut.u_pwc.g_hyp.u_g.entry_q[i].root
                         == pt_walker_pkg::pt_g_tag(dut.s1_key_state.req.ctx));
        end
        if (dut.s2_valid_q && dut.g_hit && dut.u_pwc.g_hyp.u_g.chosen[i]) begin
          check_roots("G", i, same_g_root(g_filled[i], dut.s2_state.req.ctx));
        end
        if (dut.u_pwc.g_hyp.u_g.fill_write && dut.u_pwc.g_hyp.u_g.victim[i]) g_filled[i] = fill_ctx;
      end
      for (int i = 0; i < PWC_NEST; i++) begin
        if (dut.s1_valid_q && dut.u_pwc.g_hyp.u_nest.valid_q[i]) begin
          check_root_bit("nested", i, dut.u_pwc.g_hyp.u_nest.root_ok[i],
                         dut.u_pwc.g_hyp.u_nest.entry_q[i].root
                         == pt_walker_pkg::pt_nest_tag(dut.s1_key_state.req.ctx));
        end
        if (dut.s2_valid_q && dut.nest_hit && dut.u_pwc.g_hyp.u_nest.chosen[i]) begin
          check_roots("nested", i, nest_filled[i].s_root == dut.s2_state.req.ctx.s_root
                      && same_g_root(nest_filled[i], dut.s2_state.req.ctx));
        end
        if (dut.u_pwc.g_hyp.u_nest.fill_write && dut.u_pwc.g_hyp.u_nest.victim[i]) begin
          nest_filled[i] = fill_ctx;
        end
      end
`endif
      if (dut.u_pwc.fill_vs_i || dut.u_pwc.fill_g_i || dut.u_pwc.fill_nest_i) begin
        fill_ctx = dut.s2_state.req.ctx;
      end
    end
  end

  // ===========================================================================
  // Response check against the reference walk
  // ===========================================================================
  function automatic void check_result(input int h, input pt_walk_req_t req, input pt_fill_t got);
    expect_t x;
    if (got.id != req.id) begin
      fail($sformatf("hart %0d id %0d, expected %0d", h, got.id, req.id));
    end
    if (got.result == RES_RETRY) begin
      retries++;
      if (!must_retry[h] && !stale_ok[h]) begin
        fail($sformatf("hart %0d RETRY without a purge", h));
      end
      return;
    end
    if (must_retry[h] && !may_leaf[h]) begin
      fail($sformatf("hart %0d answered %s after a purge ended its walk", h, got.result.name()));
    end
    if (!check_ref) begin
      return;
    end
    x = ref_walk(req);
    kinds[x.result==RES_LEAF?"leaf" : $sformatf(
        "%s dep %0d imp %0d", x.kind.name(), x.dep, x.implicit
    )]++;
    if (x.ad_missing) begin
      fail($sformatf("hart %0d va %h: A/D not set in memory", h, {req.vpn, 12'h0}));
    end
    if (got.result != x.result) begin
      fail($sformatf(
           "hart %0d va %h: result %s, expected %s (kind %s)",
           h,
           {
             req.vpn, 12'h0
           },
           got.result.name(),
           x.result.name(),
           x.kind.name()
           ));
      return;
    end
    if (x.result == RES_FAULT) begin
      if (got.fault.kind != x.kind || got.fault.dep != x.dep || got.fault.implicit != x.implicit
          || (x.kind == FLT_GUEST && got.fault.gpa != x.gpa)
          || got.fault.access != req.access || got.fault.priv_u != req.priv_u
          || got.fault.hlvx != req.hlvx) begin
        fail($sformatf(
             "hart %0d va %h: fault %s dep %0d imp %0d gpa %h, expected %s dep %0d imp %0d gpa %h",
             h,
             {
               req.vpn, 12'h0
             },
             got.fault.kind.name(),
             got.fault.dep,
             got.fault.implicit,
             got.fault.gpa,
             x.kind.name(),
             x.dep,
             x.implicit,
             x.gpa
             ));
      end
      return;
    end
    if (got.entry.size != x.size || got.entry.ppn != x.ppn || got.entry.vpn != x.vpn
        || got.entry.perm != x.perm || got.entry.gperm != x.gperm || got.entry.glb != x.glb
        || got.entry.vs_bare != x.vs_bare
        || got.entry.frag != x.frag || got.entry.gbig != x.gbig || got.entry.ghash != x.ghash
        || got.entry.asid != req.ctx.asid || got.entry.vmid != req.ctx.vmid
        || got.entry.virt != req.ctx.virt) begin
      fail($sformatf(
           "hart %0d va %h: leaf size %s ppn %h vpn %h perm %b gperm %b g %0d bare %0d frag %0d gbig %0d ghash %h, expected %s ppn %h vpn %h perm %b gperm %b g %0d bare %0d frag %0d gbig %0d ghash %h",
           h,
           {
             req.vpn, 12'h0
           },
           got.entry.size.name(),
           got.entry.ppn,
           got.entry.vpn,
           got.entry.perm,
           got.entry.gperm,
           got.entry.glb,
           got.entry.vs_bare,
           got.entry.frag,
           got.entry.gbig,
           got.entry.ghash,
           x.size.name(),
           x.ppn,
           x.vpn,
           x.perm,
           x.gperm,
           x.glb,
           x.vs_bare,
           x.frag,
           x.gbig,
           x.ghash
           ));
    end
  endfunction

  // ===========================================================================
  // Clocked models: request drivers, result sink, memory, purge port
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credit    <= '0;
      credit_pulse  = '0;
      mem_ready     <= 1'b0;
      mem_rsp_valid <= 1'b0;
      mem_rsp       <= '0;
      purge_valid   <= 1'b0;
      purge         <= '0;
      purge_targets <= '0;
      mem_ops.delete();
      in_flight = 0;
      for (int h = 0; h < NUM_HARTS; h++) begin
        busy[h] = 0;
        rsp_buffered[h] = 0;
        burst_req[h].delete();
        walk_valid[h] <= queue[h].size() != 0;
        if (queue[h].size() != 0) begin
          walk_req[h] <= queue[h][0];
        end
      end
    end else begin
      cycle++;

      // Walk requests
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (walk_valid[h] && walk_ready[h]) begin
          busy[h]       = 1;
          busy_req[h]   = walk_req[h];
          busy_since[h] = cycle;
          must_retry[h] = 0;
          may_leaf[h]   = 0;
          take_cycle[h].push_back(cycle);
          if (burst_mode) begin
            burst_req[h].push_back(walk_req[h]);
          end
          void'(queue[h].pop_front());
        end
        if ((!busy[h] || burst_mode) && queue[h].size() != 0) begin
          walk_valid[h] <= 1'b1;
          walk_req[h]   <= queue[h][0];
        end else begin
          walk_valid[h] <= 1'b0;
        end
        if (busy[h] && cycle - busy_since[h] > WALK_LIMIT) begin
          fail($sformatf("watchdog: hart %0d walk unanswered for %0d cycles", h, WALK_LIMIT));
          busy[h] = 0;
        end
      end

      // Results, each taken into the slice's buffer on arrival
      rsp_credit <= credit_pulse;
      credit_pulse = '0;
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (rsp_valid[h]) begin
          rsp_buffered[h]++;
          if (rsp_buffered[h] > WALK_RSP_BUF) begin
            fail($sformatf("result for hart %0d sent without a credit", h));
          end
          if (walk_stale[h]) begin
            stale_events[h]++;
            if (rsp.result != RES_RETRY) fail($sformatf("stale pulse of hart %0d without RETRY", h));
          end
          if (burst_mode) begin
            int found;
            found = -1;
            foreach (burst_req[h][i]) begin
              if (burst_req[h][i].id == rsp.id && found < 0) begin
                found = i;
              end
            end
            if (found < 0) begin
              fail($sformatf("result for hart %0d with unknown id %0d", h, rsp.id));
            end else begin
              last_rsp[h] = rsp;
              check_result(h, burst_req[h][found], rsp);
              burst_req[h].delete(found);
              busy[h] = burst_req[h].size() != 0;
              answered++;
            end
          end else if (!busy[h]) begin
            fail($sformatf("result for idle hart %0d", h));
          end else begin
            last_latency = cycle - busy_since[h];
            last_rsp[h]  = rsp;
            check_result(h, busy_req[h], rsp);
            busy[h] = 0;
            answered++;
          end
        end else if (walk_stale[h]) begin
          fail($sformatf("stale pulse of hart %0d without a result", h));
        end
        if (rsp_buffered[h] != 0 && !rsp_hold[h] && $urandom_range(99) < rsp_take_pct) begin
          rsp_buffered[h]--;
          credit_pulse[h] = 1'b1;
        end
      end

      // Walks that take a slot
      if (dut.accept) begin
        slot_takes[dut.accept_hart]++;
      end

      // Memory requests
      if (mem_valid && mem_ready) begin
        mem_op_t op;
        op.slot    = mem_req.slot;
        op.addr    = mem_req.addr;
        op.atomic  = mem_req.atomic;
        op.compare = mem_req.compare;
        op.swap    = mem_req.swap;
        op.due     = cycle + longint'($urandom_range(lat_max, lat_min)) - 1;
        foreach (mem_ops[i]) begin
          if (mem_ops[i].slot == op.slot) begin
            fail($sformatf("slot %0d has two memory requests outstanding", op.slot));
          end
        end
        if (op.addr[2:0] != 3'b000) begin
          fail($sformatf("misaligned PTE address %h", op.addr));
        end
        mem_ops.push_back(op);
        if (op.atomic) begin
          atomics++;
        end else begin
          reads++;
        end
        in_flight++;
        if (in_flight > max_in_flight) begin
          max_in_flight = in_flight;
        end
      end
      mem_ready <= $urandom_range(99) < mem_ready_pct;

      // Memory answers, one per cycle, any due one
      mem_rsp_valid <= 1'b0;
      begin
        int pick;
        int due_count;
        pick      = -1;
        due_count = 0;
        foreach (mem_ops[i]) begin
          if (mem_ops[i].due <= cycle && !mem_hold[mem_ops[i].slot]) begin
            due_count++;
            if ($urandom_range(due_count - 1) == 0) begin
              pick = i;
            end
          end
        end
        if (pick >= 0) begin
          mem_op_t        op;
          logic    [63:0] old;
          op = mem_ops[pick];
          mem_ops.delete(pick);
          in_flight--;
          old = rd(op.addr);
          if (op.atomic && race_word.exists(word(op.addr))) begin
            // Another agent changed the PTE between the read and the update
            race_word.delete(word(op.addr));
            old = old | 64'h100;
            wr(op.addr, old);
          end
          if (op.atomic && old == op.compare && !err_word.exists(word(op.addr))) begin
            wr(op.addr, op.swap);
          end
          mem_rsp_valid <= 1'b1;
          mem_rsp.slot  <= op.slot;
          mem_rsp.data  <= old;
          mem_rsp.err   <= err_word.exists(word(op.addr));
        end
      end

      // Purge port: walks in a slot or a join record end unless the action
      // is ADDR, requests in a skid buffer do not. A joined walk also ends
      // when the purge targets the hart of the walk it waits on. A slot kept
      // only for joined results holds no walk of its own hart.
      // A result picked in the purge cycle leaves as it is.
      if (purge_valid && purge_ready) begin
        for (int h = 0; h < NUM_HARTS; h++) begin
          bit in_slot;
          bit picked;
          bit owner_ended;
          in_slot     = dut.accept && dut.accept_hart == HART_W'(h);
          picked      = 0;
          owner_ended = 0;
          for (int s = 0; s < WALK_SLOTS; s++) begin
            if (dut.busy_q[s] && !dut.answered_q[s] && dut.hart_q[s] == HART_W'(h)) begin
              in_slot = 1;
              picked |= dut.slot_grant[s];
              // A last step in the purge's cycle writes its result, and the
              // slice drops it as the result of a stale MSHR
              picked |= dut.s2_valid_q && dut.s2_slot_q == SLOT_ID_W'(s) && !dut.ended_q[s]
                  && dut.step_done;
            end
          end
          if (dut.join_valid_q[h]) begin
            in_slot = 1;
            picked |= dut.join_grant[h];
            for (int s = 0; s < WALK_SLOTS; s++) begin
              owner_ended |= dut.join_pick_q[h][s] && purge_targets[dut.hart_q[s]];
            end
          end
          if ((purge_targets[h] || owner_ended) && busy[h] && in_slot
              && purge.action.kind != SD_ADDR) begin
            if (!must_retry[h]) begin
              may_leaf[h] = picked;
            end
            must_retry[h] = 1;
          end
        end
        if (purge.last) begin
          last_fired_dseq = purge.dseq;
        end
        void'(purge_q.pop_front());
        void'(purge_tq.pop_front());
      end
      if (purge_q.size() != 0) begin
        purge_valid   <= 1'b1;
        purge         <= purge_q[0];
        purge_targets <= purge_tq[0];
      end else begin
        purge_valid <= 1'b0;
      end

      // Done number moves forward only, and never past a request not applied
      if (done_dseq != prev_done) begin
        if (!pt_dseq_le(prev_done, done_dseq) || !pt_dseq_le(done_dseq, last_fired_dseq)) begin
          fail($sformatf(
               "purge done %0d after %0d, last sent %0d", done_dseq, prev_done, last_fired_dseq));
        end
        prev_done = done_dseq;
      end

      // An ended walk issues nothing more
      if (mem_valid && mem_ready && !dut.mem_lock_q && dut.ended_q[mem_req.slot]) begin
        fail($sformatf("ended walk in slot %0d issued a memory request", mem_req.slot));
      end

      if (cycle > MAX_CYCLES) begin
        $display("[%0d] ERROR watchdog: testbench cycle limit", cycle);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "testbench cycle limit");
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic do_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;
    prev_done       = '0;
    last_fired_dseq = '0;
  endtask

  task automatic wait_idle(input longint limit = 200_000);
    longint start;
    bit     idle;
    start = cycle;
    do begin
      @(posedge clk);
      idle = mem_ops.size() == 0 && purge_q.size() == 0;
      for (int h = 0; h < NUM_HARTS; h++) begin
        idle &= !busy[h] && queue[h].size() == 0 && !walk_valid[h];
      end
    end while (!idle && cycle - start < limit);
    if (!idle) begin
      fail("timed out waiting for the walker to go idle");
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic pt_wctx_t make_ctx(
      input logic virt, input pt_mode_e s_mode, input logic [ASID_W-1:0] asid,
      input logic [PPN_W-1:0] s_root, input pt_mode_e g_mode, input logic [VMID_W-1:0] vmid,
      input logic [PPN_W-1:0] g_root);
    pt_wctx_t c;
    c        = '0;
    c.virt   = virt;
    c.s_mode = s_mode;
    c.asid   = asid;
    c.s_root = s_root;
    c.g_mode = g_mode;
    c.vmid   = virt ? vmid : '0;
    c.g_root = g_root;
    return c;
  endfunction

  function automatic pt_walk_req_t make_req(input pt_wctx_t c, input logic [63:0] va,
                                            input pt_access_e access, input logic priv_u,
                                            input logic [MSHR_ID_W-1:0] id);
    pt_walk_req_t r;
    r        = '0;
    r.id     = id;
    r.vpn    = va[63:12];
    r.access = access;
    r.priv_u = priv_u;
    r.ctx    = c;
    return r;
  endfunction

  // One walk on hart 0 of the walker behind the AXI manager, timed from the
  // request handshake to the answer handshake
  task automatic walk_bus(input pt_walk_req_t r, output pt_fill_t got, output longint latency);
    longint start;
    @(negedge clk);
    bus_walk_req[0]   = r;
    bus_walk_valid[0] = 1'b1;
    // The ready follows the valid in the same cycle
    #0.1;
    while (!bus_walk_ready[0]) begin
      @(negedge clk);
      #0.1;
    end
    start = bus_cycle;
    @(negedge clk);
    bus_walk_valid[0] = 1'b0;
    while (!bus_rsp_valid[0] && bus_cycle - start < WALK_LIMIT) begin
      @(negedge clk);
    end
    if (!bus_rsp_valid[0]) begin
      fail("watchdog: walk behind the AXI manager unanswered");
    end
    got     = bus_rsp;
    latency = bus_cycle - start;
    @(negedge clk);
  endtask

  // Send one walk and wait for its answer
  task automatic walk_one(input int h, input pt_walk_req_t r, output pt_fill_t got);
    queue[h].push_back(r);
    wait_idle();
    got = last_rsp[h];
  endtask

  task automatic begin_test(input string name, output int unsigned mark);
    $display("[%0d] test %s", cycle, name);
    mark = errors;
  endtask

  task automatic end_test(input string name, input int unsigned mark);
    if (errors == mark) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  function automatic void expect_fault(input string what, input pt_fill_t got,
                                       input pt_fault_e kind, input bit dep, input bit implicit);
    if (got.result != RES_FAULT || got.fault.kind != kind || got.fault.dep != dep
        || got.fault.implicit != implicit) begin
      fail($sformatf(
           "%s: got %s %s dep %0d imp %0d, expected FAULT %s dep %0d imp %0d",
           what,
           got.result.name(),
           got.fault.kind.name(),
           got.fault.dep,
           got.fault.implicit,
           kind.name(),
           dep,
           implicit
           ));
    end
  endfunction

  function automatic void expect_leaf(input string what, input pt_fill_t got,
                                      input pt_pgsize_e size);
    if (got.result != RES_LEAF || got.entry.size != size) begin
      fail($sformatf(
           "%s: got %s size %s, expected LEAF %s",
           what,
           got.result.name(),
           got.entry.size.name(),
           size.name()
           ));
    end
  endfunction

  function automatic int unsigned count_ones(input logic [63:0] v);
    return $countones(v);
  endfunction

  `include "tb_walker_join.svh"
  `include "tb_walker_tests.svh"

  // Included last, because a process declared ahead of the sequence moves
  // the random seeds of the sequence and of the clocked models
  `include "tb_walker_race.svh"

endmodule
