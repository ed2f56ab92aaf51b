// =============================================================================
// tb_l2tlb.sv : unit testbench of the L2 TLB slice
// =============================================================================

module tb_l2tlb;
  import pt_cfg_pkg::*;
  import pt_pkg::*;

  localparam int unsigned MAX_CYCLES = 400_000;
  localparam int unsigned WAIT_LIMIT = 4_000;
  localparam int unsigned HIT_CYCLES = 4;

  // Page regions, selected by VPN[32:30]
  localparam int unsigned REGION_LSB = 30;
  localparam int unsigned REG_4K = 0;
  localparam int unsigned REG_2M = 1;
  localparam int unsigned REG_1G = 2;
  localparam int unsigned REG_512G = 3;
  localparam int unsigned REG_GLOBAL = 4;
  localparam int unsigned REG_FAULT = 5;
  localparam int unsigned REG_FAULT_AD = 6;
  localparam int unsigned REG_GBIG = 7;

  // VPN bits below a 2 MiB and a 1 GiB page number
  localparam int unsigned SHIFT_2M = 9;
  localparam int unsigned SHIFT_1G = 18;

  typedef logic [FULL_VPN_W-1:0] vpn_t;

  typedef struct {
    int unsigned        port;
    int unsigned        id;
    vpn_t               vpn;
    pt_access_e access;
    logic               priv_u;
    logic               hlvx;
    logic               must_walk;
    pt_wctx_t           ctx;
  } req_t;

  typedef struct {
    int unsigned        id;
    vpn_t               vpn;
    pt_access_e access;
    logic               priv_u;
    logic               hlvx;
    pt_wctx_t           ctx;
    bit                 old_epoch;
    longint             due;
  } walk_t;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                          imiss_valid;
  logic                          imiss_ready;
  pt_miss_req_t                  imiss;
  logic                          ifill_valid;
  pt_fill_t                      ifill;
  logic                          dmiss_valid;
  logic                          dmiss_ready;
  pt_miss_req_t                  dmiss;
  logic                          dfill_valid;
  pt_fill_t                      dfill;
  logic                          walk_valid;
  logic                          walk_ready;
  pt_walk_req_t                  walk_req;
  logic                          walk_rsp_valid;
  pt_fill_t                      walk_rsp;
  logic                          walk_rsp_credit;
  logic                          hold;
  logic                          epoch_bump;
  logic         [   EPOCH_W-1:0] epoch;
  logic                          flush;
  logic                          drained;
  logic                          busy;
  logic                          starving;
  logic                          purge_valid;
  logic                          purge_ready;
  pt_purge_t                     purge;
  logic         [AGENT_FIFO-1:0] purge_done;
  logic                          err_valid;
  pt_err_t                       err;
  pt_hart_ctx_t                  live_csr;

  pt_l2tlb dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .live_csr_i      (live_csr),
      .imiss_valid_i   (imiss_valid),
      .imiss_ready_o   (imiss_ready),
      .imiss_i         (imiss),
      .ifill_valid_o   (ifill_valid),
      .ifill_o         (ifill),
      .dmiss_valid_i   (dmiss_valid),
      .dmiss_ready_o   (dmiss_ready),
      .dmiss_i         (dmiss),
      .dfill_valid_o   (dfill_valid),
      .dfill_o         (dfill),
      .walk_valid_o    (walk_valid),
      .walk_ready_i    (walk_ready),
      .walk_o          (walk_req),
      .walk_rsp_valid_i (walk_rsp_valid),
      .walk_rsp_i       (walk_rsp),
      .walk_rsp_credit_o(walk_rsp_credit),
      .hold_i           (hold),
      .epoch_bump_i     (epoch_bump),
      .epoch_o          (epoch),
      .flush_i         (flush),
      .drained_o       (drained),
      .busy_o          (busy),
      .starving_o      (starving),
      .purge_valid_i   (purge_valid),
      .purge_ready_o   (purge_ready),
      .purge_i         (purge),
      .purge_done_o    (purge_done),
      .err_valid_o     (err_valid),
      .err_o           (err)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int unsigned passed;
  int unsigned failed;
  int unsigned errors;
  string       test_name;

  // Failures are counted and the run goes on; the summary decides the exit
  function automatic void fail(input string text);
    errors++;
    $display("ERROR [%0d] %s: %s", cycle, test_name, text);
  endfunction

  task automatic begin_test(input string name);
    test_name = name;
    errors    = 0;
  endtask

  task automatic end_test();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
  endtask

  // ===========================================================================
  // Translation model
  // ===========================================================================
  bit dirty[vpn_t];

  // One 256 TiB leaf can be mapped over the regions while a test needs it
  localparam int unsigned HUGE_SHIFT = 36;
  localparam int unsigned BIG_SET_LSB = 18;
  bit   huge_on;
  vpn_t huge_base;

  function automatic int unsigned region_of(input vpn_t vpn);
    return int'(vpn[REGION_LSB+:3]);
  endfunction

  function automatic logic in_huge(input vpn_t vpn);
    return huge_on && vpn >> HUGE_SHIFT == huge_base >> HUGE_SHIFT;
  endfunction

  function automatic pt_pgsize_e size_of(input vpn_t vpn);
    if (in_huge(vpn)) begin
      return PG_256T;
    end
    unique case (region_of(
        vpn
    ))
      REG_2M:   return PG_2M;
      REG_1G:   return PG_1G;
      REG_512G: return PG_512G;
      default:  return PG_4K;
    endcase
  endfunction

  function automatic vpn_t base_of(input vpn_t vpn);
    return vpn & ~((vpn_t'(1) << pt_size_shift(size_of(vpn))) - 1);
  endfunction

  function automatic logic is_fault(input vpn_t vpn);
    return region_of(vpn) == REG_FAULT || region_of(vpn) == REG_FAULT_AD;
  endfunction

  // Guest frame of a V=1 page; a few low VPN bits pick its hash
  function automatic vpn_t guest_page(input vpn_t vpn);
    return vpn_t'(64'h40_0000) + (vpn_t'(vpn[3:0]) << 9);
  endfunction

  // A guest with vsatp Bare gets a global entry of its own, without VS-stage
  // permissions, and a host page that differs from the paged guest's
  function automatic pt_tlb_entry_t model_leaf(input vpn_t vpn, input pt_wctx_t ctx);
    pt_tlb_entry_t        entry;
    vpn_t                 base;
    logic          [63:0] mix;
    logic                 vs_bare;
    base    = base_of(vpn);
    vs_bare = ctx.virt && ctx.s_mode == MODE_BARE;
    mix     = 64'(base) * 64'h9e37_79b9_7f4a_7c15 ^ 64'(ctx.virt) << 40 ^ 64'(vs_bare) << 41;
    if (region_of(vpn) != REG_GLOBAL && !vs_bare) begin
      mix ^= 64'(ctx.asid) << 20;
    end
    entry         = '0;
    entry.vpn     = base[VPN_W-1:0];
    entry.size    = size_of(vpn);
    entry.asid    = ctx.asid;
    entry.vmid    = ctx.virt ? ctx.vmid : '0;
    entry.glb     = region_of(vpn) == REG_GLOBAL || vs_bare;
    entry.virt    = ctx.virt;
    entry.vs_bare = vs_bare;
    entry.ppn     = PPN_W'(mix[63:20]) & ~((PPN_W'(1) << pt_size_shift(entry.size)) - 1);
    entry.perm    = '{r: 1'b1, w: 1'b1, x: mix[3], u: mix[4], d: dirty.exists(base)};
    entry.gperm   = '1;
    entry.gbig    = ctx.virt && (region_of(vpn) == REG_GBIG || in_huge(vpn));
    entry.ghash   = ctx.virt ? pt_ghash(guest_page(base)) : '0;
    if (vs_bare) begin
      entry.perm = '1;
    end
    return entry;
  endfunction

  function automatic pt_wctx_t make_ctx(input logic virt, input int unsigned asid,
                                        input int unsigned vmid);
    pt_wctx_t ctx;
    ctx        = '0;
    ctx.virt   = virt;
    ctx.s_mode = MODE_SV48;
    ctx.asid   = ASID_W'(asid);
    ctx.s_root = PPN_W'(32'h1000 + asid);
    if (virt) begin
      ctx.g_mode = MODE_SV48;
      ctx.vmid   = VMID_W'(vmid);
      ctx.g_root = PPN_W'(32'h8000 + vmid * 4);
    end
    return ctx;
  endfunction

  function automatic vpn_t page(input int unsigned region, input longint offset);
    return (vpn_t'(region) << REGION_LSB) + vpn_t'(offset);
  endfunction

  // ===========================================================================
  // L1 ports
  // ===========================================================================
  req_t        send_q        [2] [        $];
  req_t        drive_req     [2];
  bit          drive_valid   [2];
  bit          taken         [2];
  bit          open_id       [2] [L1_MISSES];
  req_t        open_req      [2] [L1_MISSES];
  longint      accept_cycle  [2] [L1_MISSES];
  bit          answered      [2] [L1_MISSES];
  bit          in_use        [2] [L1_MISSES];
  pt_fill_t    answer        [2] [L1_MISSES];
  longint      answer_cycle  [2] [L1_MISSES];
  int unsigned retries;
  int unsigned random_cycles;
  int unsigned answers;
  bit          debug;

  function automatic pt_miss_req_t to_miss(input req_t req);
    pt_miss_req_t miss;
    miss           = '0;
    miss.id        = MISS_ID_W'(req.id);
    miss.vpn       = req.vpn;
    miss.access    = req.access;
    miss.priv_u    = req.priv_u;
    miss.hlvx      = req.hlvx;
    miss.must_walk = req.must_walk;
    miss.ctx       = req.ctx;
    return miss;
  endfunction

  // Expected answer, checked against the model and never the design
  function automatic void check_answer(input int unsigned port, input pt_fill_t fill);
    req_t          req;
    pt_tlb_entry_t expect_entry;
    int unsigned   id;
    int unsigned   shift;
    id = int'(fill.id);
    if (!open_id[port][id]) begin
      fail($sformatf("port %0d answer for id %0d that is not open", port, id));
      return;
    end
    req = open_req[port][id];
    answers++;
    unique case (fill.result)
      RES_LEAF: begin
        expect_entry = model_leaf(req.vpn, req.ctx);
        if (is_fault(req.vpn)) begin
          fail($sformatf("leaf for faulting page %h", req.vpn));
        end
        // A fill answers with the whole leaf, a hit on a stored 1 GiB piece
        // with the piece
        if (expect_entry.size > PG_1G && fill.entry.size == PG_1G) begin
          shift = pt_size_shift(expect_entry.size);
          expect_entry.ppn |= PPN_W'(req.vpn) & ~((PPN_W'(1) << 18) - 1) & ((PPN_W'(1) << shift) - 1);
          expect_entry.size = PG_1G;
          expect_entry.frag = 1'b1;
        end
        if (fill.entry.size != expect_entry.size || fill.entry.ppn != expect_entry.ppn
            || fill.entry.frag != expect_entry.frag || fill.entry.glb != expect_entry.glb
            || fill.entry.virt != expect_entry.virt || fill.entry.vmid != expect_entry.vmid
            || fill.entry.vs_bare != expect_entry.vs_bare
            || (!expect_entry.glb && fill.entry.asid != expect_entry.asid)
            || fill.entry.gbig != expect_entry.gbig || fill.entry.ghash != expect_entry.ghash
            || fill.entry.perm.x != expect_entry.perm.x
            || fill.entry.perm.u != expect_entry.perm.u
            || (fill.entry.perm.d && !expect_entry.perm.d)) begin
          fail($sformatf("leaf for %h is %p", req.vpn, fill.entry));
          fail($sformatf("model expects %p", expect_entry));
        end
        shift = pt_size_shift(fill.entry.size);
        if (fill.entry.vpn >> shift != req.vpn[VPN_W-1:0] >> shift) begin
          fail($sformatf("leaf for vpn %h names vpn %h", req.vpn, fill.entry.vpn));
        end
      end
      RES_FAULT: begin
        if (!is_fault(req.vpn)) begin
          fail($sformatf("fault for mapped page %h", req.vpn));
        end else if (fill.fault.dep != (region_of(req.vpn) == REG_FAULT_AD)) begin
          fail("fault dependence flag");
        end else if (fill.fault.dep && (fill.fault.access != req.access
                                        || fill.fault.priv_u != req.priv_u
                                        || fill.fault.hlvx != req.hlvx)) begin
          fail($sformatf("access-dependent fault given to another access on %h", req.vpn));
        end
      end
      RES_RETRY: retries++;
      default:   fail("unknown result");
    endcase
    open_id[port][id]      = 1'b0;
    in_use[port][id]       = 1'b0;
    answered[port][id]     = 1'b1;
    answer[port][id]       = fill;
    answer_cycle[port][id] = cycle;
  endfunction

  // ===========================================================================
  // Walker model
  // ===========================================================================
  walk_t       walk_q           [$];
  bit          walker_auto;
  int          walker_min_delay;
  int          walker_max_delay;
  int          walker_retry_pct;
  int          walker_ready_pct;
  int          release_index;
  bit          rsp_driving;
  longint      rsp_taken_cycle;
  longint      rsp_prev_cycle;
  int unsigned rsp_count;
  int unsigned rsp_credits;
  bit          rsp_credit_q;
  int unsigned credits_back;
  longint      credit_cycle;
  int unsigned walks;
  walk_t       last_walk;

  function automatic pt_fill_t walk_answer(input walk_t walk, input bit allow_retry);
    pt_fill_t rsp;
    rsp    = '0;
    rsp.id = FILL_ID_W'(walk.id);
    if (walk.old_epoch) begin
      rsp.result = RES_RETRY;
    end else if (allow_retry && $urandom_range(99) < walker_retry_pct) begin
      rsp.result = RES_RETRY;
    end else if (is_fault(walk.vpn)) begin
      rsp.result       = RES_FAULT;
      rsp.fault.kind   = FLT_PAGE;
      rsp.fault.dep    = region_of(walk.vpn) == REG_FAULT_AD;
      rsp.fault.access = walk.access;
      rsp.fault.priv_u = walk.priv_u;
      rsp.fault.hlvx   = walk.hlvx;
    end else begin
      if (walk.access == ACC_STORE) begin
        dirty[base_of(walk.vpn)] = 1'b1;
      end
      rsp.result = RES_LEAF;
      rsp.entry  = model_leaf(walk.vpn, walk.ctx);
    end
    return rsp;
  endfunction

  // ===========================================================================
  // Epoch count and the epoch of each walk request
  // ===========================================================================
  // A request is formed in the cycle before it shows and keeps the count of
  // that cycle while it waits.
  int unsigned                epoch_count;
  int unsigned                epoch_count_before;
  bit                         walk_seen_q;
  logic        [EPOCH_W-1:0] walk_epoch_q;

  function automatic void check_epoch();
    bit fresh;
    if (!rst_n) begin
      return;
    end
    if (epoch != EPOCH_W'(epoch_count)) begin
      fail($sformatf("epoch count %0d, %0d bumps", epoch, epoch_count));
    end
    fresh = walk_valid && !walk_seen_q;
    if (fresh && walk_req.epoch != EPOCH_W'(epoch_count_before)) begin
      fail($sformatf("walk formed at epoch %0d carries %0d", epoch_count_before, walk_req.epoch));
    end
    if (walk_valid && !fresh && walk_req.epoch != walk_epoch_q) begin
      fail("waiting walk request changed its epoch");
    end
    walk_epoch_q       = walk_req.epoch;
    walk_seen_q        = walk_valid && !walk_ready;
    epoch_count_before = epoch_count;
    if (epoch_bump) begin
      epoch_count++;
    end
  endfunction

  // ===========================================================================
  // Sampling at the clock bound
  // ===========================================================================
  logic        [AGENT_FIFO-1:0] done_seen;
  longint                       done_cycle         [AGENT_FIFO];
  int unsigned                  err_count;
  pt_err_t                      last_err;
  pt_err_t                      err_log            [$];
  bit                           purge_taken;
  longint                       purge_accept_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && (imiss_ready || dmiss_ready || walk_rsp_credit || purge_ready)) begin
      fail("a port is ready or returns a credit in reset");
    end
    check_epoch();
    if (rst_n) begin
      if (drive_valid[0] && imiss_ready) begin
        taken[0] = 1'b1;
      end
      if (drive_valid[1] && dmiss_ready) begin
        taken[1] = 1'b1;
      end
      for (int unsigned port = 0; port < 2; port++) begin
        if (taken[port] && drive_valid[port]) begin
          int unsigned id;
          id = drive_req[port].id;
          if (open_id[port][id]) begin
            fail($sformatf("port %0d id %0d sent twice", port, id));
          end
          if (debug) begin
            $display("[%0d] miss port %0d id %0d vpn %h", cycle, port, id, drive_req[port].vpn);
          end
          open_id[port][id]      = 1'b1;
          open_req[port][id]     = drive_req[port];
          accept_cycle[port][id] = cycle;
          answered[port][id]     = 1'b0;
          drive_valid[port]      = 1'b0;
        end
      end
      if (debug && ifill_valid) begin
        $display("[%0d] answer port 0 id %0d result %0d", cycle, ifill.id, ifill.result);
      end
      if (debug && dfill_valid) begin
        $display("[%0d] answer port 1 id %0d result %0d", cycle, dfill.id, dfill.result);
      end
      if (ifill_valid) begin
        check_answer(0, ifill);
      end
      if (dfill_valid) begin
        check_answer(1, dfill);
      end
      if (walk_valid && walk_ready) begin
        walk_t walk;
        walk.id     = int'(walk_req.id);
        walk.vpn    = walk_req.vpn;
        walk.access = walk_req.access;
        walk.priv_u = walk_req.priv_u;
        walk.hlvx   = walk_req.hlvx;
        walk.ctx    = walk_req.ctx;
        walk.old_epoch = walk_req.epoch != EPOCH_W'(epoch_count);
        walk.due    = cycle + longint'($urandom_range(walker_max_delay, walker_min_delay));
        walk_q.push_back(walk);
        last_walk = walk;
        walks++;
        if (debug) begin
          $display("[%0d] walk id %0d vpn %h", cycle, walk.id, walk.vpn);
        end
      end
      if (walk_rsp_valid) begin
        if (debug) begin
          $display("[%0d] walk answer id %0d result %0d", cycle, walk_rsp.id, walk_rsp.result);
        end
        rsp_prev_cycle  = rsp_taken_cycle;
        rsp_taken_cycle = cycle;
        rsp_count++;
      end
      // The top registers the credit once on its way to the walker
      if (rsp_credit_q) begin
        rsp_credits++;
      end
      rsp_credit_q = walk_rsp_credit;
      if (walk_rsp_credit) begin
        credits_back++;
        credit_cycle = cycle;
        if (debug) begin
          $display("[%0d] walk answer credit", cycle);
        end
      end
      if (purge_valid && purge_ready) begin
        purge_taken        = 1'b1;
        purge_accept_cycle = cycle;
      end
      for (int unsigned tag = 0; tag < AGENT_FIFO; tag++) begin
        if (purge_done[tag]) begin
          done_seen[tag]  = 1'b1;
          done_cycle[tag] = cycle;
        end
      end
      if (err_valid) begin
        err_count++;
        last_err = err;
        err_log.push_back(err);
      end
    end
  end

  // ===========================================================================
  // Hart registers
  // ===========================================================================
  // They follow the context of the last miss driven, as a hart's registers
  // would for a hart that switches context with every request, unless a test
  // sets them. The top registers them once.
  bit           live_forced;
  pt_hart_ctx_t live_force;
  pt_hart_ctx_t live_next;
  bit           change_on_answer;

  function automatic logic [3:0] satp_field(input pt_mode_e mode);
    unique case (mode)
      MODE_SV39: return SATP_SV39;
      MODE_SV48: return SATP_SV48;
      MODE_SV57: return SATP_SV57;
      default:   return 4'd0;
    endcase
  endfunction

  function automatic pt_hart_ctx_t csr_of(input pt_wctx_t c, input pt_hart_ctx_t base);
    pt_hart_ctx_t csr;
    csr = base;
    if (c.virt) begin
      csr.vsatp = {satp_field(c.s_mode), c.asid, c.s_root};
      csr.hgatp = {satp_field(c.g_mode), 2'b00, 14'(c.vmid), c.g_root};
    end else begin
      csr.satp = {satp_field(c.s_mode), c.asid, c.s_root};
    end
    return csr;
  endfunction

  always @(posedge clk) begin
    live_csr <= live_forced ? live_force : live_next;
  end

  // ===========================================================================
  // Driving at the falling bound
  // ===========================================================================
  always @(negedge clk) begin
    for (int unsigned port = 0; port < 2; port++) begin
      if (!drive_valid[port] && send_q[port].size() != 0) begin
        drive_req[port]   = send_q[port].pop_front();
        drive_valid[port] = 1'b1;
        taken[port]       = 1'b0;
        live_next         = csr_of(drive_req[port].ctx, live_next);
      end
    end
    imiss_valid = drive_valid[0];
    imiss       = drive_valid[0] ? to_miss(drive_req[0]) : '0;
    dmiss_valid = drive_valid[1];
    dmiss       = drive_valid[1] ? to_miss(drive_req[1]) : '0;

    // A result is sent for one cycle, only with a credit
    rsp_driving    = 1'b0;
    walk_rsp_valid = 1'b0;
    if (rsp_credits != 0 && walk_q.size() != 0) begin
      int pick;
      pick = -1;
      if (walker_auto) begin
        for (int i = 0; i < walk_q.size(); i++) begin
          if (pick < 0 && walk_q[i].due <= cycle) begin
            pick = i;
          end
        end
      end else if (release_index >= 0 && release_index < walk_q.size()) begin
        pick          = release_index;
        release_index = -1;
      end
      if (pick >= 0) begin
        walk_rsp = walk_answer(walk_q[pick], walker_auto);
        walk_q.delete(pick);
        walk_rsp_valid = 1'b1;
        rsp_driving    = 1'b1;
        rsp_credits--;
        if (change_on_answer) begin
          live_forced      = 1'b1;
          change_on_answer = 1'b0;
        end
      end
    end
    walk_ready = $urandom_range(99) < walker_ready_pct;
  end

  // ===========================================================================
  // Test helpers
  // ===========================================================================
  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  function automatic req_t make_req(input int unsigned port, input int unsigned id, input vpn_t vpn,
                                    input pt_access_e access, input logic must_walk,
                                    input pt_wctx_t ctx);
    req_t req;
    req.port      = port;
    req.id        = id;
    req.vpn       = vpn;
    req.access    = access;
    req.priv_u    = 1'b0;
    req.hlvx      = 1'b0;
    req.must_walk = must_walk;
    req.ctx       = ctx;
    return req;
  endfunction

  task automatic send(input req_t req);
    answered[req.port][req.id] = 1'b0;
    in_use[req.port][req.id]   = 1'b1;
    send_q[req.port].push_back(req);
  endtask

  task automatic wait_answer(input int unsigned port, input int unsigned id);
    int unsigned waited;
    waited = 0;
    while (!answered[port][id] && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    if (!answered[port][id]) begin
      fail($sformatf("no answer on port %0d id %0d", port, id));
    end
  endtask

  // One miss and its answer; returns the result and the cycles from acceptance
  task automatic lookup(input int unsigned port, input int unsigned id, input vpn_t vpn,
                        input pt_access_e access, input logic must_walk, input pt_wctx_t ctx,
                        output pt_result_e result, output int latency);
    send(make_req(port, id, vpn, access, must_walk, ctx));
    wait_answer(port, id);
    result  = answer[port][id].result;
    latency = int'(answer_cycle[port][id] - accept_cycle[port][id]);
  endtask

  // Expects a hit (answer at the hit latency, no walk) or a miss (one walk)
  task automatic expect_lookup(input vpn_t vpn, input pt_wctx_t ctx, input bit hit,
                               input string what);
    pt_result_e  result;
    int          latency;
    int unsigned walks_before;
    walks_before = walks;
    lookup(1, 0, vpn, ACC_LOAD, 1'b0, ctx, result, latency);
    if (hit && (latency != HIT_CYCLES || walks != walks_before || result != RES_LEAF)) begin
      fail($sformatf("%s: no hit (%0d cycles)", what, latency));
    end
    if (!hit && walks == walks_before) begin
      fail($sformatf("%s: expected a walk", what));
    end
  endtask

  task automatic fill_page(input vpn_t vpn, input pt_wctx_t ctx);
    pt_result_e result;
    int         latency;
    lookup(1, 0, vpn, ACC_LOAD, 1'b0, ctx, result, latency);
    if (result != RES_LEAF) begin
      fail($sformatf("fill of %h answered %0d", vpn, result));
    end
  endtask

  task automatic wait_walks(input int unsigned count);
    int unsigned waited;
    waited = 0;
    while (walk_q.size() < count && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    if (walk_q.size() < count) begin
      fail($sformatf("%0d walks pending, expected %0d", walk_q.size(), count));
    end
  endtask

  // Releases one held walk; returns the cycle its answer entered the slice
  task automatic bump();
    epoch_bump = 1'b1;
    tick();
    epoch_bump = 1'b0;
  endtask

  task automatic release_walk(input int index, output longint taken_cycle);
    int unsigned waited;
    int unsigned count_before;
    while (rsp_driving) begin
      tick();
    end
    count_before  = rsp_count;
    release_index = index;
    tick();
    waited = 0;
    while (rsp_count == count_before && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    taken_cycle = rsp_taken_cycle;
  endtask

  task automatic do_purge(input pt_action_t action, input int unsigned tag, output int latency);
    int unsigned waited;
    done_seen[tag] = 1'b0;
    purge_taken    = 1'b0;
    purge.tag      = PTAG_W'(tag);
    purge.action   = action;
    purge_valid    = 1'b1;
    tick();
    while (!purge_taken) begin
      tick();
    end
    purge_valid = 1'b0;
    waited      = 0;
    while (!done_seen[tag] && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    if (!done_seen[tag]) begin
      fail($sformatf("purge tag %0d never done", tag));
    end
    latency = int'(done_cycle[tag] - purge_accept_cycle);
  endtask

  function automatic pt_action_t make_action(
      input pt_sd_kind_e kind, input vpn_t vpn, input int unsigned pages, input logic scope_vs,
      input logic use_asid, input int unsigned asid, input int unsigned vmid, input logic every);
    pt_action_t action;
    action          = '0;
    action.kind     = kind;
    action.vpn      = vpn;
    action.pages    = 10'(pages);
    action.scope_vs = scope_vs;
    action.use_asid = use_asid;
    action.asid     = ASID_W'(asid);
    action.vmid     = VMID_W'(vmid);
    action.every    = every;
    return action;
  endfunction

  task automatic pulse_flush();
    flush = 1'b1;
    tick();
    flush = 1'b0;
  endtask

  task automatic settle();
    int unsigned waited;
    waited = 0;
    while ((busy || walk_q.size() != 0 || rsp_driving) && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    if (busy) begin
      fail("slice still busy");
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    walk_q.delete();
    for (int unsigned port = 0; port < 2; port++) begin
      send_q[port].delete();
      drive_valid[port] = 1'b0;
      for (int unsigned id = 0; id < L1_MISSES; id++) begin
        open_id[port][id]  = 1'b0;
        in_use[port][id]   = 1'b0;
        answered[port][id] = 1'b0;
      end
    end
    rsp_driving    = 1'b0;
    walk_rsp_valid = 1'b0;
    rsp_credits    = WALK_RSP_BUF;
    rsp_credit_q   = 1'b0;
    epoch_count    = 0;
    walk_seen_q    = 1'b0;
    imiss_valid    = 1'b0;
    dmiss_valid    = 1'b0;
    tick(3);
  endtask

  // Flips the parity bit of every superpage way of one set in the RAM models
  task automatic corrupt_sp_set(input int unsigned set);
    dut.u_array.g_sp_ram[0].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_sp_ram[1].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_sp_ram[2].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_sp_ram[3].u_ram.storage_q[set][0] ^= 1'b1;
  endtask

  // Flips the parity bit of the 2 MiB ways of one set. Way 3 is left alone
  // because its set index comes from VA[35:30].
  task automatic corrupt_2m_set(input int unsigned set);
    dut.u_array.g_sp_ram[0].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_sp_ram[1].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_sp_ram[2].u_ram.storage_q[set][0] ^= 1'b1;
  endtask

  // Flips the parity bit of every 4 KiB way of one set in the RAM models
  task automatic corrupt_set(input int unsigned set);
    dut.u_array.g_small_ram[0].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_small_ram[1].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_small_ram[2].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_small_ram[3].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_small_ram[4].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_small_ram[5].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_small_ram[6].u_ram.storage_q[set][0] ^= 1'b1;
    dut.u_array.g_small_ram[7].u_ram.storage_q[set][0] ^= 1'b1;
  endtask

  pt_wctx_t ctx_a;
  pt_wctx_t ctx_b;
  pt_wctx_t ctx_c;
  pt_wctx_t ctx_v;
  pt_wctx_t ctx_w;
  pt_wctx_t ctx_vb;

  // ===========================================================================
  // Hit latency and rate
  // ===========================================================================
  task automatic test_hit_latency();
    vpn_t        vpn;
    int unsigned walks_before;
    longint      first;
    longint      last;
    begin_test("hit_latency");
    vpn = page(REG_4K, 'h1_2345);
    fill_page(vpn, ctx_a);
    walks_before = walks;
    for (int unsigned id = 0; id < L1_MISSES; id++) begin
      send(make_req(1, id, vpn, ACC_LOAD, 1'b0, ctx_a));
      send(make_req(0, id, vpn, ACC_FETCH, 1'b0, ctx_a));
    end
    for (int unsigned id = 0; id < L1_MISSES; id++) begin
      wait_answer(0, id);
      wait_answer(1, id);
    end
    first = accept_cycle[0][0];
    last  = accept_cycle[0][0];
    for (int unsigned port = 0; port < 2; port++) begin
      for (int unsigned id = 0; id < L1_MISSES; id++) begin
        if (answer_cycle[port][id] - accept_cycle[port][id] != longint'(HIT_CYCLES)) begin
          fail($sformatf("port %0d id %0d answered late", port, id));
        end
        first = accept_cycle[port][id] < first ? accept_cycle[port][id] : first;
        last  = accept_cycle[port][id] > last ? accept_cycle[port][id] : last;
      end
    end
    if (last - first != 2 * L1_MISSES - 1) begin
      fail($sformatf("8 lookups took %0d cycles", last - first + 1));
    end
    if (walks != walks_before) begin
      fail("hits walked");
    end
    end_test();
  endtask

  // ===========================================================================
  // Page sizes, including a 512 GiB leaf kept as 1 GiB pieces
  // ===========================================================================
  task automatic test_page_sizes();
    begin_test("page_sizes");
    expect_lookup(page(REG_4K, 'h2_0101), ctx_a, 1'b0, "4K fill");
    expect_lookup(page(REG_4K, 'h2_0101), ctx_a, 1'b1, "4K hit");
    expect_lookup(page(REG_2M, 'h4_0203), ctx_a, 1'b0, "2M fill");
    expect_lookup(page(REG_2M, 'h4_03ff), ctx_a, 1'b1, "2M hit elsewhere in page");
    expect_lookup(page(REG_1G, 'h8_0305), ctx_a, 1'b0, "1G fill");
    expect_lookup(page(REG_1G, 'hb_ffff), ctx_a, 1'b1, "1G hit elsewhere in page");
    expect_lookup(page(REG_512G, 'h12_3456), ctx_a, 1'b0, "512G fill");
    expect_lookup(page(REG_512G, 'h13_0000), ctx_a, 1'b1, "512G hit in the same piece");
    expect_lookup(page(REG_512G, 'h52_3456), ctx_a, 1'b0, "512G other piece walks");
    expect_lookup(page(REG_512G, 'h52_0000), ctx_a, 1'b1, "512G other piece hit");
    expect_lookup(page(REG_4K, 'h2_0101), ctx_b, 1'b0, "other ASID walks");
    expect_lookup(page(REG_GLOBAL, 'h77), ctx_a, 1'b0, "global fill");
    expect_lookup(page(REG_GLOBAL, 'h77), ctx_b, 1'b1, "global hit from another ASID");
    if (HYP) begin
      expect_lookup(page(REG_4K, 'h2_0101), ctx_v, 1'b0, "guest entry walks");
      expect_lookup(page(REG_4K, 'h2_0101), ctx_v, 1'b1, "guest entry hit");
    end
    end_test();
  endtask

  // ===========================================================================
  // Merging and must-walk
  // ===========================================================================
  task automatic test_merge();
    vpn_t        vpn;
    int unsigned walks_before;
    longint      taken_cycle;
    begin_test("merge");
    vpn          = page(REG_4K, 'h3_0777);
    walks_before = walks;
    walker_auto  = 1'b0;
    send(make_req(0, 0, vpn, ACC_FETCH, 1'b0, ctx_a));
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    send(make_req(1, 1, vpn, ACC_STORE, 1'b0, ctx_a));
    send(make_req(1, 2, vpn, ACC_LOAD, 1'b0, ctx_b));
    wait_walks(2);
    tick(10);
    if (walks - walks_before != 2) begin
      fail($sformatf("%0d walks for two contexts", walks - walks_before));
    end
    release_walk(0, taken_cycle);
    release_walk(0, taken_cycle);
    walker_auto = 1'b1;
    wait_answer(0, 0);
    wait_answer(1, 0);
    wait_answer(1, 1);
    wait_answer(1, 2);
    if (answer[0][0].result != RES_LEAF || answer[1][0].result != RES_LEAF
          || answer[1][1].result != RES_LEAF || answer[1][2].result != RES_LEAF) begin
      fail("merged waiters not all given the leaf");
    end
    end_test();
  endtask

  task automatic test_must_walk();
    vpn_t        vpn;
    int unsigned walks_before;
    pt_result_e  result;
    int          latency;
    longint      taken_cycle;
    begin_test("must_walk");
    vpn = page(REG_4K, 'h3_1234);
    fill_page(vpn, ctx_a);
    walks_before = walks;
    lookup(1, 0, vpn, ACC_LOAD, 1'b1, ctx_a, result, latency);
    if (walks != walks_before + 1 || result != RES_LEAF) begin
      fail("must-walk miss answered from the array");
    end
    walks_before = walks;
    walker_auto  = 1'b0;
    send(make_req(1, 0, vpn, ACC_STORE, 1'b1, ctx_a));
    send(make_req(1, 1, vpn, ACC_STORE, 1'b1, ctx_a));
    send(make_req(1, 2, vpn, ACC_LOAD, 1'b1, ctx_a));
    send(make_req(0, 0, vpn, ACC_FETCH, 1'b0, ctx_a));
    wait_walks(2);
    tick(10);
    if (walks - walks_before != 2) begin
      fail($sformatf("must-walk merge: %0d walks, expected 2", walks - walks_before));
    end
    wait_answer(0, 0);
    if (answer_cycle[0][0] - accept_cycle[0][0] != longint'(HIT_CYCLES)) begin
      fail("plain miss beside must-walk misses was not a hit");
    end
    release_walk(0, taken_cycle);
    release_walk(0, taken_cycle);
    walker_auto = 1'b1;
    for (int unsigned id = 0; id < 3; id++) begin
      wait_answer(1, id);
    end
    end_test();
  endtask

  // ===========================================================================
  // Every MSHR busy
  // ===========================================================================
  task automatic test_full_mshrs();
    longint taken_cycle;
    begin_test("full_mshrs");
    walker_auto = 1'b0;
    for (int unsigned id = 0; id < L1_MISSES; id++) begin
      send(make_req(0, id, page(REG_4K, 'h4_1000 + longint'(id)), ACC_FETCH, 1'b0, ctx_a));
      send(make_req(1, id, page(REG_4K, 'h4_2000 + longint'(id)), ACC_LOAD, 1'b0, ctx_a));
    end
    wait_walks(L2_MSHRS);
    tick(20);
    if (walk_q.size() != L2_MSHRS) begin
      fail($sformatf("%0d walks with 8 misses", walk_q.size()));
    end
    while (walk_q.size() != 0) begin
      release_walk($urandom_range(walk_q.size() - 1), taken_cycle);
    end
    walker_auto = 1'b1;
    for (int unsigned id = 0; id < L1_MISSES; id++) begin
      wait_answer(0, id);
      wait_answer(1, id);
    end
    settle();
    end_test();
  endtask

  // ===========================================================================
  // A lookup right behind a fill of the same set
  // ===========================================================================
  task automatic test_fill_then_lookup();
    vpn_t        neighbour;
    int unsigned walks_before;
    begin_test("fill_then_lookup");
    neighbour = page(REG_4K, 'h4_f0_42);
    fill_page(neighbour, ctx_a);
    for (longint delay = -1; delay <= 5; delay++) begin
      vpn_t vpn;
      vpn         = page(REG_4K, 'h5_00_42 + 'h100 * (delay + 2));
      walker_auto = 1'b0;
      send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
      wait_walks(1);
      walks_before = walks;
      if (delay < 0) begin
        send(make_req(0, 0, vpn, ACC_FETCH, 1'b0, ctx_a));
        tick();
        release_index = 0;
      end else begin
        release_index = 0;
        tick(int'(delay));
        send(make_req(0, 0, vpn, ACC_FETCH, 1'b0, ctx_a));
      end
      send(make_req(1, 1, neighbour, ACC_LOAD, 1'b0, ctx_a));
      wait_answer(1, 0);
      wait_answer(0, 0);
      wait_answer(1, 1);
      walker_auto = 1'b1;
      if (walks != walks_before) begin
        fail($sformatf("lookup %0d cycles behind the fill walked again", delay));
      end
      if (answer[0][0].result != RES_LEAF || answer[1][1].result != RES_LEAF) begin
        fail($sformatf("lookup %0d cycles behind the fill not given the leaf", delay));
      end
      if (answer_cycle[1][1] - accept_cycle[1][1] != longint'(HIT_CYCLES)) begin
        fail("neighbour in the filled set missed");
      end
    end
    end_test();
  endtask

  // ===========================================================================
  // Two walk results for one set in back-to-back cycles
  // ===========================================================================
  // The second fill must choose its way after the first has written, so both
  // pages stay in the set.
  task automatic test_fill_pair();
    vpn_t first;
    vpn_t second;
    begin_test("fill_pair");
    pulse_flush();
    settle();
    for (int unsigned round = 0; round < 2; round++) begin
      first       = page(REG_4K, 'h9_0037 + 'h200 * round);
      second      = first + 'h100;
      walker_auto = 1'b0;
      send(make_req(1, 0, first, ACC_LOAD, 1'b0, ctx_a));
      send(make_req(1, 1, second, ACC_LOAD, 1'b0, ctx_a));
      wait_walks(2);
      foreach (walk_q[i]) begin
        walk_q[i].due = 0;
      end
      walker_auto = 1'b1;
      wait_answer(1, 0);
      wait_answer(1, 1);
      if (answer[1][0].result != RES_LEAF || answer[1][1].result != RES_LEAF) begin
        fail("a fill of the pair not answered with its leaf");
      end
      if (rsp_taken_cycle != rsp_prev_cycle + 1) begin
        fail($sformatf("walk results %0d cycles apart", rsp_taken_cycle - rsp_prev_cycle));
      end
      expect_lookup(first, ctx_a, 1'b1, "first page of a back-to-back pair");
      expect_lookup(second, ctx_a, 1'b1, "second page of a back-to-back pair");
    end
    end_test();
  endtask

  // ===========================================================================
  // A fill beside a lookup of the same page in the other context
  // ===========================================================================
  // A host fill and a guest lookup of the same VA, or the reverse, reach S3
  // in adjacent cycles or together. Both contexts stay live, so both entries
  // are written. The lookup must walk rather than hit the filled entry, and
  // each context then hits its own.
  task automatic test_fill_beside_other_context();
    int unsigned walks_before;
    begin_test("fill_beside_other_context");
    for (int unsigned guest_fill = 0; guest_fill < 2; guest_fill++) begin
      pt_wctx_t fill_ctx;
      pt_wctx_t other_ctx;
      fill_ctx  = guest_fill != 0 ? ctx_v : ctx_a;
      other_ctx = guest_fill != 0 ? ctx_a : ctx_v;
      for (longint delay = -1; delay <= 3; delay++) begin
        vpn_t vpn;
        vpn         = page(REG_4K, 'h6_00_17 + 'h10 * guest_fill + 'h100 * (delay + 2));
        walker_auto = 1'b0;
        send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, fill_ctx));
        wait_walks(1);
        walks_before = walks;
        if (delay < 0) begin
          send(make_req(0, 0, vpn, ACC_LOAD, 1'b0, other_ctx));
          tick();
          release_index = 0;
        end else begin
          release_index = 0;
          tick(int'(delay));
          send(make_req(0, 0, vpn, ACC_LOAD, 1'b0, other_ctx));
        end
        wait_answer(1, 0);
        walker_auto = 1'b1;
        wait_answer(0, 0);
        if (walks == walks_before) begin
          fail($sformatf("lookup %0d cycles behind a fill of the other context did not walk",
                         delay));
        end
        if (answer[0][0].result != RES_LEAF || answer[1][0].result != RES_LEAF) begin
          fail($sformatf("fill or lookup %0d cycles behind it not given the leaf", delay));
        end
        expect_lookup(vpn, fill_ctx, 1'b1, "filled page beside the other context");
        expect_lookup(vpn, other_ctx, 1'b1, "page of the other context beside a fill");
      end
    end
    end_test();
  endtask

  // ===========================================================================
  // Replacement order against a reference PLRU
  // ===========================================================================
  // One 4 KiB set and one 2 MiB set take random hits and fills from a pool of
  // pages larger than the set. The bench keeps each set's ways and tree, so
  // every lookup is known to hit or to walk. The trees start unknown, as a
  // flush leaves them, and are fixed by the fills into the empty ways.
  typedef struct {
    int unsigned ways;
    vpn_t        held [L2_WAYS];
    bit          valid[L2_WAYS];
    bit          node [L2_WAYS];
  } ref_set_t;

  // Node bit set: the victim lies to the right. Three ways use nodes 0 and 1,
  // with way 2 alone to the right of node 0.
  function automatic int unsigned ref_victim(input ref_set_t set);
    int unsigned node;
    int unsigned way;
    for (way = 0; way < set.ways; way++) begin
      if (!set.valid[way]) begin
        return way;
      end
    end
    if (set.ways == 3) begin
      return set.node[0] ? 2 : int'(set.node[1]);
    end
    node = 0;
    way  = 0;
    for (int unsigned level = 0; level < $clog2(L2_WAYS); level++) begin
      way  = 2 * way + int'(set.node[node]);
      node = 2 * node + 1 + int'(set.node[node]);
    end
    return way;
  endfunction

  function automatic void ref_touch(inout ref_set_t set, input int unsigned way);
    int unsigned node;
    if (set.ways == 3) begin
      set.node[0] = way != 2;
      if (way != 2) begin
        set.node[1] = way == 0;
      end
      return;
    end
    node = 0;
    for (int level = $clog2(L2_WAYS) - 1; level >= 0; level--) begin
      bit right;
      right          = (way >> level) & 1;
      set.node[node] = !right;
      node           = 2 * node + 1 + int'(right);
    end
  endfunction

  // One lookup of a pool page, checked against the reference and applied to it
  task automatic ref_lookup(inout ref_set_t set, input vpn_t vpn, input string what);
    int          found;
    int unsigned victim;
    found = -1;
    for (int unsigned way = 0; way < set.ways; way++) begin
      if (set.valid[way] && set.held[way] == vpn) begin
        found = way;
      end
    end
    if (found >= 0) begin
      expect_lookup(vpn, ctx_a, 1'b1, $sformatf("%s page %h in way %0d", what, vpn, found));
      ref_touch(set, found);
    end else begin
      expect_lookup(vpn, ctx_a, 1'b0, $sformatf("%s page %h evicted", what, vpn));
      victim            = ref_victim(set);
      set.held[victim]  = vpn;
      set.valid[victim] = 1'b1;
      ref_touch(set, victim);
    end
  endtask

  task automatic test_replacement(input int unsigned steps);
    ref_set_t    small_set;
    ref_set_t    mid_set;
    vpn_t        small_pool[12];
    vpn_t        mid_pool  [6];
    int unsigned walks_before;
    begin_test("replacement");
    pulse_flush();
    small_set      = '{default: 0};
    mid_set        = '{default: 0};
    small_set.ways = L2_WAYS;
    mid_set.ways   = L2_SP_WAYS - 1;
    walks_before   = walks;
    foreach (small_pool[i]) begin
      small_pool[i] = page(REG_4K, 'hb_0000 + 'h100 * i + 'h6d);
    end
    foreach (mid_pool[i]) begin
      mid_pool[i] = page(REG_2M, longint'('h40 * (i + 1) + 'h2b) << 9);
    end

    // Fills into the empty ways fix both trees
    for (int unsigned i = 0; i < small_set.ways; i++) begin
      ref_lookup(small_set, small_pool[i], "4K");
    end
    for (int unsigned i = 0; i < mid_set.ways; i++) begin
      ref_lookup(mid_set, mid_pool[i], "2M");
    end

    repeat (steps) begin
      if ($urandom_range(1) == 0) begin
        ref_lookup(small_set, small_pool[$urandom_range(11)], "4K");
      end else begin
        ref_lookup(mid_set, mid_pool[$urandom_range(5)], "2M");
      end
    end
    $display("replacement: %0d lookups, %0d walked", steps + small_set.ways + mid_set.ways,
             walks - walks_before);
    end_test();
  endtask

  // ===========================================================================
  // Fill behind a hit to the same full set
  // ===========================================================================
  // The touch of a hit reaches its tree in the cycle after S4, so a fill whose
  // S3 is that cycle, or S4 itself, takes the victim of the tree before the
  // touch. The hit is on the way that tree would replace, so a fill that saw
  // the touch would pick another way. The 4 KiB, 2 MiB and 1 GiB pages of the
  // case all index the same 4 KiB set and the same 2 MiB set, so a touch sent
  // to the wrong tree shows in the other one.
  localparam int unsigned RACE_SET     = 'h35;
  localparam int unsigned RACE_MID_SET = 'h1a;

  longint      race_hit_cycle;
  longint      race_fill_cycle;
  int unsigned race_fill_way;

  always @(posedge clk) begin
    if (rst_n && dut.s4_answer_hit) begin
      race_hit_cycle = cycle;
    end
    if (rst_n && dut.s3_writes_q) begin
      race_fill_cycle = cycle;
      race_fill_way   = int'(dut.s3_victim);
    end
  end

  // Both trees against the reference. The 2 MiB tree holds the way-2 node in
  // bit 1.
  function automatic void check_trees(input ref_set_t small_set, input ref_set_t mid_set,
                                      input string what);
    logic [pt_l2tlb_pkg::PLRU_W-1:0] small_tree;
    logic [                     1:0] mid_tree;
    small_tree = dut.u_array.plru_q[RACE_SET];
    mid_tree   = dut.u_array.mid_plru_q[RACE_MID_SET];
    for (int unsigned node = 0; node < pt_l2tlb_pkg::PLRU_W; node++) begin
      if (small_tree[node] != small_set.node[node]) begin
        fail($sformatf("%s: 4 KiB tree %b, node %0d differs from the reference", what, small_tree,
                       node));
      end
    end
    if (mid_tree[1] != mid_set.node[0] || mid_tree[0] != mid_set.node[1]) begin
      fail($sformatf("%s: 2 MiB tree %b, the reference has %b%b", what, mid_tree, mid_set.node[0],
                     mid_set.node[1]));
    end
  endfunction

  // A held walk for a pool page that the set lacks is released delay cycles
  // after the hit is sent. Returns the cycles from the hit's S4 to the fill's
  // S3.
  task automatic touch_race(inout ref_set_t set, input vpn_t pool[], input int unsigned first_way,
                            input int unsigned delay, input string what, output int gap);
    int unsigned hit_way;
    int unsigned victim;
    int unsigned walks_before;
    int unsigned start;
    int          latency;
    vpn_t        fresh;
    bit          held;
    ref_set_t    touched;

    hit_way = ref_victim(set);
    start   = $urandom_range(pool.size() - 1);
    fresh   = '0;
    for (int unsigned n = 0; n < pool.size(); n++) begin
      vpn_t candidate;
      candidate = pool[(start+n)%pool.size()];
      held      = 1'b0;
      for (int unsigned way = 0; way < set.ways; way++) begin
        held |= set.valid[way] && set.held[way] == candidate;
      end
      if (!held && fresh == '0) begin
        fresh = candidate;
      end
    end

    settle();
    walker_auto = 1'b0;
    send(make_req(0, 0, fresh, ACC_LOAD, 1'b0, ctx_a));
    wait_walks(1);
    race_hit_cycle  = -1;
    race_fill_cycle = -1;
    walks_before    = walks;
    send(make_req(1, 0, set.held[hit_way], ACC_LOAD, 1'b0, ctx_a));
    tick(int'(delay));
    release_index = 0;
    wait_answer(1, 0);
    wait_answer(0, 0);
    walker_auto = 1'b1;
    tick(2);

    latency = int'(answer_cycle[1][0] - accept_cycle[1][0]);
    if (latency != HIT_CYCLES || walks != walks_before || answer[1][0].result != RES_LEAF) begin
      fail($sformatf("%s: page %h in way %0d did not hit (%0d cycles)", what, set.held[hit_way],
                     hit_way, latency));
    end
    if (answer[0][0].result != RES_LEAF) begin
      fail($sformatf("%s: fill of %h answered %0d", what, fresh, answer[0][0].result));
    end
    gap = int'(race_fill_cycle - race_hit_cycle);
    if (race_hit_cycle < 0 || race_fill_cycle < 0 || gap < 0) begin
      fail($sformatf("%s: hit in S4 at %0d, fill in S3 at %0d", what, race_hit_cycle,
                     race_fill_cycle));
      gap = -1;
    end

    touched = set;
    ref_touch(touched, hit_way);
    victim = gap >= 0 && gap <= 1 ? hit_way : ref_victim(touched);
    if (race_fill_way != first_way + victim) begin
      fail($sformatf("%s: fill %0d cycles after the hit's S4 took way %0d, want way %0d", what, gap,
                     race_fill_way, first_way + victim));
    end
    set               = touched;
    set.held[victim]  = fresh;
    set.valid[victim] = 1'b1;
    ref_touch(set, victim);
  endtask

  task automatic test_touch_before_fill();
    ref_set_t small_set;
    ref_set_t mid_set;
    vpn_t     small_pool[12];
    vpn_t     mid_pool  [6];
    vpn_t     big_page;
    int       gap;
    int       gap_count [4];
    begin_test("touch_before_fill");
    pulse_flush();
    settle();
    small_set      = '{default: 0};
    mid_set        = '{default: 0};
    small_set.ways = L2_WAYS;
    mid_set.ways   = L2_SP_WAYS - 1;
    gap_count      = '{default: 0};
    foreach (small_pool[i]) begin
      small_pool[i] = page(REG_4K, longint'(i + 1) << 15 | RACE_MID_SET << 9 | RACE_SET);
    end
    foreach (mid_pool[i]) begin
      mid_pool[i] = page(REG_2M, longint'(i + 1) << 15 | RACE_MID_SET << 9 | RACE_SET);
    end
    big_page = page(REG_1G, RACE_MID_SET << 9 | RACE_SET);

    // Fills into the empty ways fix both trees, and the 1 GiB way touches neither
    for (int unsigned i = 0; i < small_set.ways; i++) begin
      ref_lookup(small_set, small_pool[i], "4K");
    end
    for (int unsigned i = 0; i < mid_set.ways; i++) begin
      ref_lookup(mid_set, mid_pool[i], "2M");
    end
    expect_lookup(big_page, ctx_a, 1'b0, "1 GiB page");
    expect_lookup(big_page, ctx_a, 1'b1, "1 GiB page");
    tick(2);
    check_trees(small_set, mid_set, "after the first fills");

    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned delay = 0; delay < 5; delay++) begin
        touch_race(small_set, small_pool, 0, delay, $sformatf("4K race, delay %0d", delay), gap);
        gap_count[gap < 0 || gap > 3 ? 3 : gap]++;
        check_trees(small_set, mid_set, $sformatf("after a 4K race %0d cycles apart", gap));
        touch_race(mid_set, mid_pool, pt_l2tlb_pkg::SP_BASE, delay,
                   $sformatf("2M race, delay %0d", delay), gap);
        gap_count[gap < 0 || gap > 3 ? 3 : gap]++;
        check_trees(small_set, mid_set, $sformatf("after a 2M race %0d cycles apart", gap));

        // Hits and misses of every size between the races
        repeat (4) begin
          ref_lookup(small_set, small_pool[$urandom_range(11)], "4K");
          ref_lookup(mid_set, mid_pool[$urandom_range(5)], "2M");
          expect_lookup(big_page, ctx_a, 1'b1, "1 GiB page");
        end
        tick(2);
        check_trees(small_set, mid_set, "after hits of every size");
      end
    end
    $display("touch_before_fill: fills 0, 1, 2 and more cycles after the hit's S4: %0d %0d %0d %0d",
             gap_count[0], gap_count[1], gap_count[2], gap_count[3]);
    for (int unsigned n = 0; n < 3; n++) begin
      if (gap_count[n] == 0) begin
        fail($sformatf("no fill reached S3 %0d cycles after a hit's S4", n));
      end
    end
    end_test();
  endtask

  // ===========================================================================
  // D-bit upgrade overwrites the entry in place
  // ===========================================================================
  task automatic test_dirty_upgrade();
    vpn_t       vpn;
    pt_result_e result;
    int         latency;
    begin_test("dirty_upgrade");
    vpn = page(REG_4K, 'h6_9abc);
    fill_page(vpn, ctx_a);
    if (answer[1][0].entry.perm.d) begin
      fail("clean page filled dirty");
    end
    lookup(1, 0, vpn, ACC_STORE, 1'b1, ctx_a, result, latency);
    if (result != RES_LEAF || !answer[1][0].entry.perm.d) begin
      fail("store walk did not return a dirty leaf");
    end
    expect_lookup(vpn, ctx_a, 1'b1, "lookup after the upgrade");
    if (!answer[1][0].entry.perm.d) begin
      fail("hit after the upgrade is clean");
    end
    tick(4);
    if (err_valid) begin
      fail("error after the upgrade");
    end
    end_test();
  endtask

  // ===========================================================================
  // Walk epoch
  // ===========================================================================
  task automatic test_stale();
    vpn_t        vpn;
    longint      taken_cycle;
    int unsigned walks_before;
    begin_test("stale_fill");

    // Fill accepted one cycle before the bump
    vpn         = page(REG_4K, 'h7_0001);
    walker_auto = 1'b0;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    wait_walks(1);
    release_walk(0, taken_cycle);
    epoch_bump = 1'b1;
    tick();
    epoch_bump = 1'b0;
    wait_answer(1, 0);
    walker_auto = 1'b1;
    if (answer[1][0].result != RES_RETRY) begin
      fail("fill in the pipeline at the bump was not dropped");
    end
    expect_lookup(vpn, ctx_a, 1'b0, "dropped fill was written");

    // Fill accepted one cycle after the bump
    vpn         = page(REG_4K, 'h7_0002);
    walker_auto = 1'b0;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    wait_walks(1);
    epoch_bump = 1'b1;
    tick();
    epoch_bump    = 1'b0;
    release_index = 0;
    wait_answer(1, 0);
    walker_auto = 1'b1;
    if (answer[1][0].result != RES_RETRY) begin
      fail("fill after the bump was not dropped");
    end
    expect_lookup(vpn, ctx_a, 1'b0, "stale fill was written");

    // Fill written before the bump is kept
    vpn         = page(REG_4K, 'h7_0003);
    walker_auto = 1'b0;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    wait_walks(1);
    release_walk(0, taken_cycle);
    tick(3);
    epoch_bump = 1'b1;
    tick();
    epoch_bump = 1'b0;
    wait_answer(1, 0);
    walker_auto = 1'b1;
    if (answer[1][0].result != RES_LEAF) begin
      fail("fill written before the bump was dropped");
    end
    expect_lookup(vpn, ctx_a, 1'b1, "fill before the bump");

    // Bump in the cycle the fill reaches S4
    vpn         = page(REG_4K, 'h7_0005);
    walker_auto = 1'b0;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    wait_walks(1);
    release_walk(0, taken_cycle);
    tick(2);
    epoch_bump = 1'b1;
    tick();
    epoch_bump = 1'b0;
    wait_answer(1, 0);
    walker_auto = 1'b1;
    if (answer[1][0].result != RES_RETRY) begin
      fail("fill writing in the cycle of the bump was not dropped");
    end
    expect_lookup(vpn, ctx_a, 1'b0, "fill dropped at the bump was written");

    // A miss whose walk was not yet asked for is answered retry without a walk
    vpn          = page(REG_4K, 'h7_0006);
    walks_before = walks;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    while (!open_id[1][0]) begin
      tick();
    end
    hold = 1'b1;
    tick(6);
    epoch_bump = 1'b1;
    tick();
    epoch_bump = 1'b0;
    wait_answer(1, 0);
    if (answer[1][0].result != RES_RETRY) begin
      fail("stale miss that never walked was not answered retry");
    end
    hold = 1'b0;
    tick(10);
    if (walks != walks_before) begin
      fail("stale miss walked");
    end

    // Two bumps on one walk raise starving
    vpn         = page(REG_4K, 'h7_0004);
    walker_auto = 1'b0;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    wait_walks(1);
    repeat (STALE_LIMIT) begin
      epoch_bump = 1'b1;
      tick();
      epoch_bump = 1'b0;
      tick();
    end
    if (!starving) begin
      fail("starving not raised");
    end
    release_walk(0, taken_cycle);
    walker_auto = 1'b1;
    wait_answer(1, 0);
    tick(2);
    if (starving) begin
      fail("starving held after the walk ended");
    end
    end_test();
  endtask

  // ===========================================================================
  // Walk result buffer and credits
  // ===========================================================================
  // The sweeps below run without a quiesce window, so fresh results reach a
  // slice that cannot fill them. The swept ASID owns none of the pages.
  task automatic test_rsp_buffer();
    vpn_t        vpn         [3];
    longint      accepted;
    int unsigned credits_before;
    int unsigned count_before;
    int unsigned walks_before;
    int unsigned waited;
    begin_test("rsp_buffer");

    // An idle slice takes a result on the bypass in its cycle of arrival
    walker_auto = 1'b0;
    send(make_req(1, 0, page(REG_4K, 'h8_0fff), ACC_LOAD, 1'b0, ctx_a));
    wait_walks(1);
    tick(4);
    credits_before = credits_back;
    release_walk(0, accepted);
    tick(3);
    if (credits_back != credits_before + 1 || credit_cycle != accepted + 1) begin
      fail("result reaching an idle slice not taken in its cycle of arrival");
    end
    wait_answer(1, 0);

    for (int unsigned i = 0; i < 3; i++) begin
      vpn[i] = page(REG_4K, 'h8_1000 + 'h101 * longint'(i));
      send(make_req(1, i, vpn[i], ACC_LOAD, 1'b0, ctx_a));
    end
    wait_walks(3);
    tick(4);
    walks_before = walks;
    push_purge(make_action(SD_ASID, '0, 0, 1'b0, 1'b0, 32'(ctx_c.asid), 0, 1'b0), 1, accepted);
    tick(8);

    // Back to back, as far as the credits go
    credits_before = credits_back;
    count_before   = rsp_count;
    walker_auto    = 1'b1;
    waited         = 0;
    while (rsp_count - count_before < WALK_RSP_BUF && waited < 20) begin
      tick();
      waited++;
    end
    if (rsp_count - count_before != WALK_RSP_BUF) begin
      fail($sformatf("%0d results sent with %0d credits", rsp_count - count_before, WALK_RSP_BUF));
    end
    tick(20);
    if (done_seen[1]) begin
      fail("sweep ended before the buffered results were checked");
    end
    if (credits_back != credits_before) begin
      fail("credit returned for a result held behind the sweep");
    end
    if (rsp_count - count_before != WALK_RSP_BUF) begin
      fail("result sent without a credit");
    end

    // The credits return as the fills take the results after the sweep
    waited = 0;
    while (!done_seen[1] && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    waited = 0;
    while (credits_back - credits_before < 3 && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    if (credits_back - credits_before != 3) begin
      fail($sformatf("%0d credits back for 3 results", credits_back - credits_before));
    end
    if (credit_cycle <= done_cycle[1]) begin
      fail("last credit returned before the sweep ended");
    end
    for (int unsigned i = 0; i < 3; i++) begin
      wait_answer(1, i);
      if (answer[1][i].result != RES_LEAF) begin
        fail($sformatf("buffered result %0d answered %0d", i, answer[1][i].result));
      end
    end
    if (walks != walks_before) begin
      fail("a buffered result walked again");
    end
    for (int unsigned i = 0; i < 3; i++) begin
      expect_lookup(vpn[i], ctx_a, 1'b1, "page filled from the buffer");
    end
    if (rsp_credits != WALK_RSP_BUF) begin
      fail($sformatf("walker holds %0d credits at rest", rsp_credits));
    end
    end_test();
  endtask

  // A stale MSHR whose result waits in the buffer keeps its walk until the
  // result is dropped, and only then retires
  task automatic test_rsp_stale_held();
    vpn_t        vpn;
    longint      accepted;
    longint      arrived;
    longint      bumped;
    int unsigned credits_before;
    int unsigned walks_before;
    int unsigned waited;
    begin_test("rsp_stale_held");
    vpn         = page(REG_4K, 'h8_2345);
    walker_auto = 1'b0;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    wait_walks(1);
    push_purge(make_action(SD_ASID, '0, 0, 1'b0, 1'b0, 32'(ctx_c.asid), 0, 1'b0), 1, accepted);
    tick(8);
    credits_before = credits_back;
    walks_before   = walks;
    release_walk(0, arrived);
    tick(6);
    if (credits_back != credits_before) begin
      fail("fresh result behind the sweep was not held");
    end

    // The bump makes the held result stale, and it leaves without waiting
    // for the sweep
    bumped = cycle;
    bump();
    waited = 0;
    while (credits_back == credits_before && waited < 10) begin
      tick();
      waited++;
    end
    if (credits_back != credits_before + 1) begin
      fail("stale result in the buffer not dropped");
    end else if (credit_cycle > bumped + 3) begin
      fail($sformatf("stale result dropped %0d cycles after the bump", credit_cycle - bumped));
    end
    if (done_seen[1]) begin
      fail("sweep ended before the drop was checked");
    end
    if (walks != walks_before) begin
      fail("stale MSHR asked again with its walk out");
    end

    // The MSHR retires after the sweep with a retry, and the page walks anew
    wait_answer(1, 0);
    if (answer[1][0].result != RES_RETRY) begin
      fail("waiter of the dropped result not answered retry");
    end
    if (answer_cycle[1][0] < credit_cycle) begin
      fail("MSHR retired before its result was dropped");
    end
    walker_auto = 1'b1;
    expect_lookup(vpn, ctx_a, 1'b0, "page asked again after the drop");
    if (answer[1][0].result != RES_LEAF) begin
      fail("page asked again not filled");
    end
    end_test();
  endtask

  // Every bump counts, back to back or apart, and a request waiting at the
  // port keeps the count it was formed with
  task automatic test_epoch_count();
    vpn_t        vpn;
    int unsigned start;
    int unsigned walks_before;
    begin_test("epoch_count");
    start = epoch_count;
    bump();
    bump();
    tick(3);
    bump();
    tick();
    bump();
    bump();
    tick(2);
    if (epoch_count - start != 5 || epoch != EPOCH_W'(epoch_count)) begin
      fail($sformatf("epoch %0d after 5 bumps from %0d", epoch, start));
    end

    vpn              = page(REG_4K, 'h8_3456);
    walker_ready_pct = 0;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    while (!walk_valid) begin
      tick();
    end
    tick(2);
    bump();
    tick(2);
    if (walk_req.epoch != EPOCH_W'(epoch_count - 1)) begin
      fail("waiting request took the new count");
    end
    walks_before     = walks;
    walker_ready_pct = 100;
    wait_answer(1, 0);
    if (walks != walks_before + 1 || answer[1][0].result != RES_RETRY) begin
      fail("request of the old epoch not answered retry");
    end
    expect_lookup(vpn, ctx_a, 1'b0, "page asked again in the new epoch");
    if (answer[1][0].result != RES_LEAF) begin
      fail("page asked again in the new epoch not filled");
    end
    end_test();
  endtask

  // ===========================================================================
  // ADDR probes
  // ===========================================================================
  task automatic test_addr_probe();
    vpn_t p1;
    vpn_t q;
    vpn_t r1;
    vpn_t r2;
    vpn_t g;
    vpn_t f;
    vpn_t pv;
    vpn_t x;
    int   latency;
    begin_test("addr_probe");
    pulse_flush();
    p1 = page(REG_4K, 'h3_0010);
    q  = page(REG_2M, 'h40 << 9) + 7;
    r1 = page(REG_2M, 'h81 << 9) + 3;
    r2 = page(REG_2M, 'h82 << 9) + 5;
    g  = page(REG_GLOBAL, 'h55);
    f  = page(REG_512G, 'h1_2345);
    pv = page(REG_4K, 'h3_0020);
    fill_page(p1, ctx_a);
    fill_page(p1 + 1, ctx_a);
    fill_page(q, ctx_a);
    fill_page(r1, ctx_a);
    fill_page(r2, ctx_a);
    fill_page(g, ctx_a);
    fill_page(f, ctx_a);
    if (HYP) begin
      fill_page(pv, ctx_v);
    end

    do_purge(make_action(SD_ADDR, p1, 1, 1'b0, 1'b0, 0, 0, 1'b0), 1, latency);
    if (latency > 8) begin
      fail($sformatf("one-page ADDR took %0d cycles", latency));
    end
    expect_lookup(p1 + 1, ctx_a, 1'b1, "page beside the range");
    expect_lookup(q, ctx_a, 1'b1, "2M page outside the range");
    expect_lookup(r1, ctx_a, 1'b1, "2M page outside the range");
    if (HYP) begin
      expect_lookup(pv, ctx_v, 1'b1, "guest page under an S-scope action");
    end
    expect_lookup(p1, ctx_a, 1'b0, "purged page");
    expect_lookup(f, ctx_a, 1'b0, "fragment of its scope");

    do_purge(make_action(SD_ADDR, q + 100, 1, 1'b0, 1'b0, 0, 0, 1'b0), 2, latency);
    expect_lookup(q, ctx_a, 1'b0, "2M page holding the 4K range");

    do_purge(make_action(SD_ADDR, page(REG_2M, ('h82 << 9) - 1), 2, 1'b0, 1'b0, 0, 0, 1'b0), 3,
             latency);
    expect_lookup(r1, ctx_a, 1'b0, "first 2M page of a straddle");
    expect_lookup(r2, ctx_a, 1'b0, "second 2M page of a straddle");

    do_purge(make_action(SD_ADDR, g, 1, 1'b0, 1'b1, 32'(ctx_a.asid), 0, 1'b0), 4, latency);
    expect_lookup(g, ctx_a, 1'b1, "global page under an ASID-qualified ADDR");
    do_purge(make_action(SD_ADDR, p1 + 1, 1, 1'b0, 1'b1, 32'(ctx_b.asid), 0, 1'b0), 4, latency);
    expect_lookup(p1 + 1, ctx_a, 1'b1, "page of another ASID");
    do_purge(make_action(SD_ADDR, p1 + 1, 1, 1'b0, 1'b1, 32'(ctx_a.asid), 0, 1'b0), 4, latency);
    expect_lookup(p1 + 1, ctx_a, 1'b0, "page of the action's ASID");

    if (HYP) begin
      do_purge(make_action(SD_ADDR, pv, 1, 1'b1, 1'b0, 0, 32'(ctx_v.vmid), 1'b0), 5, latency);
      expect_lookup(pv, ctx_v, 1'b0, "guest page under a VS-scope action");
    end

    x = page(REG_4K, 'h7_0000);
    fill_page(x, ctx_a);
    fill_page(x + 100, ctx_a);
    fill_page(x + 256, ctx_a);
    fill_page(x + 299, ctx_a);
    fill_page(x + 300, ctx_a);
    do_purge(make_action(SD_ADDR, x, 300, 1'b0, 1'b0, 0, 0, 1'b0), 6, latency);
    if (latency > 256 + 10) begin
      fail($sformatf("300-page ADDR took %0d cycles", latency));
    end
    expect_lookup(x + 300, ctx_a, 1'b1, "page after a long range");
    expect_lookup(x, ctx_a, 1'b0, "first page of a long range");
    expect_lookup(x + 100, ctx_a, 1'b0, "page in a long range");
    expect_lookup(x + 256, ctx_a, 1'b0, "second page of a set in a long range");
    expect_lookup(x + 299, ctx_a, 1'b0, "last page of a long range");
    end_test();
  endtask

  // ===========================================================================
  // Context-wide actions share one sweep
  // ===========================================================================
  task automatic push_purge(input pt_action_t action, input int unsigned tag,
                            output longint accepted);
    done_seen[tag] = 1'b0;
    purge_taken    = 1'b0;
    purge.tag      = PTAG_W'(tag);
    purge.action   = action;
    purge_valid    = 1'b1;
    tick();
    while (!purge_taken) begin
      tick();
    end
    purge_valid = 1'b0;
    accepted    = purge_accept_cycle;
  endtask

  task automatic test_sweep();
    vpn_t   a1;
    vpn_t   a2;
    vpn_t   a3;
    vpn_t   gl;
    vpn_t   sp;
    vpn_t   v5;
    vpn_t   v6;
    longint accepted[3];
    int     waited;
    int     latency;
    begin_test("sweep");
    pulse_flush();
    a1 = page(REG_4K, 'h1_0013);
    a2 = page(REG_4K, 'h2_00a7);
    a3 = page(REG_4K, 'h3_00f1);
    gl = page(REG_GLOBAL, 'h4_0052);
    sp = page(REG_2M, 'h3f << 9);
    v5 = page(REG_4K, 'h5_00ce);
    v6 = page(REG_4K, 'h6_00ff);
    fill_page(a1, ctx_a);
    fill_page(a2, ctx_b);
    fill_page(a3, ctx_c);
    fill_page(gl, ctx_a);
    fill_page(sp, ctx_b);
    if (HYP) begin
      fill_page(v5, ctx_v);
      fill_page(v6, ctx_w);
    end

    // The NATIVE build has no VMID, so its third sweep is of an ASID with no entry
    push_purge(make_action(SD_ASID, '0, 0, 1'b0, 1'b0, 32'(ctx_a.asid), 0, 1'b0), 2, accepted[0]);
    push_purge(make_action(SD_ASID, '0, 0, 1'b0, 1'b0, 32'(ctx_b.asid), 0, 1'b0), 3, accepted[1]);
    if (HYP) begin
      push_purge(make_action(SD_VMID, '0, 0, 1'b1, 1'b0, 0, 32'(ctx_v.vmid), 1'b0), 4, accepted[2]);
    end else begin
      push_purge(make_action(SD_ASID, '0, 0, 1'b0, 1'b0, 9, 0, 1'b0), 4, accepted[2]);
    end
    waited = 0;
    while (!(done_seen[2] && done_seen[3] && done_seen[4]) && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    for (int unsigned i = 0; i < 3; i++) begin
      if (!done_seen[i+2]) begin
        fail($sformatf("sweep action %0d never done", i));
      end else if (done_cycle[i+2] - accepted[i] > 256 + 12) begin
        fail($sformatf("sweep action %0d took %0d cycles", i, done_cycle[i+2] - accepted[i]));
      end
    end
    expect_lookup(a3, ctx_c, 1'b1, "ASID not named");
    expect_lookup(gl, ctx_a, 1'b1, "global page under an ASID action");
    if (HYP) begin
      expect_lookup(v6, ctx_w, 1'b1, "VMID not named");
    end
    expect_lookup(a1, ctx_a, 1'b0, "first ASID");
    expect_lookup(a2, ctx_b, 1'b0, "second ASID");
    expect_lookup(sp, ctx_b, 1'b0, "superpage of the second ASID");
    if (HYP) begin
      expect_lookup(v5, ctx_v, 1'b0, "VMID named");

      do_purge(make_action(SD_ALL, '0, 0, 1'b1, 1'b0, 0, 32'(ctx_w.vmid), 1'b0), 5, latency);
      expect_lookup(a3, ctx_c, 1'b1, "S entry under a VS-scope ALL");
      expect_lookup(v6, ctx_w, 1'b0, "VS-scope ALL of the VMID");
    end
    end_test();
  endtask

  // ===========================================================================
  // Guest with vsatp Bare beside a paged guest of the same VMID and ASID
  // ===========================================================================
  task automatic test_vs_bare();
    vpn_t        vpn;
    vpn_t        other;
    req_t        req;
    int unsigned walks_before;
    int          latency;
    begin_test("vs_bare");
    pulse_flush();
    vpn   = page(REG_4K, 'h7_0031);
    other = page(REG_2M, 'h45 << 9);

    // Filled by a supervisor walk, hit by a user load
    fill_page(vpn, ctx_vb);
    walks_before = walks;
    req          = make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_vb);
    req.priv_u   = 1'b1;
    send(req);
    wait_answer(1, 0);
    latency = int'(answer_cycle[1][0] - accept_cycle[1][0]);
    if (latency != HIT_CYCLES || walks != walks_before || answer[1][0].result != RES_LEAF) begin
      fail($sformatf("user load on a Bare entry: no hit (%0d cycles)", latency));
    end else if (!answer[1][0].entry.vs_bare || answer[1][0].entry.perm != '1) begin
      fail("Bare entry answered without vs_bare or with VS permissions");
    end

    // A paged guest of the same VMID and ASID has its own entry, and each hits
    expect_lookup(vpn, ctx_v, 1'b0, "paged request on a Bare entry");
    expect_lookup(vpn, ctx_v, 1'b1, "paged entry beside a Bare entry");
    expect_lookup(vpn, ctx_vb, 1'b1, "Bare entry beside a paged entry");
    fill_page(other, ctx_v);
    expect_lookup(other, ctx_vb, 1'b0, "Bare request on a paged superpage");
    expect_lookup(other, ctx_v, 1'b1, "paged superpage beside a Bare entry");

    // An ASID action keeps the Bare entries, a VS-scope ADDR action takes them
    do_purge(make_action(SD_ASID, '0, 0, 1'b1, 1'b1, 32'(ctx_v.asid), 32'(ctx_v.vmid), 1'b0), 1,
             latency);
    expect_lookup(vpn, ctx_vb, 1'b1, "Bare entry under an ASID action");
    expect_lookup(vpn, ctx_v, 1'b0, "paged entry under an ASID action");
    do_purge(make_action(SD_ADDR, vpn, 1, 1'b1, 1'b0, 0, 32'(ctx_v.vmid), 1'b0), 2, latency);
    expect_lookup(vpn, ctx_vb, 1'b0, "Bare entry under a VS-scope ADDR action");
    end_test();
  endtask

  // ===========================================================================
  // Guest physical pages under vsatp Bare that differ only above VA[47]
  // ===========================================================================
  task automatic test_guest_tag_width();
    pt_wctx_t ctx_narrow;
    vpn_t     base;
    vpn_t     bit40;
    vpn_t     bit41;
    vpn_t     bit48;
    vpn_t     bit49;
    int       latency;
    begin_test("guest_tag_width");
    pulse_flush();
    ctx_narrow        = ctx_vb;
    ctx_narrow.g_mode = MODE_SV39;
    base              = page(REG_4K, 'h5_0000);
    bit40             = base | vpn_t'(1) << 28;
    bit41             = base | vpn_t'(1) << 29;
    bit48             = base | vpn_t'(1) << 36;
    bit49             = base | vpn_t'(1) << 37;

    // Sv48x4: each page walks once, takes its own entry and keeps it
    expect_lookup(base, ctx_vb, 1'b0, "first page");
    expect_lookup(bit48, ctx_vb, 1'b0, "page at bit 48");
    expect_lookup(bit49, ctx_vb, 1'b0, "page at bit 49");
    expect_lookup(bit41, ctx_vb, 1'b0, "page at bit 41");
    expect_lookup(base, ctx_vb, 1'b1, "first page beside the others");
    expect_lookup(bit48, ctx_vb, 1'b1, "page at bit 48 beside the others");
    expect_lookup(bit49, ctx_vb, 1'b1, "page at bit 49 beside the others");

    // An action at the page of bit 48, with bit 60 set above the tag, removes
    // that page alone
    do_purge(make_action(SD_ADDR, bit48 | vpn_t'(1) << 48, 1, 1'b1, 1'b0, 0, 32'(ctx_vb.vmid), 1'b0),
             3, latency);
    expect_lookup(base, ctx_vb, 1'b1, "first page after an action at bit 48");
    expect_lookup(bit49, ctx_vb, 1'b1, "page at bit 49 after an action at bit 48");
    expect_lookup(bit48, ctx_vb, 1'b0, "page at bit 48 after its action");

    // Sv39x4 ends at bit 40: the held entries of bits 41 and 49 never hit,
    // also right after the walk has written them again
    for (int unsigned n = 0; n < 2; n++) begin
      expect_lookup(bit41, ctx_narrow, 1'b0, "page at bit 41 under Sv39x4");
      expect_lookup(bit49, ctx_narrow, 1'b0, "page at bit 49 under Sv39x4");
    end
    pulse_flush();
    expect_lookup(base, ctx_narrow, 1'b0, "first page under Sv39x4");
    expect_lookup(bit40, ctx_narrow, 1'b0, "page at bit 40 under Sv39x4");
    expect_lookup(base, ctx_narrow, 1'b1, "first page beside the page at bit 40");
    expect_lookup(bit40, ctx_narrow, 1'b1, "page at bit 40 beside the first page");

    // Both pages have one guest frame hash, which a GPA action with bit 60 set
    // above the tag matches
    do_purge(make_action(SD_GPA, guest_page(base) | vpn_t'(1) << 48, 1, 1'b1, 1'b0, 0,
                         32'(ctx_vb.vmid), 1'b0), 4, latency);
    expect_lookup(base, ctx_narrow, 1'b0, "first page after a GPA action");
    expect_lookup(bit40, ctx_narrow, 1'b0, "page at bit 40 after a GPA action");
    pulse_flush();
    end_test();
  endtask

  // ===========================================================================
  // ADDR actions back to back
  // ===========================================================================
  task automatic test_addr_burst();
    vpn_t   pages   [4];
    longint accepted[4];
    int     waited;
    begin_test("addr_burst");
    pulse_flush();
    pages[0] = page(REG_4K, 'ha_0011);
    pages[1] = page(REG_4K, 'ha_0122);
    pages[2] = page(REG_2M, 'h55 << 9);
    pages[3] = page(REG_4K, 'ha_0233);
    foreach (pages[i]) begin
      fill_page(pages[i], ctx_a);
    end
    fill_page(pages[3] + 1, ctx_a);
    foreach (pages[i]) begin
      push_purge(make_action(SD_ADDR, pages[i] + 3 * (i == 2), 1, 1'b0, 1'b0, 0, 0, 1'b0), i,
                 accepted[i]);
    end
    waited = 0;
    while (!(done_seen[0] && done_seen[1] && done_seen[2] && done_seen[3]) && waited < 100) begin
      tick();
      waited++;
    end
    foreach (pages[i]) begin
      if (!done_seen[i]) begin
        fail($sformatf("action %0d never done", i));
      end else if (done_cycle[i] - accepted[i] > 8) begin
        fail($sformatf("action %0d took %0d cycles", i, done_cycle[i] - accepted[i]));
      end
    end
    $display("addr_burst: four actions done %0d cycles after the first was taken",
             done_cycle[3] - accepted[0]);
    if (done_cycle[3] - accepted[0] > 16) begin
      fail($sformatf("four ADDR actions took %0d cycles", done_cycle[3] - accepted[0]));
    end
    expect_lookup(pages[3] + 1, ctx_a, 1'b1, "page beside the last range");
    foreach (pages[i]) begin
      expect_lookup(pages[i], ctx_a, 1'b0, "page of a back-to-back action");
    end
    end_test();
  endtask

  // ===========================================================================
  // Back-to-back address actions on superpages
  // ===========================================================================
  // The 1 GiB pages share their 2 MiB set bits and differ in the 1 GiB set,
  // and the 2 MiB pages the other way round, so that each action reads a set
  // beside the one that the action before it clears
  task automatic sp_burst(input vpn_t pages[4], input vpn_t spare, input string what);
    longint accepted[4];
    int     waited;
    pulse_flush();
    foreach (pages[i]) begin
      fill_page(pages[i], ctx_a);
    end
    fill_page(spare, ctx_a);
    foreach (pages[i]) begin
      push_purge(make_action(SD_ADDR, pages[i], 1, 1'b0, 1'b0, 0, 0, 1'b0), i, accepted[i]);
    end
    waited = 0;
    while (!(done_seen[0] && done_seen[1] && done_seen[2] && done_seen[3]) && waited < 100) begin
      tick();
      waited++;
    end
    foreach (pages[i]) begin
      if (!done_seen[i]) begin
        fail($sformatf("%s: action %0d never done", what, i));
      end
    end
    expect_lookup(spare, ctx_a, 1'b1, {what, ": page of no action"});
    foreach (pages[i]) begin
      expect_lookup(pages[i], ctx_a, 1'b0, $sformatf("%s: page of action %0d", what, i));
    end
  endtask

  task automatic test_addr_burst_superpages();
    vpn_t big[4];
    vpn_t mid[4];
    begin_test("addr_burst_superpages");
    foreach (big[i]) begin
      big[i] = page(REG_1G, (longint'(i + 8) << SHIFT_1G) + ('h15 << SHIFT_2M) + 3);
      mid[i] = page(REG_2M, ('h2a << SHIFT_1G) + (longint'(i + 4) << SHIFT_2M) + 5);
    end
    sp_burst(big, page(REG_1G, (longint'(12) << SHIFT_1G) + ('h15 << SHIFT_2M)), "1G pages");
    sp_burst(mid, page(REG_2M, ('h2a << SHIFT_1G) + (longint'(8) << SHIFT_2M)), "2M pages");
    end_test();
  endtask

  // ===========================================================================
  // Lookup beside an address action on a superpage
  // ===========================================================================
  // The kept page shares one superpage set field with the purged page and not
  // the other. Its lookup is sent 0 to 6 cycles after the action is taken, so
  // that in one of the gaps it reads while the action clears.
  task automatic sp_lookup_race(input vpn_t purged, input vpn_t kept, input string what);
    longint      accepted;
    int          latency;
    int          waited;
    int unsigned walks_before;
    for (int unsigned gap = 0; gap < 7; gap++) begin
      pulse_flush();
      fill_page(purged, ctx_a);
      fill_page(kept, ctx_a);
      walks_before = walks;
      push_purge(make_action(SD_ADDR, purged, 1, 1'b0, 1'b0, 0, 0, 1'b0), 0, accepted);
      tick(gap);
      send(make_req(1, 0, kept, ACC_LOAD, 1'b0, ctx_a));
      wait_answer(1, 0);
      latency = int'(answer_cycle[1][0] - accept_cycle[1][0]);
      if (latency != HIT_CYCLES || walks != walks_before || answer[1][0].result != RES_LEAF) begin
        fail($sformatf("%s, gap %0d: kept page not hit (%0d cycles)", what, gap, latency));
      end
      waited = 0;
      while (!done_seen[0] && waited < 100) begin
        tick();
        waited++;
      end
      if (!done_seen[0]) begin
        fail($sformatf("%s, gap %0d: action never done", what, gap));
      end
      expect_lookup(purged, ctx_a, 1'b0, $sformatf("%s, gap %0d: purged page", what, gap));
    end
  endtask

  task automatic test_sp_lookup_race();
    begin_test("sp_lookup_race");
    sp_lookup_race(page(REG_1G, ('h08 << SHIFT_1G) + ('h15 << SHIFT_2M) + 3),
                   page(REG_1G, ('h09 << SHIFT_1G) + ('h15 << SHIFT_2M) + 3), "1G pages");
    sp_lookup_race(page(REG_2M, ('h2a << SHIFT_1G) + ('h04 << SHIFT_2M) + 5),
                   page(REG_2M, ('h2a << SHIFT_1G) + ('h06 << SHIFT_2M) + 5), "2M pages");
    end_test();
  endtask

  // ===========================================================================
  // GPA action while an address action reads its set
  // ===========================================================================
  // The GPA clear is taken 1 to 6 cycles after the address action, so that in
  // one of the gaps it meets the address action's read
  task automatic test_gpa_meets_addr();
    vpn_t   target;
    vpn_t   other;
    vpn_t   guest;
    longint accepted[2];
    int     waited;
    begin_test("gpa_meets_addr");
    target = page(REG_4K, 'h3_0041);
    other  = page(REG_4K, 'h3_0052);
    guest  = page(REG_4K, 'h3_0063);
    for (int unsigned gap = 0; gap < 6; gap++) begin
      pulse_flush();
      fill_page(target, ctx_v);
      fill_page(other, ctx_v);
      fill_page(guest, ctx_v);
      push_purge(make_action(SD_ADDR, target, 1, 1'b1, 1'b0, 0, 32'(ctx_v.vmid), 1'b0), 0,
                 accepted[0]);
      tick(gap);
      push_purge(make_action(SD_GPA, guest_page(guest), 1, 1'b1, 1'b0, 0, 32'(ctx_v.vmid), 1'b0),
                 1, accepted[1]);
      waited = 0;
      while (!(done_seen[0] && done_seen[1]) && waited < 100) begin
        tick();
        waited++;
      end
      if (!(done_seen[0] && done_seen[1])) begin
        fail($sformatf("gap %0d: actions never done", gap));
      end
      expect_lookup(other, ctx_v, 1'b1, $sformatf("gap %0d: guest page of neither action", gap));
      expect_lookup(target, ctx_v, 1'b0, $sformatf("gap %0d: page of the address action", gap));
      expect_lookup(guest, ctx_v, 1'b0, $sformatf("gap %0d: guest page of the GPA action", gap));
    end
    end_test();
  endtask

  // ===========================================================================
  // Address actions based in the upper sets
  // ===========================================================================
  // Fills the pages at the ends of the range, beside it, across the wrap of
  // set 0xff and 256 above the first, then expects the range alone to go
  task automatic high_set_range(input vpn_t first, input int unsigned pages, input int unsigned tag);
    vpn_t        covered [$];
    int unsigned to_wrap;
    int          latency;
    string       what;
    what    = $sformatf("%0d pages from set 0x%0h", pages, first[7:0]);
    to_wrap = 256 - int'(first[7:0]);
    covered  = {first};
    if (pages > 1) begin
      covered.push_back(first + vpn_t'(pages - 1));
    end
    if (to_wrap < pages) begin
      covered.push_back(first + vpn_t'(to_wrap - 1));
      covered.push_back(first + vpn_t'(to_wrap));
    end
    if (pages > 256) begin
      covered.push_back(first + 256);
    end
    fill_page(first - 1, ctx_a);
    fill_page(first + vpn_t'(pages), ctx_a);
    foreach (covered[i]) begin
      fill_page(covered[i], ctx_a);
    end
    do_purge(make_action(SD_ADDR, first, pages, 1'b0, 1'b0, 0, 0, 1'b0), tag, latency);
    expect_lookup(first - 1, ctx_a, 1'b1, {"page below ", what});
    expect_lookup(first + vpn_t'(pages), ctx_a, 1'b1, {"page above ", what});
    foreach (covered[i]) begin
      expect_lookup(covered[i], ctx_a, 1'b0,
                    $sformatf("page %0d of %s", int'(covered[i] - first), what));
    end
  endtask

  task automatic test_addr_high_sets();
    begin_test("addr_high_sets");
    pulse_flush();
    high_set_range(page(REG_4K, 'h5_00c5), 1, 1);
    high_set_range(page(REG_4K, 'h6_01f0), 32, 2);
    high_set_range(page(REG_4K, 'h8_0080), 300, 3);
    end_test();
  endtask

  // ===========================================================================
  // A fill answers with the whole leaf and stores its 1 GiB piece
  // ===========================================================================
  // Checks the last answer on port 1 and the flops of way 3 at the piece's set
  task automatic expect_whole_fill(input vpn_t vpn, input pt_pgsize_e size, input string what);
    int unsigned set;
    set = int'(vpn[BIG_SET_LSB+:6]);
    if (answer[1][0].entry.size != size || answer[1][0].entry.frag) begin
      fail($sformatf("%s: fill answered size %0d frag %0d", what, answer[1][0].entry.size,
                     answer[1][0].entry.frag));
    end
    if (!dut.u_array.sp_valid_q[set][L2_SP_WAYS-1] || !dut.u_array.sp_frag_q[set][L2_SP_WAYS-1]) begin
      fail($sformatf("%s: way 3 set %0d holds no fragment", what, set));
    end
  endtask

  task automatic expect_piece_hit(input string what);
    if (answer[1][0].entry.size != PG_1G || !answer[1][0].entry.frag) begin
      fail($sformatf("%s: hit answered size %0d frag %0d", what, answer[1][0].entry.size,
                     answer[1][0].entry.frag));
    end
  endtask

  task automatic test_whole_leaf_fill();
    vpn_t first;
    vpn_t other;
    begin_test("whole_leaf_fill");
    pulse_flush();
    first = page(REG_512G, 'h12_3456);
    other = page(REG_512G, 'h52_3456);
    expect_lookup(first, ctx_a, 1'b0, "512G fill");
    expect_whole_fill(first, PG_512G, "512G fill");
    expect_lookup(first + 'h100, ctx_a, 1'b1, "512G hit in the same piece");
    expect_piece_hit("512G hit in the same piece");
    expect_lookup(other, ctx_a, 1'b0, "512G other piece walks");
    expect_whole_fill(other, PG_512G, "512G fill of another piece");

    huge_on   = 1'b1;
    huge_base = vpn_t'(1) << HUGE_SHIFT;
    first     = huge_base + (vpn_t'(6) << 18) + 'h44;
    ctx_a.s_mode = MODE_SV57;
    expect_lookup(first, ctx_a, 1'b0, "256T fill");
    expect_whole_fill(first, PG_256T, "256T fill");
    expect_lookup(first + 'h2_0000, ctx_a, 1'b1, "256T hit in the same piece");
    expect_piece_hit("256T hit in the same piece");
    ctx_a.s_mode = MODE_SV48;
    huge_on      = 1'b0;
    pulse_flush();
    end_test();
  endtask

  // ===========================================================================
  // Guest physical pages under Sv57x4 that differ only in VA bit 57 or 58
  // ===========================================================================
  task automatic test_tag_top_bits();
    pt_wctx_t ctx_g57;
    vpn_t     base;
    vpn_t     bit57;
    vpn_t     bit58;
    int       latency;
    begin_test("tag_top_bits");
    pulse_flush();
    ctx_g57        = ctx_vb;
    ctx_g57.g_mode = MODE_SV57;
    base           = page(REG_4K, 'h5_0040);
    bit57          = base | vpn_t'(1) << 45;
    bit58          = base | vpn_t'(1) << 46;

    expect_lookup(base, ctx_g57, 1'b0, "first page");
    expect_lookup(bit57, ctx_g57, 1'b0, "page at bit 57");
    expect_lookup(bit58, ctx_g57, 1'b0, "page at bit 58");
    expect_lookup(base, ctx_g57, 1'b1, "first page beside the others");
    expect_lookup(bit57, ctx_g57, 1'b1, "page at bit 57 beside the others");
    expect_lookup(bit58, ctx_g57, 1'b1, "page at bit 58 beside the others");

    // Bit 60 of each action lies above the tag and is ignored
    do_purge(make_action(SD_ADDR, bit58 | vpn_t'(1) << 48, 1, 1'b1, 1'b0, 0, 32'(ctx_g57.vmid),
                         1'b0), 1, latency);
    expect_lookup(base, ctx_g57, 1'b1, "first page after an action at bit 58");
    expect_lookup(bit57, ctx_g57, 1'b1, "page at bit 57 after an action at bit 58");
    expect_lookup(bit58, ctx_g57, 1'b0, "page at bit 58 after its action");
    do_purge(make_action(SD_ADDR, bit57 | vpn_t'(1) << 48, 1, 1'b1, 1'b0, 0, 32'(ctx_g57.vmid),
                         1'b0), 2, latency);
    expect_lookup(base, ctx_g57, 1'b1, "first page after an action at bit 57");
    expect_lookup(bit58, ctx_g57, 1'b1, "page at bit 58 after an action at bit 57");
    expect_lookup(bit57, ctx_g57, 1'b0, "page at bit 57 after its action");
    pulse_flush();
    end_test();
  endtask

  // ===========================================================================
  // 256 TiB leaves kept as 1 GiB fragments
  // ===========================================================================
  task automatic test_huge_leaf();
    pt_wctx_t ctx_s57;
    pt_wctx_t ctx_vs57;
    pt_wctx_t ctx_g57;
    vpn_t     first;
    vpn_t     second;
    vpn_t     second_mate;
    vpn_t     elsewhere;
    vpn_t     plain;
    int       latency;
    begin_test("huge_leaf");
    pulse_flush();
    huge_on         = 1'b1;
    huge_base       = vpn_t'(1) << HUGE_SHIFT;
    ctx_s57         = ctx_a;
    ctx_s57.s_mode  = MODE_SV57;
    ctx_vs57        = ctx_v;
    ctx_vs57.s_mode = MODE_SV57;
    ctx_vs57.g_mode = MODE_SV57;
    ctx_g57         = ctx_vb;
    ctx_g57.g_mode  = MODE_SV57;
    first           = huge_base + 'h15;
    second          = huge_base + (vpn_t'(3) << 18) + 'h7;
    second_mate     = huge_base + (vpn_t'(3) << 18) + 'h2_0100;
    elsewhere       = huge_base + (vpn_t'(9) << 18) + 'h33;
    plain           = page(REG_4K, 'h2_0044);

    // V=0 Sv57: one fragment per 1 GiB piece, all removed by a 4 KiB action
    // inside the leaf but outside both pieces
    expect_lookup(first, ctx_s57, 1'b0, "V=0 256T fill");
    if (answer[1][0].entry.size != PG_256T || answer[1][0].entry.frag) begin
      fail($sformatf("V=0 256T fill answered size %0d frag %0d", answer[1][0].entry.size,
                     answer[1][0].entry.frag));
    end
    expect_lookup(first + 1, ctx_s57, 1'b1, "V=0 256T hit in the same piece");
    if (answer[1][0].entry.size != PG_1G || !answer[1][0].entry.frag) begin
      fail($sformatf("V=0 256T hit answered size %0d frag %0d", answer[1][0].entry.size,
                     answer[1][0].entry.frag));
    end
    expect_lookup(second, ctx_s57, 1'b0, "V=0 256T other piece walks");
    expect_lookup(second_mate, ctx_s57, 1'b1, "V=0 256T other piece hit");
    fill_page(plain, ctx_s57);
    do_purge(make_action(SD_ADDR, elsewhere, 1, 1'b0, 1'b0, 0, 0, 1'b0), 1, latency);
    expect_lookup(plain, ctx_s57, 1'b1, "4K entry beside a V=0 256T leaf");
    expect_lookup(first, ctx_s57, 1'b0, "first V=0 fragment after a 4K action");
    expect_lookup(second, ctx_s57, 1'b0, "second V=0 fragment after a 4K action");

    // V=1: a VS-stage leaf over Sv57x4 and a G-stage leaf under vsatp Bare
    if (HYP) begin
      expect_lookup(first, ctx_vs57, 1'b0, "VS 256T fill");
      expect_lookup(first + 1, ctx_vs57, 1'b1, "VS 256T hit in the same piece");
      expect_lookup(second, ctx_vs57, 1'b0, "VS 256T other piece walks");
      expect_lookup(second_mate, ctx_vs57, 1'b1, "VS 256T other piece hit");
      expect_lookup(first, ctx_g57, 1'b0, "G 256T fill");
      if (answer[1][0].entry.size != PG_256T || !answer[1][0].entry.vs_bare) begin
        fail($sformatf("G 256T fill answered size %0d", answer[1][0].entry.size));
      end
      expect_lookup(first + 1, ctx_g57, 1'b1, "G 256T hit in the same piece");
      expect_lookup(second, ctx_g57, 1'b0, "G 256T other piece walks");
      expect_lookup(second_mate, ctx_g57, 1'b1, "G 256T other piece hit");
      fill_page(plain, ctx_vs57);
      fill_page(elsewhere + (vpn_t'(2) << 18), ctx_s57);
      do_purge(make_action(SD_ADDR, elsewhere, 1, 1'b1, 1'b0, 0, 32'(ctx_v.vmid), 1'b0), 2,
               latency);
      expect_lookup(plain, ctx_vs57, 1'b1, "V=1 4K entry beside the 256T leaves");
      expect_lookup(elsewhere + (vpn_t'(2) << 18), ctx_s57, 1'b1,
                    "V=0 fragment under a VS-scope action");
      expect_lookup(first, ctx_vs57, 1'b0, "first VS fragment after a 4K action");
      expect_lookup(second, ctx_vs57, 1'b0, "second VS fragment after a 4K action");
      expect_lookup(first, ctx_g57, 1'b0, "first G fragment after a 4K action");
      expect_lookup(second, ctx_g57, 1'b0, "second G fragment after a 4K action");
    end
    huge_on = 1'b0;
    pulse_flush();
    end_test();
  endtask

  // ===========================================================================
  // GPA action inside a 256 TiB G-stage page
  // ===========================================================================
  task automatic test_huge_gpa();
    pt_wctx_t         ctx_s57;
    pt_wctx_t         ctx_g57;
    vpn_t             covered;
    vpn_t             gpa;
    vpn_t             under;
    vpn_t             keep;
    logic [GHASH_W-1:0] hash;
    int               latency;
    begin_test("huge_gpa");
    pulse_flush();
    huge_on        = 1'b1;
    huge_base      = vpn_t'(1) << HUGE_SHIFT;
    ctx_s57        = ctx_a;
    ctx_s57.s_mode = MODE_SV57;
    ctx_g57        = ctx_vb;
    ctx_g57.g_mode = MODE_SV57;
    covered         = huge_base + (vpn_t'(5) << 18) + 'h1_0203;
    gpa            = huge_base + (vpn_t'(7) << 18) + 'h4_0123;
    under          = page(REG_GBIG, 'h21);

    // A V=1 4K entry whose frame hash is not the action's
    hash = pt_ghash(gpa);
    keep = page(REG_4K, 'h3_0000);
    for (int unsigned k = 0; k < 16; k++) begin
      if (pt_ghash(guest_page(page(REG_4K, 'h3_0000 + k))) != hash) begin
        keep = page(REG_4K, 'h3_0000 + k);
      end
    end

    fill_page(covered, ctx_g57);
    fill_page(covered, ctx_s57);
    fill_page(under, ctx_v);
    fill_page(keep, ctx_v);
    do_purge(make_action(SD_GPA, gpa | vpn_t'(1) << 48, 1, 1'b1, 1'b0, 0, 32'(ctx_v.vmid), 1'b0),
             1, latency);
    if (latency > 8) begin
      fail($sformatf("GPA action took %0d cycles", latency));
    end
    expect_lookup(keep, ctx_v, 1'b1, "guest 4K page of another frame");
    expect_lookup(covered, ctx_s57, 1'b1, "V=0 fragment under a GPA action");
    expect_lookup(covered, ctx_g57, 1'b0, "G 256T fragment after a GPA action inside it");
    expect_lookup(under, ctx_v, 1'b0, "guest 4K page under a large G-stage leaf");
    huge_on = 1'b0;
    pulse_flush();
    end_test();
  endtask

  // ===========================================================================
  // Range across a 512 GiB boundary
  // ===========================================================================
  task automatic test_straddle_512g();
    vpn_t low;
    vpn_t high;
    vpn_t bound;
    vpn_t plain;
    int   latency;
    begin_test("straddle_512g");
    pulse_flush();

    // 4K pages at a 512 GiB boundary: the range's second page carries into
    // tag bit 27
    bound = page(REG_4K, 'h1000_0000);
    fill_page(bound - 2, ctx_a);
    fill_page(bound - 1, ctx_a);
    fill_page(bound, ctx_a);
    fill_page(bound + 1, ctx_a);
    do_purge(make_action(SD_ADDR, bound - 1, 2, 1'b0, 1'b0, 0, 0, 1'b0), 1, latency);
    expect_lookup(bound - 2, ctx_a, 1'b1, "4K page below a range across 512G");
    expect_lookup(bound + 1, ctx_a, 1'b1, "4K page above a range across 512G");
    expect_lookup(bound - 1, ctx_a, 1'b0, "last 4K page of the lower 512G page");
    expect_lookup(bound, ctx_a, 1'b0, "first 4K page of the upper 512G page");

    // Two 512 GiB leaves, each held as the fragment of one 1 GiB piece
    bound  = page(REG_512G, 'h2800_0000);
    low   = bound - 'h105;
    high  = bound + 'h2_0077;
    plain = page(REG_4K, 'h2_0051);
    fill_page(low, ctx_a);
    fill_page(high, ctx_a);
    fill_page(plain, ctx_a);
    expect_lookup(low - 1, ctx_a, 1'b1, "lower 512G page in its piece");
    expect_lookup(high + 1, ctx_a, 1'b1, "upper 512G page in its piece");
    do_purge(make_action(SD_ADDR, bound - 1, 2, 1'b0, 1'b1, 32'(ctx_a.asid), 0, 1'b0), 2, latency);
    expect_lookup(plain, ctx_a, 1'b1, "4K page beside a range across 512G");
    expect_lookup(low, ctx_a, 1'b0, "lower 512G fragment of a straddle");
    expect_lookup(high, ctx_a, 1'b0, "upper 512G fragment of a straddle");
    end_test();
  endtask

  // ===========================================================================
  // Range that wraps at the top page number
  // ===========================================================================
  task automatic test_wrap_top();
    pt_wctx_t ctx_s57;
    vpn_t     top;
    int       latency;
    begin_test("wrap_top");
    pulse_flush();
    ctx_s57        = ctx_a;
    ctx_s57.s_mode = MODE_SV57;
    top            = '1;
    fill_page(top - 1, ctx_s57);
    fill_page(top, ctx_s57);
    fill_page('0, ctx_s57);
    fill_page(vpn_t'(1), ctx_s57);
    do_purge(make_action(SD_ADDR, top, 2, 1'b0, 1'b0, 0, 0, 1'b0), 1, latency);
    expect_lookup(top - 1, ctx_s57, 1'b1, "page below a range at the top");
    expect_lookup(vpn_t'(1), ctx_s57, 1'b1, "page 1 after a wrapping range");
    expect_lookup(top, ctx_s57, 1'b0, "top page of a wrapping range");
    expect_lookup('0, ctx_s57, 1'b0, "page 0 of a wrapping range");
    end_test();
  endtask

  // ===========================================================================
  // Parity error in a flop field
  // ===========================================================================
  // G is the flop flipped, because a non-fragment entry keeps its census class
  // without it and the running counts stay right after the entry is cleared
  task automatic flip_glb(input bit superpage, input int unsigned set);
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      if (!superpage && dut.u_array.small_valid_q[set][way]) begin
        dut.u_array.small_glb_q[set][way] = !dut.u_array.small_glb_q[set][way];
      end
    end
    for (int unsigned way = 0; way < L2_SP_WAYS - 1; way++) begin
      if (superpage && dut.u_array.sp_valid_q[set][way]) begin
        dut.u_array.sp_glb_q[set][way] = !dut.u_array.sp_glb_q[set][way];
      end
    end
  endtask

  task automatic test_flop_parity();
    vpn_t        vpn;
    int unsigned errors_before;
    begin_test("flop_parity");
    pulse_flush();
    vpn = page(REG_4K, 'h6_00ac);
    fill_page(vpn, ctx_a);
    settle();
    errors_before = err_count;
    flip_glb(1'b0, int'(vpn[7:0]));
    expect_lookup(vpn, ctx_a, 1'b0, "lookup of an entry with a flipped G flop");
    if (err_count == errors_before) begin
      fail("no parity error reported for a G flop");
    end else if (last_err.kind != ERR_L2_PARITY || last_err.info[0] != 1'b0
                 || last_err.info[15:8] != vpn[7:0]) begin
      fail($sformatf("G flop parity report %0d info %h", last_err.kind, last_err.info));
    end
    expect_lookup(vpn, ctx_a, 1'b1, "entry refilled after a G flop error");

    vpn = page(REG_2M, 'h2e << 9);
    fill_page(vpn, ctx_a);
    settle();
    errors_before = err_count;
    flip_glb(1'b1, 'h2e);
    expect_lookup(vpn, ctx_a, 1'b0, "lookup of a 2M entry with a flipped G flop");
    if (err_count == errors_before) begin
      fail("no parity error reported for a 2M G flop");
    end else if (last_err.kind != ERR_L2_PARITY || last_err.info[0] != 1'b1
                 || last_err.info[15:8] != 8'h2e) begin
      fail($sformatf("2M G flop parity report %0d info %h", last_err.kind, last_err.info));
    end
    expect_lookup(vpn, ctx_a, 1'b1, "2M entry refilled after a G flop error");

    if (HYP) begin
      vpn = page(REG_4K, 'h6_00ad);
      fill_page(vpn, ctx_v);
      settle();
      errors_before = err_count;
      flip_glb(1'b0, int'(vpn[7:0]));
      expect_lookup(vpn, ctx_v, 1'b0, "lookup of a guest entry with a flipped G flop");
      if (err_count == errors_before) begin
        fail("no parity error reported for a guest G flop");
      end
      expect_lookup(vpn, ctx_v, 1'b1, "guest entry refilled after a G flop error");
    end
    pulse_flush();
    end_test();
  endtask

  // ===========================================================================
  // GPA hash clear
  // ===========================================================================
  task automatic test_gpa();
    vpn_t ga;
    vpn_t gb;
    vpn_t gc;
    vpn_t gd;
    vpn_t big;
    vpn_t host;
    int   latency;
    begin_test("gpa");
    pulse_flush();
    ga   = page(REG_4K, 'h11);
    gb   = page(REG_4K, 'h22);
    gc   = page(REG_4K, 'h33);
    gd   = page(REG_4K, 'h45);
    big  = page(REG_GBIG, 'h18);
    host = page(REG_4K, 'h11);
    fill_page(ga, ctx_v);
    fill_page(gb, ctx_v);
    fill_page(gc, ctx_v);
    fill_page(gd, ctx_v);
    fill_page(big, ctx_v);
    fill_page(host, ctx_a);

    do_purge(make_action(SD_GPA, guest_page(ga) + 7, 1, 1'b1, 1'b0, 0, 32'(ctx_v.vmid), 1'b0), 1,
             latency);
    if (latency > 8) begin
      fail($sformatf("GPA action took %0d cycles", latency));
    end
    expect_lookup(gb, ctx_v, 1'b1, "guest page of another frame");
    expect_lookup(host, ctx_a, 1'b1, "V=0 page under a GPA action");
    expect_lookup(ga, ctx_v, 1'b0, "guest page of the frame");
    expect_lookup(big, ctx_v, 1'b0, "guest page with a large G-stage leaf");

    do_purge(make_action(SD_GPA, guest_page(gb) + 510, 4, 1'b1, 1'b0, 0, 32'(ctx_v.vmid), 1'b0), 1,
             latency);
    expect_lookup(gd, ctx_v, 1'b1, "guest page of an untouched frame");
    expect_lookup(gb, ctx_v, 1'b0, "first frame of a two-frame range");
    expect_lookup(gc, ctx_v, 1'b0, "second frame of a two-frame range");
    end_test();
  endtask

  // ===========================================================================
  // Flush and ALL
  // ===========================================================================
  task automatic test_flush();
    vpn_t     s_page;
    vpn_t     v_page;
    pt_wctx_t ctx_guest;
    int       latency;
    begin_test("flush_all");

    // The NATIVE build has no V=1 entry, so a second ASID stands in for the guest
    ctx_guest = HYP ? ctx_v : ctx_c;
    s_page = page(REG_4K, 'h9_0001);
    v_page = page(REG_2M, 'h9_0000);
    fill_page(s_page, ctx_a);
    fill_page(v_page, ctx_guest);
    do_purge(make_action(SD_ALL, '0, 0, 1'b0, 1'b0, 0, 0, 1'b0), 1, latency);
    if (latency > 4) begin
      fail($sformatf("S-scope ALL took %0d cycles", latency));
    end
    if (HYP) begin
      expect_lookup(v_page, ctx_v, 1'b1, "V=1 entry under an S-scope ALL");
    end
    expect_lookup(s_page, ctx_a, 1'b0, "V=0 entry under an S-scope ALL");
    fill_page(v_page, ctx_guest);
    do_purge(make_action(SD_ALL, '0, 0, 1'b0, 1'b0, 0, 0, 1'b1), 1, latency);
    expect_lookup(v_page, ctx_guest, 1'b0, "entry under ALL with every");
    fill_page(s_page, ctx_a);
    pulse_flush();
    expect_lookup(v_page, ctx_guest, 1'b0, "entry after a flush");
    expect_lookup(s_page, ctx_a, 1'b0, "entry after a flush");
    end_test();
  endtask

  // ===========================================================================
  // Parity
  // ===========================================================================
  task automatic test_parity();
    vpn_t        vpn;
    int unsigned errors_before;
    begin_test("parity");
    vpn = page(REG_4K, 'h6_00ab);
    fill_page(vpn, ctx_a);
    errors_before = err_count;
    corrupt_set(int'(vpn[7:0]));
    expect_lookup(vpn, ctx_a, 1'b0, "lookup of a corrupted entry");
    if (err_count == errors_before) begin
      fail("no parity error reported");
    end else if (last_err.kind != ERR_L2_PARITY || last_err.info[0] != 1'b0
                 || last_err.info[15:8] != vpn[7:0] || last_err.info[19:16] > 4'd7) begin
      fail($sformatf("parity report %0d info %h", last_err.kind, last_err.info));
    end
    expect_lookup(vpn, ctx_a, 1'b1, "refilled entry");

    vpn = page(REG_2M, 'h2d << 9);
    fill_page(vpn, ctx_a);
    errors_before = err_count;
    corrupt_sp_set('h2d);
    expect_lookup(vpn, ctx_a, 1'b0, "lookup of a corrupted 2M entry");
    if (err_count == errors_before) begin
      fail("no parity error reported for a 2M entry");
    end else if (last_err.info[0] != 1'b1 || last_err.info[15:8] != 8'h2d
                 || last_err.info[19:16] > 4'd2) begin
      fail($sformatf("2M parity report info %h", last_err.info));
    end
    expect_lookup(vpn, ctx_a, 1'b1, "refilled 2M entry");
    end_test();
  endtask

  // Errors found by one ADDR action leave in the order of its pages
  task automatic test_addr_parity_order();
    vpn_t        first;
    vpn_t        second;
    int unsigned first_set;
    int unsigned second_set;
    int          latency;
    begin_test("addr_parity_order");
    pulse_flush();
    first      = page(REG_2M, 'h12 << 9) + 9;
    second     = page(REG_2M, 'h13 << 9) + 4;
    first_set  = int'(first[14:9]);
    second_set = int'(second[14:9]);
    fill_page(first, ctx_a);
    fill_page(second, ctx_a);
    settle();

    corrupt_2m_set(first_set);
    corrupt_2m_set(second_set);
    err_log.delete();
    do_purge(make_action(SD_ADDR, page(REG_2M, ('h13 << 9) - 1), 2, 1'b0, 1'b0, 0, 0, 1'b0), 1,
             latency);
    tick(4);

    if (err_log.size() != 2) begin
      fail($sformatf("%0d errors reported, expected 2", err_log.size()));
    end
    foreach (err_log[i]) begin
      if (err_log[i].kind != ERR_L2_PARITY || err_log[i].info[0] != 1'b1
          || err_log[i].info[19:16] > 4'd2) begin
        fail($sformatf("error %0d kind %0d info %h", i, err_log[i].kind, err_log[i].info));
      end
    end
    if (err_log.size() == 2 && (err_log[0].info[15:8] != 8'(first_set)
                                || err_log[1].info[15:8] != 8'(second_set))) begin
      fail($sformatf("parity errors reported for sets %h then %h, expected %h then %h",
                     err_log[0].info[15:8], err_log[1].info[15:8], 8'(first_set), 8'(second_set)));
    end

    expect_lookup(first, ctx_a, 1'b0, "first 2M page after the purge");
    expect_lookup(second, ctx_a, 1'b0, "second 2M page after the purge");
    end_test();
  endtask

  // ===========================================================================
  // Faults reach the waiters they concern
  // ===========================================================================
  task automatic test_faults();
    vpn_t   vpn;
    longint taken_cycle;
    begin_test("faults");
    vpn         = page(REG_FAULT_AD, 'h10);
    walker_auto = 1'b0;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    wait_walks(1);
    send(make_req(0, 0, vpn, ACC_FETCH, 1'b0, ctx_a));
    send(make_req(1, 1, vpn, ACC_LOAD, 1'b0, ctx_a));
    tick(8);
    release_walk(0, taken_cycle);
    wait_answer(1, 0);
    wait_answer(1, 1);
    wait_answer(0, 0);
    if (answer[1][0].result != RES_FAULT || answer[1][1].result != RES_FAULT) begin
      fail("access-dependent fault not given to the loads");
    end
    if (answer[0][0].result != RES_RETRY) begin
      fail("access-dependent fault of a load not turned into a retry for a fetch");
    end

    vpn = page(REG_FAULT, 'h20);
    send(make_req(1, 0, vpn, ACC_STORE, 1'b0, ctx_a));
    wait_walks(1);
    send(make_req(0, 0, vpn, ACC_FETCH, 1'b0, ctx_a));
    tick(8);
    release_walk(0, taken_cycle);
    wait_answer(1, 0);
    wait_answer(0, 0);
    if (answer[1][0].result != RES_FAULT || answer[0][0].result != RES_FAULT) begin
      fail("access-independent fault not given to every waiter");
    end

    vpn = page(REG_4K, 'h30);
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    send(make_req(0, 0, vpn, ACC_FETCH, 1'b0, ctx_a));
    wait_walks(1);
    tick(8);
    walker_retry_pct = 100;
    walker_auto      = 1'b1;
    wait_answer(1, 0);
    wait_answer(0, 0);
    walker_retry_pct = 0;
    if (answer[1][0].result != RES_RETRY || answer[0][0].result != RES_RETRY) begin
      fail("walker retry not given to every waiter");
    end
    end_test();
  endtask

  // ===========================================================================
  // Hold, drained and busy
  // ===========================================================================
  task automatic test_hold();
    vpn_t   first;
    vpn_t   second;
    longint taken_cycle;
    begin_test("hold");
    first       = page(REG_4K, 'hd_0001);
    second      = page(REG_4K, 'hd_0002);
    walker_auto = 1'b0;
    send(make_req(1, 0, first, ACC_LOAD, 1'b0, ctx_a));
    wait_walks(1);
    tick(2);
    if (!drained || !busy) begin
      fail("a miss waiting on its walk must be drained and busy");
    end
    hold = 1'b1;
    send(make_req(1, 1, second, ACC_LOAD, 1'b0, ctx_a));
    tick(20);
    if (open_id[1][1]) begin
      fail("miss accepted under hold");
    end
    release_walk(0, taken_cycle);
    wait_answer(1, 0);
    if (answer[1][0].result != RES_LEAF) begin
      fail("fill under hold not answered");
    end
    tick(4);
    if (walk_q.size() != 0) begin
      fail("walk asked for under hold");
    end
    hold = 1'b0;
    wait_walks(1);
    release_walk(0, taken_cycle);
    wait_answer(1, 1);
    walker_auto = 1'b1;
    tick(4);
    if (busy || !drained) begin
      fail("idle slice busy or not drained");
    end
    end_test();
  endtask

  // ===========================================================================
  // Window of ADDR actions over a walk in flight
  // ===========================================================================
  // One window with a single ADDR action, opened while the walk of the miss on
  // port 1 id 0 is held; the walk answers only after the hold has fallen
  task automatic addr_window(input pt_action_t action);
    int          latency;
    int unsigned waited;
    hold = 1'b1;
    tick();
    bump();
    waited = 0;
    while (!drained && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    do_purge(action, 1, latency);
    hold = 1'b0;
    tick(6);
    walker_auto = 1'b1;
    wait_answer(1, 0);
  endtask

  // A kept result answers the miss after one walk. A discarded one is walked
  // again, either by the slice itself or by the miss that its retry answer
  // sends back, so the miss ends with the same result after two walks.
  task automatic expect_window_walks(input vpn_t vpn, input pt_wctx_t ctx, input pt_action_t action,
                                     input bit kept, input pt_result_e result, input string what);
    pt_result_e  final_result;
    int          latency;
    int unsigned walks_before;
    int unsigned count;
    walks_before = walks;
    walker_auto  = 1'b0;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx));
    wait_walks(1);
    addr_window(action);
    settle();
    final_result = answer[1][0].result;
    if (!kept && final_result == RES_RETRY && walks - walks_before == 1) begin
      lookup(1, 0, vpn, ACC_LOAD, 1'b0, ctx, final_result, latency);
    end
    count = walks - walks_before;
    if (final_result != result) begin
      fail($sformatf("%s: answered %0d", what, final_result));
    end
    if (count != (kept ? 1 : 2)) begin
      fail($sformatf("%s: %0d walks, expected %0d", what, count, kept ? 1 : 2));
    end
  endtask

  task automatic test_window_scope();
    pt_wctx_t   ctx_s57;
    pt_action_t action;
    vpn_t       vpn;
    vpn_t       far;
    begin_test("window_scope");
    pulse_flush();
    far    = page(REG_2M, 'he_0040);
    action = make_action(SD_ADDR, far, 1, 1'b0, 1'b1, 32'(ctx_a.asid), 0, 1'b0);

    // A 4 KiB leaf that the action misses is written and answered
    vpn = page(REG_4K, 'he_0001);
    expect_window_walks(vpn, ctx_a, action, 1'b1, RES_LEAF, "4 KiB leaf beside the action");
    expect_lookup(vpn, ctx_a, 1'b1, "kept 4 KiB leaf");

    // A leaf under an action on its own page is walked again
    vpn = page(REG_4K, 'he_0002);
    expect_window_walks(vpn, ctx_a, make_action(SD_ADDR, vpn, 1, 1'b0, 1'b1, 32'(ctx_a.asid), 0,
                                                1'b0), 1'b0, RES_LEAF, "4 KiB leaf under the action");

    // A fault of such a walk is dropped even where the action misses its page
    vpn = page(REG_FAULT, 'he_0003);
    expect_window_walks(vpn, ctx_a, action, 1'b0, RES_FAULT, "fault beside the action");

    // A 256 TiB leaf is kept when the action lies in another 256 TiB region
    huge_on        = 1'b1;
    huge_base      = vpn_t'(1) << HUGE_SHIFT;
    ctx_s57        = ctx_a;
    ctx_s57.s_mode = MODE_SV57;
    vpn            = huge_base + 'h15;
    expect_window_walks(vpn, ctx_s57, action, 1'b1, RES_LEAF, "256 TiB leaf beside the action");
    huge_on = 1'b0;
    pulse_flush();
    end_test();
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  vpn_t pool[$];

  task automatic build_pool();
    pool.delete();
    for (int unsigned i = 0; i < 12; i++) begin
      pool.push_back(page(REG_4K, 'h8_0000 + i * 'h101));
    end
    pool.push_back(page(REG_4K, 'h8_0000 + 'h100));
    pool.push_back(page(REG_2M, 'h8_0000));
    pool.push_back(page(REG_2M, 'h8_0200));
    pool.push_back(page(REG_1G, 'h4_0000));
    pool.push_back(page(REG_512G, 'h8_0000));
    pool.push_back(page(REG_512G, 'h8_4000));
    pool.push_back(page(REG_GLOBAL, 'h8_0011));
    pool.push_back(page(REG_FAULT, 'h8_0000));
    pool.push_back(page(REG_FAULT_AD, 'h8_0000));
    pool.push_back(page(REG_GBIG, 'h8_0000));
  endtask

  function automatic vpn_t pick_page();
    return pool[$urandom_range(pool.size()-1)] + vpn_t'($urandom_range(3));
  endfunction

  function automatic pt_wctx_t random_ctx();
    if (!HYP) begin
      return $urandom_range(1) ? ctx_a : ctx_b;
    end
    unique case ($urandom_range(
        4
    ))
      0:       return ctx_a;
      1:       return ctx_b;
      2:       return ctx_v;
      3:       return ctx_vb;
      default: return ctx_w;
    endcase
  endfunction

  task automatic random_traffic(input int unsigned cycles, input int unsigned rate);
    for (int unsigned n = 0; n < cycles; n++) begin
      for (int unsigned port = 0; port < 2; port++) begin
        for (int unsigned id = 0; id < L1_MISSES; id++) begin
          if (!in_use[port][id] && $urandom_range(99) < rate) begin
            req_t       req;
            pt_access_e access;
            access = port == 0 ? ACC_FETCH : pt_access_e'($urandom_range(2, 1));
            req    = make_req(port, id, pick_page(), access, 1'b0, random_ctx());
            req.must_walk = $urandom_range(19) == 0;
            req.priv_u = 1'($urandom_range(1));
            req.hlvx = port == 1 && $urandom_range(7) == 0;
            send(req);
          end
        end
      end
      tick();
    end
  endtask

  // A quiesce window as the agent runs it: hold, bump, drain, purge, release
  task automatic random_windows(input int unsigned cycles);
    int unsigned elapsed;
    int          latency;
    elapsed = 0;
    while (elapsed < cycles) begin
      int unsigned gap;
      int unsigned waited;
      int unsigned choice;
      pt_action_t  action;
      gap = $urandom_range(600, 100);
      tick(gap);
      elapsed += gap;
      hold = 1'b1;
      tick();
      epoch_bump = 1'b1;
      tick();
      epoch_bump = 1'b0;
      waited     = 0;
      while (!drained && waited < WAIT_LIMIT) begin
        tick();
        waited++;
      end
      action = make_action(SD_ALL, '0, 0, 1'b0, 1'b0, 0, 0, 1'b0);
      choice = $urandom_range(7);
      if (!HYP && (choice == 4 || choice == 5)) begin
        choice = 6;
      end
      unique case (choice)
        0, 1, 2: begin
          action       = make_action(SD_ADDR, pick_page(), 1, 1'b0, 1'b0, 0, 0, 1'b0);
          action.pages = 10'($urandom_range(8, 1));
        end
        3:       action = make_action(SD_ASID, '0, 0, 1'b0, 1'b0, 32'(ctx_a.asid), 0, 1'b0);
        4: begin
          action      = make_action(SD_GPA, guest_page(pool[0]), 1, 1'b1, 1'b0, 0, 0, 1'b0);
          action.vmid = ctx_v.vmid;
        end
        5:       action = make_action(SD_VMID, '0, 0, 1'b1, 1'b0, 0, 32'(ctx_w.vmid), 1'b0);
        default: ;
      endcase
      if (choice == 7) begin
        pulse_flush();
      end else begin
        do_purge(action, choice, latency);
      end
      hold = 1'b0;
      elapsed += waited + 4;
    end
  endtask

  task automatic test_random(input int unsigned cycles);
    int unsigned walks_before;
    int unsigned answers_before;
    int unsigned retries_before;
    begin_test("random");
    walks_before   = walks;
    answers_before = answers;
    retries_before = retries;
    build_pool();
    walker_auto      = 1'b1;
    walker_min_delay = 1;
    walker_max_delay = 30;
    walker_retry_pct = 10;
    walker_ready_pct = 70;
    fork
      random_traffic(cycles, 30);
      random_windows(cycles);
    join
    settle();
    for (int unsigned port = 0; port < 2; port++) begin
      for (int unsigned id = 0; id < L1_MISSES; id++) begin
        if (in_use[port][id]) begin
          fail($sformatf("port %0d id %0d never answered", port, id));
        end
      end
    end
    if (!drained) begin
      fail("not drained at the end");
    end
    $display("random: %0d answers, %0d retries, %0d walks", answers - answers_before,
             retries - retries_before, walks - walks_before);
    walker_retry_pct = 0;
    walker_ready_pct = 100;
    walker_min_delay = 2;
    walker_max_delay = 6;
    end_test();
  endtask

  // ===========================================================================
  // Reset in mid-traffic and an access in the first cycle after it
  // ===========================================================================
  task automatic test_reset();
    req_t   req;
    longint released;
    begin_test("reset");
    build_pool();
    walker_ready_pct = 80;
    random_traffic(150, 40);
    apply_reset();
    req            = make_req(1, 0, page(REG_4K, 'hc_0001), ACC_LOAD, 1'b0, ctx_a);
    in_use[1][0]   = 1'b1;
    answered[1][0] = 1'b0;
    drive_req[1]   = req;
    drive_valid[1] = 1'b1;
    taken[1]       = 1'b0;
    live_next      = csr_of(req.ctx, live_next);
    dmiss_valid    = 1'b1;
    dmiss          = to_miss(req);
    rst_n          = 1'b1;
    released       = cycle;
    wait_answer(1, 0);
    if (accept_cycle[1][0] > released + 1) begin
      fail("first miss after reset taken late");
    end
    if (answer[1][0].result != RES_LEAF) begin
      fail("first miss after reset not answered with its leaf");
    end
    expect_lookup(page(REG_4K, 'hc_0001), ctx_a, 1'b1, "page filled after reset");
    random_traffic(300, 40);
    settle();
    walker_ready_pct = 100;
    end_test();
  endtask

  // ===========================================================================
  // Misses of an earlier context
  // ===========================================================================
  // The hart's registers move to other roots under the same ASID and VMID
  function automatic pt_wctx_t moved(input pt_wctx_t ctx, input bit g_stage);
    pt_wctx_t m;
    m = ctx;
    if (g_stage) begin
      m.g_root = ctx.g_root ^ PPN_W'(32'h100);
    end else begin
      m.s_root = ctx.s_root ^ PPN_W'(32'h100);
    end
    return m;
  endfunction

  // One walk held, the registers changed when its answer is offered, so that
  // S4 of the fill comes three cycles after the change
  task automatic fill_across_change(input vpn_t vpn, input pt_wctx_t ctx, input pt_wctx_t now,
                                    input bit change_back);
    walker_auto = 1'b0;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx));
    wait_walks(1);
    live_force       = csr_of(now, live_csr);
    change_on_answer = 1'b1;
    release_index    = 0;
    while (change_on_answer) begin
      tick();
    end
    if (change_back) begin
      tick();
      live_forced = 1'b0;
    end
    wait_answer(1, 0);
    walker_auto = 1'b1;
    if (answer[1][0].result != RES_LEAF) begin
      fail("miss of a changed context not answered with its leaf");
    end
  endtask

  task automatic test_context_change();
    vpn_t        vpn;
    int unsigned walks_before;
    begin_test("context_change");

    // V=0: the satp root moves, the fill answers and is not written
    vpn = page(REG_4K, 'h9_1001);
    fill_across_change(vpn, ctx_a, moved(ctx_a, 1'b0), 1'b0);
    expect_lookup(vpn, ctx_a, 1'b0, "fill of a changed context was written");
    live_forced = 1'b0;
    fill_page(vpn, ctx_a);
    expect_lookup(vpn, ctx_a, 1'b1, "fill of the live context was not written");

    // Superpage array too
    vpn = page(REG_2M, 'h9_1200);
    fill_across_change(vpn, ctx_a, moved(ctx_a, 1'b0), 1'b0);
    expect_lookup(vpn, ctx_a, 1'b0, "2 MiB fill of a changed context was written");
    live_forced = 1'b0;

    // A dirty upgrade of a page already held is not written either
    vpn = page(REG_4K, 'h9_1002);
    fill_page(vpn, ctx_a);
    walker_auto = 1'b0;
    send(make_req(1, 0, vpn, ACC_STORE, 1'b1, ctx_a));
    wait_walks(1);
    live_force  = csr_of(moved(ctx_a, 1'b0), live_csr);
    live_forced = 1'b1;
    release_index = 0;
    wait_answer(1, 0);
    walker_auto = 1'b1;
    live_forced = 1'b0;
    walks_before = walks;
    send(make_req(1, 0, vpn, ACC_LOAD, 1'b0, ctx_a));
    wait_answer(1, 0);
    if (walks != walks_before || answer[1][0].entry.perm.d) begin
      fail("upgrade of a changed context overwrote the entry");
    end

    // Change and change back: answered, written or not
    vpn = page(REG_4K, 'h9_1003);
    fill_across_change(vpn, ctx_a, moved(ctx_a, 1'b0), 1'b1);

    // V=1: hgatp moves under the same VMID
    if (HYP) begin
      vpn = page(REG_4K, 'h9_1004);
      fill_across_change(vpn, ctx_v, moved(ctx_v, 1'b1), 1'b0);
      expect_lookup(vpn, ctx_v, 1'b0, "V=1 fill of a changed context was written");
      live_forced = 1'b0;
    end
    settle();
    end_test();
  endtask

  // ===========================================================================
  // Flop-wide clears in the cycle of an S2 read
  // ===========================================================================
  // A lookup of an entry is sent and, after a delay that is swept across the
  // lookup's S2 cycle, an action whose flop-wide clear drops that entry. The
  // answer is checked whichever way it goes, and the S2 select monitor checks
  // the valid bits.
  task automatic test_clear_beside_read();
    vpn_t frag_page;
    vpn_t guest;
    vpn_t other;
    int   latency;
    begin_test("clear_beside_read");
    pulse_flush();
    frag_page = page(REG_512G, 'h2_3456);
    guest     = page(REG_4K, 'h61);
    other     = page(REG_4K, 'h5_0000);

    // Probe clear of a page whose set a lookup of its neighbour reads
    for (int unsigned delay = 0; delay < 16; delay++) begin
      fill_page(other, ctx_a);
      fill_page(other + vpn_t'(L2_SETS), ctx_a);
      fork
        do_purge(make_action(SD_ADDR, other, 1, 1'b0, 1'b0, 0, 0, 1'b0), 1, latency);
        begin
          tick(delay);
          send(make_req(1, 0, other + vpn_t'(L2_SETS), ACC_LOAD, 1'b0, ctx_a));
        end
      join
      wait_answer(1, 0);
      settle();
    end

    for (int unsigned delay = 0; delay < 10; delay++) begin
      fill_page(frag_page, ctx_a);
      send(make_req(1, 0, frag_page, ACC_LOAD, 1'b0, ctx_a));
      tick(delay);
      do_purge(make_action(SD_ADDR, other, 1, 1'b0, 1'b0, 0, 0, 1'b0), 1, latency);
      wait_answer(1, 0);
      settle();
    end
    if (HYP) begin
      for (int unsigned delay = 0; delay < 10; delay++) begin
        fill_page(guest, ctx_v);
        send(make_req(1, 0, guest, ACC_LOAD, 1'b0, ctx_v));
        tick(delay);
        do_purge(make_action(SD_GPA, guest_page(guest), 1, 1'b1, 1'b0, 0, 32'(ctx_v.vmid), 1'b0), 1,
                 latency);
        wait_answer(1, 0);
        settle();
      end
    end
    end_test();
  endtask

  // ===========================================================================
  // S2 select of the valid bits
  // ===========================================================================
  // The valid bits registered for S3 must equal the flops at the sets selected
  // in S2 once the edge has applied that cycle's write and clears. They are
  // registered in every cycle, so the check is made whether or not S2 reads.
  // The corners count cycles whose selected bits are changed by each cause.
  typedef enum int unsigned {
    CORNER_FILL,
    CORNER_CLEAR,
    CORNER_FRAG,
    CORNER_GPA,
    CORNERS
  } corner_e;

  localparam string CornerName[CORNERS] = '{
      "fill in S4 to the set selected in S2",
      "single-set clear of a valid entry selected in S2",
      "fragment clear of a valid entry selected in S2",
      "guest address clear of a valid entry selected in S2"
  };

  logic                                select_armed;
  logic   [   pt_l2tlb_pkg::SET_W-1:0] select_set;
  logic   [pt_l2tlb_pkg::SP_SET_W-1:0] select_mid_set;
  logic   [pt_l2tlb_pkg::SP_SET_W-1:0] select_big_set;
  longint                              select_mismatches;
  longint                              corner_count      [CORNERS];
  longint                              corner_read_count [CORNERS];

  initial begin
    select_armed      = 1'b0;
    select_mismatches = 0;
    for (int unsigned corner = 0; corner < CORNERS; corner++) begin
      corner_count[corner]      = 0;
      corner_read_count[corner] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && select_armed) begin
      for (int unsigned way = 0; way < pt_l2tlb_pkg::ALL_WAYS; way++) begin
        logic flop;
        if (way < L2_WAYS) begin
          flop = dut.u_array.small_valid_q[select_set][way];
        end else if (way == pt_l2tlb_pkg::BIG_INDEX) begin
          flop = dut.u_array.sp_valid_q[select_big_set][way-L2_WAYS];
        end else begin
          flop = dut.u_array.sp_valid_q[select_mid_set][way-L2_WAYS];
        end
        if (dut.u_array.s3_valid_q[way] !== flop) begin
          select_mismatches++;
          fail($sformatf("S3 valid bit of way %0d differs from its flop", way));
        end
      end
    end

    select_armed   = rst_n;
    select_set     = dut.u_array.rd_set_i;
    select_mid_set = dut.u_array.rd_mid_set_i;
    select_big_set = dut.u_array.rd_big_set_i;

    if (rst_n) begin
      logic only_frag;
      logic only_gpa;
      logic reached[CORNERS];
      only_frag = dut.u_array.frag_clear_i && !dut.u_array.gpa_clear_i && !dut.u_array.flush_i
                  && !dut.u_array.all_clear_i && !dut.u_array.s_clear_i;
      only_gpa  = dut.u_array.gpa_clear_i && !dut.u_array.frag_clear_i && !dut.u_array.flush_i
                  && !dut.u_array.all_clear_i && !dut.u_array.s_clear_i;
      for (int unsigned corner = 0; corner < CORNERS; corner++) begin
        reached[corner] = 1'b0;
      end
      for (int unsigned way = 0; way < pt_l2tlb_pkg::ALL_WAYS; way++) begin
        logic here;
        logic single;
        logic dropped;
        here    = dut.u_array.rd_here[way];
        single  = here && dut.u_array.clear_i[way];
        dropped = dut.u_array.rd_valid[way] && !dut.u_array.s3_valid_d[way];
        reached[CORNER_FILL] |= here && dut.u_array.wr_onehot[way];
        reached[CORNER_CLEAR] |= single && dut.u_array.rd_valid[way];
        reached[CORNER_FRAG] |= only_frag && dropped && !single;
        reached[CORNER_GPA] |= only_gpa && dropped && !single;
      end
      for (int unsigned corner = 0; corner < CORNERS; corner++) begin
        if (reached[corner]) begin
          corner_count[corner]++;
          if (dut.u_array.rd_valid_i) corner_read_count[corner]++;
        end
      end
    end
  end

  // Every corner must have been reached by the tests before it
  task automatic test_select_corners();
    begin_test("select_corners");
    for (int unsigned corner = 0; corner < CORNERS; corner++) begin
      logic unmet;
      $display("select corner %0d: %0d cycles, %0d with a read (%s)", corner, corner_count[corner],
               corner_read_count[corner], CornerName[corner]);
      // A write never meets an S2 read, so the fill corner is counted without one
      unmet = corner == CORNER_FILL ? corner_count[corner] == 0 : corner_read_count[corner] == 0;
      if (unmet && (HYP || corner != CORNER_GPA)) begin
        fail($sformatf("corner not reached: %s", CornerName[corner]));
      end
    end
    if (select_mismatches != 0) begin
      fail($sformatf("%0d S3 valid bits differed from their flops", select_mismatches));
    end
    end_test();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    debug            = $test$plusargs("debug");
    passed           = 0;
    failed           = 0;
    cycle            = 0;
    retries          = 0;
    walks            = 0;
    answers          = 0;
    rsp_count        = 0;
    err_count        = 0;
    walker_auto      = 1'b1;
    walker_min_delay = 2;
    walker_max_delay = 6;
    walker_retry_pct = 0;
    walker_ready_pct = 100;
    release_index    = -1;
    rsp_driving      = 1'b0;
    rsp_credits      = WALK_RSP_BUF;
    rsp_credit_q     = 1'b0;
    credits_back     = 0;
    epoch_count      = 0;
    walk_seen_q      = 1'b0;
    done_seen        = '0;
    test_name        = "reset";
    imiss_valid      = 1'b0;
    dmiss_valid      = 1'b0;
    imiss            = '0;
    dmiss            = '0;
    walk_ready       = 1'b1;
    walk_rsp_valid   = 1'b0;
    walk_rsp         = '0;
    hold             = 1'b0;
    epoch_bump       = 1'b0;
    flush            = 1'b0;
    purge_valid      = 1'b0;
    purge            = '0;
    live_forced      = 1'b0;
    huge_on          = 1'b0;
    huge_base        = '0;
    change_on_answer = 1'b0;
    live_force       = '0;
    live_next        = '0;
    ctx_a            = make_ctx(1'b0, 1, 0);
    ctx_b            = make_ctx(1'b0, 2, 0);
    ctx_c            = make_ctx(1'b0, 3, 0);
    ctx_v            = make_ctx(1'b1, 1, 5);
    ctx_w            = make_ctx(1'b1, 1, 6);
    ctx_vb           = make_ctx(1'b1, 1, 5);
    ctx_vb.s_mode    = MODE_BARE;
    for (int unsigned port = 0; port < 2; port++) begin
      drive_valid[port] = 1'b0;
      for (int unsigned id = 0; id < L1_MISSES; id++) begin
        open_id[port][id] = 1'b0;
        in_use[port][id]  = 1'b0;
      end
    end

    rst_n = 1'b0;
    tick(4);
    rst_n = 1'b1;
    tick(2);

    test_hit_latency();
    test_page_sizes();
    test_merge();
    test_must_walk();
    test_full_mshrs();
    test_fill_then_lookup();
    test_fill_pair();
    test_replacement(200);
    test_touch_before_fill();
    test_dirty_upgrade();
    test_stale();
    test_rsp_buffer();
    test_rsp_stale_held();
    test_epoch_count();
    test_addr_probe();
    test_sweep();
    test_addr_burst();
    test_addr_burst_superpages();
    test_sp_lookup_race();
    test_addr_high_sets();
    if (HYP) begin
      test_fill_beside_other_context();
      test_gpa();
      test_gpa_meets_addr();
      test_vs_bare();
      test_guest_tag_width();
      test_tag_top_bits();
      test_huge_gpa();
    end
    test_huge_leaf();
    test_whole_leaf_fill();
    test_straddle_512g();
    test_wrap_top();
    test_flush();
    test_parity();
    test_flop_parity();
    test_addr_parity_order();
    test_faults();
    test_hold();
    test_window_scope();
    test_context_change();
    if (!$value$plusargs("random_cycles=%d", random_cycles)) begin
      random_cycles = 6000;
    end
    test_random(random_cycles);
    test_reset();
    test_clear_beside_read();
    test_select_corners();

    if (failed != 0) begin
      $fatal(1, "%0d passed, %0d failed", passed, failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // ===========================================================================
  // Cycle watchdog
  // ===========================================================================
  always @(posedge clk) begin
    if (cycle > longint'(MAX_CYCLES)) begin
      $display("ERROR watchdog: %0d cycles in %s", MAX_CYCLES, test_name);
      $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
    end
  end

endmodule
