// =============================================================================
// tb_l1tlb.sv : self-checking unit testbench of pt_l1tlb
// =============================================================================

module tb_l1tlb
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import tb_l1tlb_model_pkg::*;
#(
    // DTLB size by default; the ITLB size is run with ENTRIES=32
    parameter int unsigned ENTRIES = DTLB_ENTRIES
);

  // verilog_format: off
  localparam int unsigned MAX_AGE  = 20000;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned L2_QUEUE = 16;
  // verilog_format: on

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================
  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;

  logic                           req_valid = 1'b0;
  logic                           req_ready;
  pt_xlate_req_t                  req = '0;
  pt_hart_ctx_t                   csr = '0;
  pt_hart_ctx_t                   live_csr = '0;
  logic                           rsp_valid;
  pt_xlate_rsp_t                  rsp;
  logic                           miss_valid;
  logic                           miss_ready = 1'b0;
  pt_miss_req_t                   miss;
  logic                           fill_valid = 1'b0;
  pt_fill_t                       fill = '0;
  logic                           hold = 1'b0;
  logic                           epoch_bump = 1'b0;
  logic                           flush = 1'b0;
  logic                           drained;
  logic                           busy;
  logic                           starving;
  logic                           purge_valid = 1'b0;
  logic                           purge_ready;
  pt_purge_t                      purge = '0;
  logic          [AGENT_FIFO-1:0] purge_done;
  logic                           err_valid;
  pt_err_t                        err;

  always #5 clk = ~clk;

  // The hart's registers as the top registers them, unless a test sets them
  bit                             live_forced = 1'b0;
  pt_hart_ctx_t                   live_force = '0;

  always @(posedge clk) begin
    live_csr       <= '0;
    live_csr.satp  <= live_forced ? live_force.satp : csr.satp;
    live_csr.vsatp <= live_forced ? live_force.vsatp : csr.vsatp;
    live_csr.hgatp <= live_forced ? live_force.hgatp : csr.hgatp;
  end

  pt_l1tlb #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_i        (req),
      .csr_i        (csr),
      .live_csr_i   (live_csr),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .miss_valid_o (miss_valid),
      .miss_ready_i (miss_ready),
      .miss_o       (miss),
      .fill_valid_i (fill_valid),
      .fill_i       (fill),
      .hold_i       (hold),
      .epoch_bump_i (epoch_bump),
      .flush_i      (flush),
      .drained_o    (drained),
      .busy_o       (busy),
      .starving_o   (starving),
      .purge_valid_i(purge_valid),
      .purge_ready_o(purge_ready),
      .purge_i      (purge),
      .purge_done_o (purge_done),
      .err_valid_o  (err_valid),
      .err_o        (err)
  );

  // ===========================================================================
  // Replacement reference: the flat tree, touched as the array's tree
  // ===========================================================================
  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  logic        [INDEX_W-1:0] ref_victim;
  int unsigned               victim_checks = 0;
  int unsigned               victim_fills = 0;

  pt_plru_tree #(
      .N(ENTRIES)
  ) u_ref_plru (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .touch_valid_i(dut.u_array.u_plru.touch_valid_i),
      .touch_index_i(dut.u_array.u_plru.touch_index_i),
      .victim_o     (ref_victim)
  );

  always @(negedge clk) begin
    if (rst_n) begin
      victim_checks++;
      if (dut.u_array.plru_victim != ref_victim
          || dut.u_array.plru_onehot != ENTRIES'(1) << ref_victim) begin
        fail($sformatf(
             "victim %0d, one-hot %h, the flat tree gives %0d",
             dut.u_array.plru_victim,
             dut.u_array.plru_onehot,
             ref_victim
             ));
      end
      if (dut.u_array.write && dut.u_array.write_select == ENTRIES'(1) << ref_victim
          && dut.u_array.overlap == '0 && dut.u_array.valid_q == '1) begin
        victim_fills++;
      end
    end
  end

  // Random touches in every cycle on a second pair, the victim often among them
  logic                          side_touch = 1'b0;
  logic            [INDEX_W-1:0] side_index = '0;
  logic            [INDEX_W-1:0] side_victim;
  logic            [ENTRIES-1:0] side_onehot;
  logic            [INDEX_W-1:0] side_ref;
  longint unsigned               side_state = 64'h2545_F491_4F6C_DD1D;
  int unsigned                   side_checks = 0;

  pt_plru_tree_reg #(
      .N(ENTRIES)
  ) u_side_plru (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .touch_valid_i  (side_touch),
      .touch_index_i  (side_index),
      .victim_o       (side_victim),
      .victim_onehot_o(side_onehot)
  );

  pt_plru_tree #(
      .N(ENTRIES)
  ) u_side_ref (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .touch_valid_i(side_touch),
      .touch_index_i(side_index),
      .victim_o     (side_ref)
  );

  always @(negedge clk) begin
    if (rst_n) begin
      side_checks++;
      if (side_victim != side_ref || side_onehot != ENTRIES'(1) << side_ref) begin
        fail($sformatf(
             "random touches: victim %0d, one-hot %h, the flat tree gives %0d",
             side_victim,
             side_onehot,
             side_ref
             ));
      end
    end
    side_state ^= side_state << 13;
    side_state ^= side_state >> 7;
    side_state ^= side_state << 17;
    side_touch = side_state[1:0] != 2'd0;
    side_index = side_state[3:2] == 2'd0 ? side_ref : INDEX_W'(side_state[31:8] % ENTRIES);
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned test_errors;
  string       test_name;

  task automatic fail(input string what);
    errors++;
    if (errors < 40) begin
      $display("ERROR cycle %0d [%s]: %s", cycle, test_name, what);
    end
  endtask

  task automatic test_begin(input string name);
    test_name   = name;
    test_errors = errors;
  endtask

  task automatic test_end();
    if (errors == test_errors) begin
      passed++;
      $display("PASS %s (cycle %0d)", test_name, cycle);
    end else begin
      failed++;
      $display("FAIL %s (cycle %0d)", test_name, cycle);
    end
  endtask

  // ===========================================================================
  // Requests in flight
  // ===========================================================================
  bit            pending          [L1_TAGS];
  tb_req_t       pending_req      [L1_TAGS];
  pt_xlate_rsp_t pending_expect   [L1_TAGS];
  int unsigned   pending_version  [L1_TAGS];
  int unsigned   pending_cycle    [L1_TAGS];
  int unsigned   answered = 0;
  int unsigned   hits_on_time = 0;

  // Answer set by a directed case, for a request of tables the model lacks
  bit            expect_forced    [L1_TAGS];
  pt_xlate_rsp_t expect_force     [L1_TAGS];

  // Answer log for order checks
  int unsigned   rsp_log_tag      [      $];
  int unsigned   rsp_log_cycle    [      $];

  // ===========================================================================
  // Model of the L2 side
  // ===========================================================================
  typedef struct {
    bit           valid;
    pt_miss_req_t miss;
    int unsigned  due;
    int unsigned  shown;
  } tb_l2_t;

  // Misses taken at a rising edge, with the first cycle each was shown
  pt_miss_req_t inbox_miss              [         $];
  int unsigned  inbox_shown             [         $];
  int           miss_shown = -1;
  int           last_miss_shown = -1;
  bit           fill_owner_due = 1'b0;
  int           fill_map = -1;
  bit           fill_dirtied = 1'b0;
  bit           fill_live = 1'b0;
  pt_miss_req_t fill_owner_miss;

  tb_l2_t       l2_queue                [  L2_QUEUE];
  int unsigned  l2_delay_max = 20;
  int unsigned  l2_retry_pct = 8;
  int unsigned  l2_ready_pct = 80;
  bit           l2_hold_answers = 1'b0;
  int           force_dep_fault = -1;
  int unsigned  miss_count = 0;
  pt_miss_req_t last_miss;
  int           last_bump_cycle = -1;

  // Leaf of the live tables for one page, given to the plain misses of the
  // live context or, as an L2 entry of that context would be, to those of a
  // context that is gone. Must-walk misses walk their own tables.
  bit              live_leaf_on = 1'b0;
  bit              live_leaf_gone = 1'b0;
  longint unsigned live_leaf_vpn = 0;
  longint unsigned live_leaf_ppn = 0;
  pt_perm_t        live_leaf_perm = '0;
  bit              l2_hold_gone = 1'b0;

  // ===========================================================================
  // Monitor: every handshake at the clock edge
  // ===========================================================================
  int           expect_owner_cycle = -1;
  pt_miss_req_t expect_owner_miss;
  int unsigned  owner_checks = 0;
  bit           monitor_on = 1'b0;
  int           done_due                [AGENT_FIFO];
  bit           errors_expected = 1'b0;
  int unsigned  errors_seen = 0;

  initial begin
    for (int unsigned tag = 0; tag < AGENT_FIFO; tag++) begin
      done_due[tag] = -1;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog: cycle limit reached in [%s]", test_name);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
    if (rst_n && monitor_on) begin
      // Misses and stale marks
      if (epoch_bump) begin
        last_bump_cycle = int'(cycle);
      end
      if (miss_valid && miss_shown < 0) begin
        miss_shown      = int'(cycle);
        last_miss_shown = int'(cycle);
      end
      if (miss_valid && miss_ready) begin
        inbox_miss.push_back(miss);
        inbox_shown.push_back(miss_shown);
        miss_shown = -1;
      end

      // Accepted request
      if (req_valid && req_ready) begin
        if (pending[req.tag]) begin
          fail($sformatf("tag %0d reused in flight", req.tag));
        end
      end

      // Response
      if (rsp_valid) begin
        if (!pending[rsp.tag]) begin
          fail($sformatf("response for tag %0d not in flight", rsp.tag));
        end else begin
          pt_xlate_rsp_t now_expect;
          bit            now_ok;
          bit            old_ok;
          bit            clean_ok;
          now_expect = expect_rsp(pending_req[rsp.tag]);
          now_ok = same_rsp(rsp, now_expect);
          old_ok = pending_version[rsp.tag] == table_version &&
              same_rsp(rsp, pending_expect[rsp.tag]);
          use_clean = 1'b1;
          clean_since = int'(pending_cycle[rsp.tag]) - 4;
          clean_ok = same_rsp(rsp, expect_rsp(pending_req[rsp.tag]));
          use_clean = 1'b0;
          if (expect_forced[rsp.tag]) begin
            now_expect = expect_force[rsp.tag];
            now_ok     = same_rsp(rsp, now_expect);
            old_ok     = 1'b0;
            clean_ok   = 1'b0;
            expect_forced[rsp.tag] = 1'b0;
          end
          if (!now_ok && !old_ok && !clean_ok) begin
            fail($sformatf(
                 "tag %0d va %h acc %0d ctx %0d: got fault %0d cause %0d pa %h tval2 %h imp %0d, want fault %0d cause %0d pa %h tval2 %h imp %0d",
                 rsp.tag,
                 pending_req[rsp.tag].va,
                 pending_req[rsp.tag].access,
                 pending_req[rsp.tag].ctx,
                 rsp.fault,
                 rsp.cause,
                 rsp.paddr,
                 rsp.tval2,
                 rsp.implicit,
                 now_expect.fault,
                 now_expect.cause,
                 now_expect.paddr,
                 now_expect.tval2,
                 now_expect.implicit
                 ));
          end
          if (cycle - pending_cycle[rsp.tag] == 2) begin
            hits_on_time++;
          end
          pending[rsp.tag] = 1'b0;
          answered++;
          rsp_log_tag.push_back(32'(rsp.tag));
          rsp_log_cycle.push_back(cycle);
        end
      end

      // The request that made a miss answers in the cycle after its fill
      if (expect_owner_cycle >= 0 && int'(cycle) == expect_owner_cycle) begin
        owner_checks++;
        if (!rsp_valid) begin
          fail($sformatf("no answer in the cycle after the fill of miss %0d", expect_owner_miss.id
               ));
        end else if (pending_req[rsp.tag].va[63:12] != expect_owner_miss.vpn
                     || pending_req[rsp.tag].access != expect_owner_miss.access) begin
          fail("answer after a fill is not for the miss's own request");
        end
        expect_owner_cycle = -1;
      end

      for (int unsigned tag = 0; tag < L1_TAGS; tag++) begin
        if (pending[tag] && cycle - pending_cycle[tag] > MAX_AGE) begin
          fail($sformatf("tag %0d never answered", tag));
          pending[tag] = 1'b0;
        end
      end

      // A leaf answer that the L1 drops leaves the page clean there, even when
      // the answer set D in the table, until a written answer for the page
      if (fill_valid && fill.result == RES_LEAF && fill_map >= 0) begin
        if (dut.write_valid && maps[fill_map].stale_clean) begin
          maps[fill_map].stale_clean = 1'b0;
          maps[fill_map].dirtied     = int'(cycle);
        end else if (!dut.write_valid && fill_dirtied && (!fill_live || epoch_bump || flush)) begin
          maps[fill_map].stale_clean = 1'b1;
        end
      end

      if (fill_valid && fill_owner_due && !epoch_bump) begin
        expect_owner_cycle = int'(cycle) + 1;
        expect_owner_miss  = fill_owner_miss;
      end

      // Purge completion: one pulse per action, two cycles after it was taken
      for (int unsigned tag = 0; tag < AGENT_FIFO; tag++) begin
        if (purge_done[tag] && done_due[tag] != int'(cycle)) begin
          fail($sformatf("purge tag %0d done in cycle %0d, due %0d", tag, cycle, done_due[tag]));
        end
        if (!purge_done[tag] && done_due[tag] == int'(cycle)) begin
          fail($sformatf("purge tag %0d not done", tag));
        end
        if (done_due[tag] <= int'(cycle)) begin
          done_due[tag] = -1;
        end
      end
      if (purge_valid && purge_ready) begin
        done_due[purge.tag] = int'(cycle) + 2;
      end

      if (err_valid) begin
        if (!errors_expected) begin
          fail($sformatf("error report kind %0d entry %0d", err.kind, err.info));
        end
        errors_seen++;
      end
    end
  end

  // ===========================================================================
  // Driver of the L2 side, at the falling edge
  // ===========================================================================
  function automatic pt_fill_t live_leaf_fill(input pt_miss_req_t mr);
    pt_fill_t f;
    f               = '0;
    f.id            = FILL_ID_W'(mr.id);
    f.result        = RES_LEAF;
    f.entry.vpn     = VPN_W'(mr.vpn);
    f.entry.size    = PG_4K;
    f.entry.asid    = mr.ctx.asid;
    f.entry.vmid    = mr.ctx.virt ? mr.ctx.vmid : '0;
    f.entry.virt    = mr.ctx.virt;
    f.entry.ppn     = PPN_W'(live_leaf_ppn);
    f.entry.perm    = live_leaf_perm;
    f.entry.gperm   = '1;
    f.entry.ghash   = mr.ctx.virt ? pt_ghash(FULL_VPN_W'(live_leaf_ppn)) : '0;
    return f;
  endfunction

  task automatic l2_step();
    int free_slot;
    int due_slot;
    bit live;
    bit gone;
    bit marked;

    // Misses accepted at the last rising edge
    while (inbox_miss.size() != 0) begin
      pt_miss_req_t taken;
      taken     = inbox_miss.pop_front();
      free_slot = -1;
      last_miss = taken;
      miss_count++;
      for (int unsigned slot = 0; slot < L2_QUEUE; slot++) begin
        if (l2_queue[slot].valid && l2_queue[slot].miss.id == taken.id) begin
          fail($sformatf("miss entry %0d asked twice", taken.id));
        end
        if (!l2_queue[slot].valid && free_slot < 0) begin
          free_slot = int'(slot);
        end
      end
      l2_queue[free_slot].valid = 1'b1;
      l2_queue[free_slot].miss  = taken;
      l2_queue[free_slot].due   = cycle + rnd(l2_delay_max + 1);
      l2_queue[free_slot].shown = inbox_shown.pop_front();
    end

    fill_valid     = 1'b0;
    fill           = '0;
    fill_owner_due = 1'b0;
    fill_map       = -1;
    fill_dirtied   = 1'b0;
    fill_live      = 1'b0;
    due_slot       = -1;
    if (!l2_hold_answers) begin
      for (int unsigned slot = 0; slot < L2_QUEUE; slot++) begin
        if (l2_queue[slot].valid && l2_queue[slot].due <= cycle && due_slot < 0
            && !(l2_hold_gone && !pt_ctx_live(l2_queue[slot].miss.ctx, live_csr))) begin
          due_slot = int'(slot);
        end
      end
    end
    if (due_slot >= 0) begin
      pt_miss_req_t mr;
      mr                       = l2_queue[due_slot].miss;
      l2_queue[due_slot].valid = 1'b0;
      fill_valid               = 1'b1;
      fill                     = l2_answer(mr, l2_retry_pct, force_dep_fault >= 0, cycle);
      fill_map                 = answer_map;
      fill_dirtied             = answer_dirtied;
      if (force_dep_fault >= 0) begin
        fill.result    = RES_FAULT;
        fill.fault.dep = force_dep_fault != 0;
      end
      gone = !pt_ctx_live(mr.ctx, live_csr);
      if (live_leaf_on && mr.vpn == FULL_VPN_W'(live_leaf_vpn) && !mr.must_walk
          && gone == live_leaf_gone) begin
        fill         = live_leaf_fill(mr);
        fill_map     = -1;
        fill_dirtied = 1'b0;
      end
      // Only a live miss with a clean check answers at once; a bump seen at or
      // after the cycle the miss was first shown made it stale
      live = int'(l2_queue[due_slot].shown) > last_bump_cycle;
      fill_live = live;
      // The entry's context mark stays until the entry is taken again, also
      // when the context comes back, so the check reads the mark itself
      marked = dut.u_miss.lost_q[mr.id];
      if (fill.result != RES_RETRY && live && owner_answers(mr, fill, marked)) begin
        fill_owner_due  = 1'b1;
        fill_owner_miss = mr;
      end
    end

    miss_ready = !hold && chance(l2_ready_pct);
  endtask

  // ===========================================================================
  // Driver of the hart port
  // ===========================================================================
  // Tag for the next request, or -1 for any free one
  int chosen_tag = -1;

  // Requests of a context that reuses the ASID and VMID with other roots, in
  // the registers that moved_regs selects (satp, vsatp, hgatp)
  bit       moved_root = 1'b0;
  bit [2:0] moved_regs = 3'b111;

  function automatic pt_hart_ctx_t moved_csr(input pt_hart_ctx_t c);
    pt_hart_ctx_t m;
    m = c;
    if (moved_regs[0]) begin
      m.satp[43:0] = c.satp[43:0] ^ 44'h1000;
    end
    if (moved_regs[1]) begin
      m.vsatp[43:0] = c.vsatp[43:0] ^ 44'h1000;
    end
    if (moved_regs[2]) begin
      m.hgatp[43:0] = c.hgatp[43:0] ^ 44'h1000;
    end
    return m;
  endfunction

  // Issue one request and keep the model's view of it
  task automatic issue(input tb_req_t r, output bit taken);
    int          tag;
    int unsigned free_tags[$];
    tag = -1;
    for (int unsigned t = 0; t < L1_TAGS; t++) begin
      if (!pending[t]) begin
        free_tags.push_back(t);
      end
    end
    if (free_tags.size() != 0) begin
      tag = int'(free_tags[rnd(free_tags.size())]);
    end
    if (chosen_tag >= 0) begin
      tag = pending[chosen_tag] ? -1 : chosen_tag;
    end
    taken = 1'b0;
    if (tag < 0) begin
      return;
    end
    req.tag          = TAG_W'(tag);
    req.vaddr        = r.va;
    req.access       = r.access;
    req.priv_u       = r.priv_u;
    req.virt         = contexts[r.ctx].virt;
    req.hlvx         = r.hlvx;
    csr              = make_csr(r);
    if (moved_root) begin
      csr = moved_csr(csr);
    end
    req_valid        = 1'b1;
    taken            = 1'b1;
    pending_req[tag] = r;
  endtask

  // Called at the falling edge after the rising edge that may have accepted
  task automatic hart_after_edge(input bit accepted);
    if (accepted) begin
      pending[req.tag]         = 1'b1;
      pending_expect[req.tag]  = expect_rsp(pending_req[req.tag]);
      pending_version[req.tag] = table_version;
      pending_cycle[req.tag]   = cycle;
      req_valid                = 1'b0;
    end
  endtask

  // One cycle of everything: wait for the falling edge, then drive
  bit last_accept;

  always @(posedge clk) begin
    last_accept <= req_valid && req_ready && rst_n;
  end

  task automatic step();
    @(negedge clk);
    hart_after_edge(last_accept);
    l2_step();
    epoch_bump = 1'b0;
    flush      = 1'b0;
  endtask

  // Random traffic for a number of cycles
  task automatic traffic(input int unsigned cycles, input int unsigned rate,
                         input int unsigned ctx_mask);
    for (int unsigned n = 0; n < cycles; n++) begin
      step();
      // The hart may take back a request that was not accepted
      if (req_valid && chance(5)) begin
        req_valid = 1'b0;
      end
      if (!req_valid && chance(rate)) begin
        int unsigned ctx;
        bit          taken;
        do begin
          ctx = rnd(CONTEXTS);
        end while (!ctx_mask[ctx]);
        issue(random_req(ctx), taken);
      end
    end
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned n;
    n = 0;
    while ((req_valid || busy || fill_valid || any_pending() || l2_busy()) && n < limit) begin
      step();
      n++;
    end
    if (n >= limit) begin
      fail("requests still outstanding");
    end
  endtask

  function automatic bit any_pending();
    for (int unsigned t = 0; t < L1_TAGS; t++) begin
      if (pending[t]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit l2_busy();
    for (int unsigned slot = 0; slot < L2_QUEUE; slot++) begin
      if (l2_queue[slot].valid) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Shootdown helpers
  // ===========================================================================
  // Apply actions during a hold, check every entry, then remap the table
  task automatic shootdown(input int unsigned actions, input bit with_flush);
    pt_action_t action_list[$];
    for (int unsigned k = 0; k < actions; k++) begin
      action_list.push_back(random_action());
    end
    apply_actions(action_list, with_flush);
  endtask

  task automatic apply_actions(input pt_action_t action_list[$], input bit with_flush);
    pt_tlb_entry_t snapshot[ENTRIES];
    logic [ENTRIES-1:0] valid_before;
    logic [ENTRIES-1:0] expect_valid;
    int unsigned n;

    hold = 1'b1;
    step();
    epoch_bump = 1'b1;
    step();
    n = 0;
    while (!drained && n < 200) begin
      step();
      n++;
    end
    if (!drained) begin
      fail("no drain under hold");
    end
    step();
    step();

    foreach (action_list[k]) begin
      action_list[k] = as_decoded(action_list[k]);
    end
    valid_before = dut.u_array.valid_q;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      snapshot[e] = dut.u_array.entry_q[e];
    end
    expect_valid = valid_before;
    foreach (action_list[k]) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (entry_covered(snapshot[e], action_list[k])) begin
          expect_valid[e] = 1'b0;
        end
      end
    end

    // Back to back, one per cycle
    foreach (action_list[k]) begin
      purge_valid  = 1'b1;
      purge.tag    = PTAG_W'(k);
      purge.action = action_list[k];
      step();
      if (!purge_ready) begin
        fail("purge port not ready");
      end
    end
    purge_valid = 1'b0;
    for (int unsigned k = 0; k < 4; k++) begin
      step();
    end
    if (dut.u_array.valid_q != expect_valid) begin
      fail($sformatf(
           "purge left %h, want %h (before %h)", dut.u_array.valid_q, expect_valid, valid_before));
    end

    // The table changes only under the hold, once the entries are gone
    foreach (action_list[k]) begin
      for (int unsigned index = 0; index < map_count; index++) begin
        if (maps[index].valid && map_covered(maps[index], action_list[k])) begin
          maps[index].ppn = (rnd64() & 64'hFFF_FFFF_FFFF) & ~(pages_of(maps[index].size) - 1);
          maps[index].perm = random_perm();
          maps[index].gperm = random_gperm(maps[index].virt);
          maps[index].dirtied = -1;
          maps[index].stale_clean = 1'b0;
        end
      end
    end
    table_version++;

    if (with_flush) begin
      flush = 1'b1;
      step();
      if (dut.u_array.valid_q != '0) begin
        fail("flush left valid entries");
      end
      // Flush alone may follow a full remap
      for (int unsigned index = 0; index < map_count; index++) begin
        maps[index].ppn = (rnd64() & 64'hFFF_FFFF_FFFF) & ~(pages_of(maps[index].size) - 1);
      end
      table_version++;
    end

    for (int unsigned k = rnd(8); k > 0; k--) begin
      step();
    end
    hold = 1'b0;
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  task automatic clear_model();
    for (int unsigned t = 0; t < L1_TAGS; t++) begin
      pending[t]       = 1'b0;
      expect_forced[t] = 1'b0;
    end
    for (int unsigned slot = 0; slot < L2_QUEUE; slot++) begin
      l2_queue[slot].valid = 1'b0;
    end
    expect_owner_cycle = -1;
    inbox_miss.delete();
    inbox_shown.delete();
    miss_shown     = -1;
    fill_owner_due = 1'b0;
    req_valid      = 1'b0;
    fill_valid     = 1'b0;
    purge_valid    = 1'b0;
    hold           = 1'b0;
    epoch_bump     = 1'b0;
    flush          = 1'b0;
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  // Request at a given page, on a given context
  function automatic tb_req_t req_at(input int unsigned ctx, input longint unsigned vpn,
                                     input pt_access_e access);
    tb_req_t r;
    r        = random_req(ctx);
    r.va     = {vpn[51:0], 12'(rnd(4096))};
    r.access = access;
    r.hlvx   = 1'b0;
    return r;
  endfunction

  // Wait until the hart port takes the request, then return its tag
  task automatic send(input tb_req_t r, output int unsigned tag);
    bit          taken;
    int unsigned n;
    n = 0;
    issue(r, taken);
    while (!taken && n < 1000) begin
      step();
      issue(r, taken);
      n++;
    end
    if (!taken) begin
      fail("no free tag");
    end
    tag = 32'(req.tag);
    do begin
      step();
    end while (req_valid);
  endtask

  function automatic int first_map(input int unsigned ctx, input int unsigned size);
    for (int unsigned index = 0; index < map_count; index++) begin
      if (maps[index].valid && maps[index].virt == contexts[ctx].virt
          && maps[index].asid == contexts[ctx].asid && maps[index].size == size
          && !maps[index].glb && !maps[index].access_fault && !maps[index].implicit_fault
          && (!contexts[ctx].virt || maps[index].vmid == contexts[ctx].vmid)) begin
        return int'(index);
      end
    end
    return -1;
  endfunction

  // Readable page for the directed cases
  function automatic int easy_map(input int unsigned ctx, input int unsigned size,
                                  input int unsigned skip);
    int index;
    int unsigned seen;
    seen = 0;
    for (int unsigned i = 0; i < map_count; i++) begin
      if (maps[i].valid && maps[i].virt == contexts[ctx].virt
          && maps[i].asid == contexts[ctx].asid && maps[i].size == size
          && !maps[i].glb && (!contexts[ctx].virt || maps[i].vmid == contexts[ctx].vmid)) begin
        if (seen == skip) begin
          maps[i].perm           = '{r: 1, w: 1, x: 1, u: 1, d: 1};
          maps[i].gperm          = '1;
          maps[i].access_fault   = 1'b0;
          maps[i].implicit_fault = 1'b0;
          return int'(i);
        end
        seen++;
      end
    end
    index = -1;
    return index;
  endfunction

  function automatic tb_req_t user_load(input int unsigned ctx, input int map_index);
    tb_req_t r;
    r        = req_at(ctx, maps[map_index].vpn, ACC_LOAD);
    r.priv_u = 1'b1;
    return r;
  endfunction

  task automatic test_first_cycle();
    tb_req_t r;
    bit      taken;
    test_begin("access in the first cycle after reset");
    rst_n = 1'b0;
    clear_model();
    @(negedge clk);
    @(negedge clk);
    r = random_req(4);
    issue(r, taken);
    #2 rst_n = 1'b1;
    monitor_on = 1'b1;
    step();
    if (!last_accept) begin
      fail("request not taken in the first cycle");
    end
    wait_idle(100);
    test_end();
  endtask

  task automatic test_hit_timing();
    int          index [4];
    int unsigned tag;
    int unsigned start;
    test_begin("hit in two cycles, one per cycle, every page size");
    l2_retry_pct = 0;
    for (int unsigned size = 0; size < 4; size++) begin
      index[size] = easy_map(0, size, 1);
      send(user_load(0, index[size]), tag);
    end
    wait_idle(500);
    rsp_log_tag.delete();
    rsp_log_cycle.delete();
    start = cycle;
    for (int unsigned n = 0; n < 16; n++) begin
      bit taken;
      issue(user_load(0, index[n%4]), taken);
      step();
      if (!last_accept) begin
        fail("hart port not ready for back-to-back hits");
      end
    end
    wait_idle(100);
    if (rsp_log_cycle.size() != 16) begin
      fail($sformatf("%0d answers for 16 hits", rsp_log_cycle.size()));
    end else begin
      for (int unsigned n = 0; n < 16; n++) begin
        if (rsp_log_cycle[n] != start + n + 3) begin
          fail($sformatf(
               "hit %0d answered %0d cycles after it was driven, want %0d",
               n,
               rsp_log_cycle[n] - start,
               n + 3
               ));
        end
      end
    end
    // Identity translation answers in two cycles too
    rsp_log_cycle.delete();
    start = cycle;
    for (int unsigned n = 0; n < 4; n++) begin
      bit taken;
      issue(random_req(n % 2 == 0 ? 4 : 5), taken);
      step();
    end
    wait_idle(100);
    foreach (rsp_log_cycle[n]) begin
      if (rsp_log_cycle[n] != start + n + 3) begin
        fail("identity answer late");
      end
    end

    // A global page filled from one ASID hits from another
    begin
      int      global_index;
      tb_req_t r;
      global_index = -1;
      for (int unsigned index = 0; index < map_count && global_index < 0; index++) begin
        if (maps[index].glb && !maps[index].virt && maps[index].size == 0) begin
          global_index = int'(index);
        end
      end
      maps[global_index].perm           = '{r: 1, w: 1, x: 1, u: 1, d: 1};
      maps[global_index].access_fault   = 1'b0;
      maps[global_index].implicit_fault = 1'b0;
      send(user_load(0, global_index), tag);
      wait_idle(200);
      rsp_log_cycle.delete();
      r = user_load(1, global_index);
      send(r, tag);
      wait_idle(100);
      if (rsp_log_cycle.size() != 1 || rsp_log_cycle[0] != pending_cycle[tag] + 2) begin
        fail("global page missed from another ASID");
      end
    end
    l2_retry_pct = 8;
    test_end();
  endtask

  task automatic test_merge_and_order();
    int          index;
    int unsigned tags   [4];
    int unsigned misses;
    test_begin("merge of same-page misses and replay order");
    l2_retry_pct = 0;
    l2_delay_max = 0;
    l2_hold_answers = 1'b1;
    index = easy_map(2, 0, 5);
    misses = miss_count;
    rsp_log_tag.delete();
    for (int unsigned n = 0; n < 4; n++) begin
      tb_req_t r;
      r = user_load(2, index);
      r.access = n == 2 ? ACC_STORE : ACC_LOAD;
      chosen_tag = 7 - 2 * n;
      send(r, tags[n]);
    end
    chosen_tag = -1;
    for (int unsigned n = 0; n < 10; n++) begin
      step();
    end
    l2_hold_answers = 1'b0;
    wait_idle(200);
    // The miss request shows three cycles after the request was taken
    if (last_miss_shown != int'(pending_cycle[tags[0]]) + 3) begin
      fail($sformatf(
           "miss request shown %0d cycles after the request was taken",
           last_miss_shown - int'(pending_cycle[tags[0]])
           ));
    end
    if (miss_count - misses != 1) begin
      fail($sformatf("%0d miss requests for one page", miss_count - misses));
    end
    for (int unsigned n = 0; n < 4; n++) begin
      if (rsp_log_tag.size() != 4 || rsp_log_tag[n] != tags[n]) begin
        fail("waiters not answered in their order");
        break;
      end
    end
    if (owner_checks == 0) begin
      fail("no fill answered at once");
    end

    // The same VA under two ASIDs makes two misses
    l2_hold_answers = 1'b1;
    misses          = miss_count;
    begin
      int alias_index[2];
      for (int unsigned ctx = 0; ctx < 2; ctx++) begin
        alias_index[ctx] = -1;
        for (int unsigned index = 0; index < map_count; index++) begin
          if (alias_index[ctx] < 0 && maps[index].asid == contexts[ctx].asid
              && !maps[index].virt && maps[index].vpn == 64'h100_01f3) begin
            alias_index[ctx] = int'(index);
          end
        end
        send(user_load(ctx, alias_index[ctx]), tags[ctx]);
      end
    end
    for (int unsigned n = 0; n < 10; n++) begin
      step();
    end
    if (miss_count - misses != 2) begin
      fail($sformatf("%0d miss requests for one VA under two ASIDs", miss_count - misses));
    end
    l2_hold_answers = 1'b0;
    wait_idle(300);

    // A request joining in the very cycle its miss is answered with a retry
    l2_hold_answers = 1'b1;
    l2_delay_max    = 0;
    index = easy_map(2, 0, 6);
    send(user_load(2, index), tags[0]);
    while (!l2_busy()) begin
      step();
    end
    begin
      bit taken;
      issue(user_load(2, index), taken);
      l2_hold_answers = 1'b0;
      l2_retry_pct    = 100;
      step();
      l2_retry_pct = 0;
      if (!fill_valid || fill.result != RES_RETRY) begin
        fail("retry not sent with the join");
      end
    end
    wait_idle(300);

    l2_delay_max = 20;
    l2_retry_pct = 8;
    test_end();
  endtask

  task automatic test_all_busy();
    int unsigned tag;
    test_begin("all miss entries busy with more misses waiting");
    l2_retry_pct    = 0;
    l2_hold_answers = 1'b1;
    for (int unsigned n = 0; n < L1_TAGS; n++) begin
      send(user_load(3, easy_map(3, 0, n)), tag);
    end
    for (int unsigned n = 0; n < 10; n++) begin
      step();
    end
    if (dut.u_miss.busy != '1) begin
      fail("miss entries not all busy");
    end
    if (busy !== 1'b1) begin
      fail("busy low with requests waiting");
    end
    l2_hold_answers = 1'b0;
    wait_idle(2000);
    l2_retry_pct = 8;
    test_end();
  endtask

  task automatic test_fill_in_place();
    int          index;
    int unsigned tag;
    int unsigned copies;
    tb_req_t     r;
    test_begin("fill in place on a D-bit upgrade");
    l2_retry_pct = 0;
    index = easy_map(0, 0, 7);
    maps[index].perm.d = 1'b0;
    send(user_load(0, index), tag);
    wait_idle(200);
    r        = user_load(0, index);
    r.access = ACC_STORE;
    r.adue   = 1'b1;
    send(r, tag);
    wait_idle(500);
    copies = 0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (dut.u_array.valid_q[e]
          && dut.u_array.entry_q[e].vpn[VPN_W-1:0] == VPN_W'(maps[index].vpn)
          && !dut.u_array.entry_q[e].virt) begin
        copies++;
        if (!dut.u_array.entry_q[e].perm.d) begin
          fail("entry still clean after the upgrade");
        end
      end
    end
    if (copies != 1) begin
      fail($sformatf("%0d copies of the page", copies));
    end
    l2_retry_pct = 8;
    test_end();
  endtask

  task automatic test_faults_to_waiters();
    int          index;
    int unsigned tag;
    test_begin("dependent and independent faults to merged waiters");
    l2_retry_pct = 0;
    l2_hold_answers = 1'b1;
    index = easy_map(1, 0, 9);
    maps[index].perm = '{r: 1, w: 0, x: 0, u: 1, d: 1};
    // The store makes the miss; the load and fetch join it
    begin
      tb_req_t r;
      r = user_load(1, index);
      r.access = ACC_STORE;
      send(r, tag);
      r = user_load(1, index);
      send(r, tag);
      r = user_load(1, index);
      r.access = ACC_FETCH;
      send(r, tag);
    end
    force_dep_fault = 1;
    for (int unsigned n = 0; n < 6; n++) begin
      step();
    end
    l2_hold_answers = 1'b0;
    step();
    step();
    force_dep_fault = -1;
    wait_idle(500);

    // Independent: an access fault reaches every waiter with its own cause
    index = easy_map(1, 0, 10);
    maps[index].access_fault = 1'b1;
    l2_hold_answers = 1'b1;
    for (int unsigned n = 0; n < 3; n++) begin
      tb_req_t r;
      r = user_load(1, index);
      r.access = pt_access_e'(n);
      send(r, tag);
    end
    for (int unsigned n = 0; n < 6; n++) begin
      step();
    end
    l2_hold_answers = 1'b0;
    wait_idle(500);
    l2_retry_pct = 8;
    test_end();
  endtask

  // A store that may set D joins the miss of a store that may not. The clean
  // page gives the owner a dependent fault, which the waiter must not take.
  task automatic test_dep_fault_adue(input int unsigned ctx, input bit guest);
    int          index;
    int unsigned tag;
    tb_req_t     r;
    test_begin($sformatf("dependent fault kept from a waiter of other %s, context %0d",
                         guest ? "G-stage ADUE" : "ADUE", ctx));
    l2_retry_pct = 0;
    l2_delay_max = 0;
    flush_all();
    index = easy_map(ctx, 0, 12);
    if (index < 0) begin
      fail("too few pages in the context");
    end else begin
      if (guest) begin
        maps[index].gperm.d = 1'b0;
      end else begin
        maps[index].perm.d = 1'b0;
      end

      // Owner without A/D updates, then the waiter with them
      l2_hold_answers = 1'b1;
      r               = user_load(ctx, index);
      r.access        = ACC_STORE;
      r.adue          = 1'b1;
      r.g_adue        = 1'b1;
      if (guest) begin
        r.g_adue = 1'b0;
      end else begin
        r.adue = 1'b0;
      end
      send(r, tag);
      r.adue   = 1'b1;
      r.g_adue = 1'b1;
      send(r, tag);
      for (int unsigned n = 0; n < 6; n++) begin
        step();
      end

      // Only the owner's answer is forced
      force_dep_fault = 1;
      l2_hold_answers = 1'b0;
      step();
      force_dep_fault = -1;
      wait_idle(500);
    end
    l2_delay_max = 20;
    l2_retry_pct = 8;
    test_end();
  endtask

  task automatic test_epoch();
    int unsigned tag;
    int unsigned misses;
    test_begin("epoch bump with stale answers");
    l2_retry_pct = 0;
    l2_hold_answers = 1'b1;
    misses = miss_count;
    for (int unsigned n = 0; n < 3; n++) begin
      send(user_load(0, easy_map(0, 0, 12 + n)), tag);
    end
    for (int unsigned n = 0; n < 8; n++) begin
      step();
    end
    hold = 1'b1;
    step();
    epoch_bump = 1'b1;
    step();
    // Stale answers under the hold write nothing
    l2_hold_answers = 1'b0;
    for (int unsigned n = 0; n < 40; n++) begin
      step();
      if (dut.u_array.pending_q) begin
        fail("stale answer written");
      end
    end
    if (any_pending() !== 1'b1) begin
      fail("stale answer reached the hart");
    end
    if (!drained) begin
      fail("not drained under hold");
    end
    hold = 1'b0;
    wait_idle(500);
    if (miss_count - misses != 6) begin
      fail($sformatf("%0d miss requests, want 3 sent and 3 sent again", miss_count - misses));
    end

    // A bump in the very cycle of the answer makes it stale too
    l2_hold_answers = 1'b1;
    l2_delay_max    = 0;
    send(user_load(0, easy_map(0, 0, 15)), tag);
    while (!l2_busy()) begin
      step();
    end
    hold = 1'b1;
    step();
    l2_hold_answers = 1'b0;
    step();
    if (!fill_valid) begin
      fail("answer not sent");
    end
    epoch_bump = 1'b1;
    for (int unsigned n = 0; n < 10; n++) begin
      step();
      if (dut.u_array.pending_q) begin
        fail("answer in the cycle of the bump written");
      end
    end
    if (any_pending() !== 1'b1) begin
      fail("answer in the cycle of the bump reached the hart");
    end
    hold = 1'b0;
    wait_idle(500);
    l2_delay_max = 20;
    l2_retry_pct = 8;
    test_end();
  endtask

  task automatic test_starving();
    int unsigned tag;
    test_begin("starving after repeated stale marks");
    l2_hold_answers = 1'b1;
    send(user_load(0, easy_map(0, 0, 16)), tag);
    for (int unsigned round = 0; round < STALE_LIMIT; round++) begin
      for (int unsigned n = 0; n < 6; n++) begin
        step();
      end
      epoch_bump = 1'b1;
      step();
      l2_hold_answers = 1'b0;
      while (l2_busy()) begin
        step();
      end
      l2_hold_answers = 1'b1;
    end
    for (int unsigned n = 0; n < 6; n++) begin
      step();
    end
    if (!starving) begin
      fail("starving not raised");
    end
    l2_hold_answers = 1'b0;
    wait_idle(500);
    if (starving) begin
      fail("starving held after the miss was answered");
    end
    test_end();
  endtask

  function automatic pt_action_t action_of(
      input pt_sd_kind_e kind, input bit scope_vs, input bit use_asid, input bit every,
      input int unsigned ctx, input longint unsigned vpn, input int unsigned pages);
    pt_action_t a;
    a          = '0;
    a.kind     = kind;
    a.scope_vs = scope_vs;
    a.use_asid = use_asid;
    a.every    = every;
    a.asid     = contexts[ctx].asid;
    a.vmid     = contexts[ctx].vmid;
    a.vpn      = 52'(vpn);
    a.pages    = 10'(pages);
    return a;
  endfunction

  // Cache every page of the contexts in the mask, as far as the entries go
  task automatic warm(input int unsigned ctx_mask);
    int unsigned tag;
    for (int unsigned index = 0; index < map_count; index++) begin
      for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (ctx_mask[ctx] && map_in_ctx(maps[index], ctx)) begin
          tb_req_t r;
          r        = req_at(ctx, maps[index].vpn, ACC_LOAD);
          r.priv_u = maps[index].perm.u;
          r.mxr    = 1'b1;
          r.g_mxr  = 1'b1;
          send(r, tag);
          break;
        end
      end
    end
    wait_idle(2000);
  endtask

  task automatic test_purge_directed();
    pt_action_t list[$];
    longint unsigned base;
    test_begin("purge across a 2 MiB frame, with ASID, global and frag entries");
    l2_retry_pct = 0;
    base = 64'h4000_0000 + 64'h1f0;

    // Range from the end of one frame into the next
    flush_all();
    warm(32'h01);
    list.delete();
    list.push_back(action_of(SD_ADDR, 1'b0, 1'b0, 1'b0, 0, base + 14 + 512, 8));
    apply_actions(list, 1'b0);

    // ASID-qualified range over global pages, then a whole ASID
    warm(32'h03);
    list.delete();
    list.push_back(action_of(SD_ADDR, 1'b0, 1'b1, 1'b0, 0, 64'h380_0000, 2));
    list.push_back(action_of(SD_ADDR, 1'b0, 1'b1, 1'b0, 1, 64'h100_0000 + 64'h1f0, 3));
    list.push_back(action_of(SD_ASID, 1'b0, 1'b1, 1'b0, 0, 0, 1));
    apply_actions(list, 1'b0);

    // Guest ranges: one page, and two pages across a 2 MiB guest frame
    warm(32'h04);
    list.delete();
    list.push_back(action_of(SD_GPA, 1'b1, 1'b0, 1'b0, 2, maps[easy_map(2, 0, 3)].gppn, 1));
    apply_actions(list, 1'b0);
    warm(32'h40);
    list.delete();
    list.push_back(action_of(SD_GPA, 1'b1, 1'b0, 1'b1, 6, 64'h4000_03ff, 2));
    apply_actions(list, 1'b0);

    // VMID and scoped ALL
    warm(32'h4C);
    list.delete();
    list.push_back(action_of(SD_VMID, 1'b1, 1'b0, 1'b0, 3, 0, 1));
    list.push_back(action_of(SD_ALL, 1'b1, 1'b0, 1'b0, 6, 0, 1));
    apply_actions(list, 1'b0);
    warm(32'h4F);
    list.delete();
    list.push_back(action_of(SD_ALL, 1'b0, 1'b0, 1'b0, 0, 0, 1));
    list.push_back(action_of(SD_ALL, 1'b0, 1'b0, 1'b1, 0, 0, 1));
    apply_actions(list, 1'b0);
    l2_retry_pct = 8;
    test_end();
  endtask

  // A fill that replaces the entry a request in stage 1 has just hit
  task automatic test_fill_race(input int unsigned delay);
    int unsigned   tag;
    int unsigned   victim;
    pt_tlb_entry_t held;
    tb_req_t       r;
    int            found;
    bit            taken;
    test_begin($sformatf("fill over the entry a request hits, %0d cycles apart", delay));
    l2_retry_pct = 0;
    flush_all();
    warm(32'h4F);
    if (dut.u_array.valid_q != '1) begin
      fail("entries not all valid");
    end
    l2_hold_answers = 1'b1;
    l2_delay_max    = 0;
    for (int unsigned k = 0; k < 24; k++) begin
      int index;
      bit cached;
      index  = easy_map(3, 0, k);
      cached = 1'b0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        cached |= dut.u_array.entry_q[e].virt
               && dut.u_array.entry_q[e].vpn == VPN_W'(maps[index].vpn);
      end
      if (!cached) begin
        send(user_load(3, index), tag);
        break;
      end
    end
    while (!l2_busy()) begin
      step();
    end
    victim = 32'(dut.u_array.plru_victim);
    held   = dut.u_array.entry_q[victim];
    found  = -1;
    for (int unsigned index = 0; index < map_count && found < 0; index++) begin
      longint unsigned frame_mask;
      frame_mask = ((64'd1 << VPN_W) - 1) & ~(pages_of(maps[index].size) - 1);
      if (maps[index].valid && maps[index].virt == held.virt && maps[index].size == 32'(held.size)
          && maps[index].vs_bare == held.vs_bare
          && (maps[index].glb || maps[index].asid == held.asid)
          && (!held.virt || maps[index].vmid == held.vmid)
          && ((maps[index].vpn ^ 64'(held.vpn)) & frame_mask) == 0) begin
        found = int'(index);
      end
    end
    if (found < 0) begin
      fail("victim entry not found in the table");
    end else begin
      for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
        bit bare;
        bare = ctx_vs_bare(ctx);
        if (contexts[ctx].virt == held.virt && bare == held.vs_bare
            && (held.glb || contexts[ctx].asid == held.asid)
            && (!held.virt || contexts[ctx].vmid == held.vmid)) begin
          r = req_at(ctx, maps[found].vpn, ACC_LOAD);
        end
      end
      // A load that the held entry allows, so that a wrong entry shows
      r.priv_u = held.perm.u;
      r.sum    = 1'b1;
      r.mxr    = 1'b1;
      r.g_mxr  = 1'b1;
      l2_hold_answers = 1'b0;
      step();
      if (!fill_valid) begin
        fail("answer not sent");
      end
      for (int unsigned n = 0; n < delay; n++) begin
        step();
      end
      issue(r, taken);
      step();
      if (!last_accept) begin
        fail("request not taken beside the fill");
      end
    end
    wait_idle(500);
    l2_delay_max = 20;
    l2_retry_pct = 8;
    test_end();
  endtask

  // A fill whose write meets a purge compare is dropped, whatever the purge
  // Two fills of one superpage in consecutive cycles. The second is compared
  // with the entries while the first is written, so it must find that entry.
  task automatic test_fill_back_to_back();
    int              index;
    int unsigned     tags      [2];
    int unsigned     misses;
    int unsigned     copies;
    bit              both;
    longint unsigned frame_mask;
    test_begin("fills of one superpage in consecutive cycles");
    l2_retry_pct    = 0;
    l2_delay_max    = 0;
    flush_all();
    l2_hold_answers = 1'b1;
    index           = easy_map(0, 1, 0);
    misses          = miss_count;
    for (int unsigned n = 0; n < 2; n++) begin
      tb_req_t r;
      r        = req_at(0, maps[index].vpn + 64'(3 * n + 1), ACC_LOAD);
      r.priv_u = 1'b1;
      send(r, tags[n]);
    end
    for (int unsigned n = 0; n < 10; n++) begin
      step();
    end
    if (miss_count - misses != 2) begin
      fail($sformatf("%0d miss requests for two pages", miss_count - misses));
    end
    l2_hold_answers = 1'b0;
    step();
    both = fill_valid;
    step();
    both &= fill_valid;
    if (!both) begin
      fail("answers not sent in consecutive cycles");
    end
    wait_idle(200);
    frame_mask = ((64'd1 << VPN_W) - 1) & ~(pages_of(1) - 1);
    copies     = 0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (dut.u_array.valid_q[e] && !dut.u_array.entry_q[e].virt
          && ((64'(dut.u_array.entry_q[e].vpn) ^ maps[index].vpn) & frame_mask) == 0) begin
        copies++;
      end
    end
    if (copies != 1) begin
      fail($sformatf("%0d copies of the superpage", copies));
    end
    l2_delay_max = 20;
    l2_retry_pct = 8;
    test_end();
  endtask

  task automatic test_fill_meets_purge();
    int unsigned tag;
    int          index;
    bit          cached;
    test_begin("fill meeting a purge compare is not written");
    l2_retry_pct    = 0;
    l2_delay_max    = 0;
    l2_hold_answers = 1'b1;
    flush_all();
    index = easy_map(0, 0, 20);
    send(user_load(0, index), tag);
    while (!l2_busy()) begin
      step();
    end
    l2_hold_answers = 1'b0;
    step();
    if (!fill_valid || fill.result != RES_LEAF) begin
      fail("leaf answer not sent");
    end
    purge_valid  = 1'b1;
    purge.tag    = '0;
    purge.action = action_of(SD_VMID, 1'b1, 1'b0, 1'b0, 5, 0, 1);
    step();
    purge_valid = 1'b0;
    wait_idle(200);
    cached = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      cached |= dut.u_array.valid_q[e] && !dut.u_array.entry_q[e].virt
             && dut.u_array.entry_q[e].vpn == VPN_W'(maps[index].vpn);
    end
    if (cached) begin
      fail("fill written behind the purge compare");
    end
    l2_delay_max = 20;
    l2_retry_pct = 8;
    test_end();
  endtask

  // A guest with vsatp Bare beside a paged guest of the same VMID and ASID
  task automatic test_vs_bare();
    int          bare_index;
    int          paged_index;
    int unsigned tag;
    int unsigned misses;
    tb_req_t     r;
    test_begin("guest with vsatp Bare beside a paged guest at the same VA");
    l2_retry_pct = 0;
    bare_index   = -1;
    paged_index  = -1;
    for (int unsigned index = 0; index < map_count && bare_index < 0; index++) begin
      if (map_in_ctx(maps[index], 6) && maps[index].size == 0) begin
        bare_index = int'(index);
      end
    end
    for (int unsigned index = 0; index < map_count && paged_index < 0; index++) begin
      if (bare_index < 0) begin
        break;
      end
      if (map_in_ctx(maps[index], 7) && maps[index].vpn == maps[bare_index].vpn) begin
        paged_index = int'(index);
      end
    end
    if (bare_index < 0 || paged_index < 0) begin
      fail("no Bare and paged pages at one VA");
    end else begin
      maps[bare_index].gperm           = '1;
      maps[bare_index].access_fault    = 1'b0;
      maps[paged_index].perm           = '{r: 1, w: 1, x: 1, u: 1, d: 1};
      maps[paged_index].gperm          = '1;
      maps[paged_index].access_fault   = 1'b0;
      maps[paged_index].implicit_fault = 1'b0;
      flush_all();

      // Filled by a supervisor load, then hit by user and supervisor accesses
      r        = req_at(6, maps[bare_index].vpn, ACC_LOAD);
      r.priv_u = 1'b0;
      send(r, tag);
      wait_idle(200);
      for (int unsigned n = 0; n < 4; n++) begin
        misses = miss_count;
        rsp_log_cycle.delete();
        r        = req_at(6, maps[bare_index].vpn, n == 3 ? ACC_FETCH : pt_access_e'(n % 3));
        r.priv_u = n < 2;
        r.sum    = 1'b0;
        send(r, tag);
        wait_idle(100);
        if (miss_count != misses || rsp_log_cycle.size() != 1
            || rsp_log_cycle[0] != pending_cycle[tag] + 2) begin
          fail($sformatf("Bare entry missed by access %0d, user %0d", r.access, r.priv_u));
        end
      end

      // The paged guest misses at the same VA and takes its own page
      misses = miss_count;
      send(user_load(7, paged_index), tag);
      wait_idle(200);
      if (miss_count - misses != 1) begin
        fail("paged request hit the Bare entry");
      end

      // Both entries stay and each hits for its own guest
      for (int unsigned ctx = 6; ctx < 8; ctx++) begin
        misses = miss_count;
        rsp_log_cycle.delete();
        send(user_load(ctx, ctx == 6 ? bare_index : paged_index), tag);
        wait_idle(100);
        if (miss_count != misses || rsp_log_cycle.size() != 1
            || rsp_log_cycle[0] != pending_cycle[tag] + 2) begin
          fail($sformatf("entry of context %0d lost beside the other", ctx));
        end
      end
    end
    l2_retry_pct = 8;
    test_end();
  endtask

  // One supervisor load; a hit answers in two cycles with no miss, and a miss
  // of an address out of range for the modes must walk
  task automatic load_page(input int unsigned ctx, input longint unsigned vpn, input bit hit,
                           input bit out_of_range, input string what);
    int unsigned tag;
    int unsigned misses;
    tb_req_t     r;
    misses = miss_count;
    rsp_log_cycle.delete();
    r        = req_at(ctx, vpn, ACC_LOAD);
    r.priv_u = 1'b0;
    send(r, tag);
    wait_idle(200);
    if (hit && (miss_count != misses || rsp_log_cycle.size() != 1
                || rsp_log_cycle[0] != pending_cycle[tag] + 2)) begin
      fail($sformatf("%s: no hit", what));
    end
    if (!hit && miss_count == misses) begin
      fail($sformatf("%s: hit another page's entry", what));
    end
    if (!hit && out_of_range && !last_miss.must_walk) begin
      fail($sformatf("%s: miss out of range without must_walk", what));
    end
  endtask

  // Guest physical pages of a guest with vsatp Bare that differ only in a
  // bit above VA[47], and addresses above the G-stage width
  task automatic test_guest_tag_width();
    longint unsigned base;
    longint unsigned bit40;
    longint unsigned bit41;
    longint unsigned bit48;
    longint unsigned bit49;
    int unsigned     first_new;
    pt_action_t      list      [$];
    test_begin("guest physical pages that differ only in bit 48, 49 or 40");
    l2_retry_pct = 0;
    base         = 64'h5_0000;
    bit40        = base | 64'd1 << 28;
    bit41        = base | 64'd1 << 29;
    bit48        = base | 64'd1 << 36;
    bit49        = base | 64'd1 << 37;
    first_new    = map_count;
    add_map(6, base, 0, 1'b0);
    add_map(6, bit40, 0, 1'b0);
    add_map(6, bit41, 0, 1'b0);
    add_map(6, bit48, 0, 1'b0);
    add_map(6, bit49, 0, 1'b0);
    for (int unsigned index = first_new; index < map_count; index++) begin
      maps[index].gperm          = '1;
      maps[index].frag           = 1'b0;
      maps[index].gbig           = 1'b0;
      maps[index].access_fault   = 1'b0;
      maps[index].implicit_fault = 1'b0;
    end

    // Sv48x4: each page takes its own entry and keeps it beside the others
    flush_all();
    load_page(6, base, 1'b0, 1'b0, "first page");
    load_page(6, bit48, 1'b0, 1'b0, "page at bit 48");
    load_page(6, bit49, 1'b0, 1'b0, "page at bit 49");
    load_page(6, bit41, 1'b0, 1'b0, "page at bit 41");
    load_page(6, base, 1'b1, 1'b0, "first page beside the others");
    load_page(6, bit48, 1'b1, 1'b0, "page at bit 48 beside the others");
    load_page(6, bit49, 1'b1, 1'b0, "page at bit 49 beside the others");

    // ADDR and GPA actions at the page of bit 48, with the bit above the tag
    // set, remove that page alone
    list.delete();
    list.push_back(action_of(SD_ADDR, 1'b1, 1'b0, 1'b0, 6, bit48 | 64'd1 << VPN_W, 1));
    apply_actions(list, 1'b0);
    load_page(6, base, 1'b1, 1'b0, "first page after an ADDR action at bit 48");
    load_page(6, bit49, 1'b1, 1'b0, "page at bit 49 after an ADDR action at bit 48");
    load_page(6, bit48, 1'b0, 1'b0, "page at bit 48 after its ADDR action");
    list.delete();
    list.push_back(action_of(SD_GPA, 1'b1, 1'b0, 1'b0, 6, bit48 | 64'd1 << VPN_W, 1));
    apply_actions(list, 1'b0);
    load_page(6, base, 1'b1, 1'b0, "first page after a GPA action at bit 48");
    load_page(6, bit49, 1'b1, 1'b0, "page at bit 49 after a GPA action at bit 48");
    load_page(6, bit48, 1'b0, 1'b0, "page at bit 48 after its GPA action");

    // Sv39x4 ends at bit 40: the entries of bits 41 and 49 are never hit, and
    // each access walks and faults
    contexts[6].g_mode = MODE_SV39;
    for (int unsigned n = 0; n < 2; n++) begin
      load_page(6, bit41, 1'b0, 1'b1, "page at bit 41 under Sv39x4");
      load_page(6, bit49, 1'b0, 1'b1, "page at bit 49 under Sv39x4");
    end
    flush_all();
    load_page(6, base, 1'b0, 1'b0, "first page under Sv39x4");
    load_page(6, bit40, 1'b0, 1'b0, "page at bit 40 under Sv39x4");
    load_page(6, base, 1'b1, 1'b0, "first page beside the page at bit 40");
    load_page(6, bit40, 1'b1, 1'b0, "page at bit 40 beside the first page");
    contexts[6].g_mode = MODE_SV48;

    for (int unsigned index = first_new; index < map_count; index++) begin
      maps[index].valid = 1'b0;
    end
    flush_all();
    l2_retry_pct = 8;
    test_end();
  endtask

  // Pages of the Sv57 cases, readable by a supervisor load
  function automatic int sv57_map(input int unsigned ctx, input longint unsigned vpn,
                                  input int unsigned size);
    int index;
    index = int'(map_count);
    add_map(ctx, vpn, size, 1'b0);
    maps[index].perm           = '{r: 1, w: 1, x: 1, u: 0, d: 1};
    maps[index].gperm          = '1;
    maps[index].frag           = 1'b0;
    maps[index].gbig           = 1'b0;
    maps[index].access_fault   = 1'b0;
    maps[index].implicit_fault = 1'b0;
    return index;
  endfunction

  task automatic drop_maps(input int unsigned first);
    for (int unsigned index = first; index < map_count; index++) begin
      maps[index].valid = 1'b0;
    end
  endtask

  // Guest physical pages under Sv57x4 with vsatp Bare that differ only in
  // one bit of the 2-bit top chunk, VA[58:57], and a guest address above the
  // Sv57x4 width whose tag bits equal a cached page's
  task automatic test_top_chunk();
    longint unsigned base;
    longint unsigned bit57;
    longint unsigned bit58;
    longint unsigned both;
    int unsigned     first_new;
    int              index;
    test_begin("guest pages that differ only in VA bit 57 or 58, Sv57x4");
    l2_retry_pct       = 0;
    contexts[6].g_mode = MODE_SV57;
    base               = 64'h5_0000;
    bit57              = base | 64'd1 << 45;
    bit58              = base | 64'd1 << 46;
    both               = bit57 | bit58;
    first_new          = map_count;
    index              = sv57_map(6, base, 0);
    index              = sv57_map(6, bit57, 0);
    index              = sv57_map(6, bit58, 0);
    index              = sv57_map(6, both, 0);
    flush_all();

    load_page(6, base, 1'b0, 1'b0, "first page");
    load_page(6, bit57, 1'b0, 1'b0, "page at bit 57");
    load_page(6, bit58, 1'b0, 1'b0, "page at bit 58");
    load_page(6, both, 1'b0, 1'b0, "page at bits 57 and 58");
    load_page(6, base, 1'b1, 1'b0, "first page beside the others");
    load_page(6, bit57, 1'b1, 1'b0, "page at bit 57 beside the others");
    load_page(6, bit58, 1'b1, 1'b0, "page at bit 58 beside the others");
    load_page(6, both, 1'b1, 1'b0, "page at bits 57 and 58 beside the others");

    // GPA[59] is above the tag and out of range: no hit, and the miss walks
    load_page(6, bit58 | 64'd1 << 47, 1'b0, 1'b1, "page at bit 58 with GPA bit 59 set");
    load_page(6, bit58, 1'b1, 1'b0, "page at bit 58 after the address out of range");

    contexts[6].g_mode = MODE_SV48;
    drop_maps(first_new);
    flush_all();
    l2_retry_pct = 8;
    test_end();
  endtask

  // A 256 TiB leaf of Sv57, V=0 and VS-stage over Sv57x4: it hits across
  // its whole range, and a 4 KiB ADDR action inside it removes it
  task automatic test_huge_page(input int unsigned ctx);
    longint unsigned base;
    int unsigned     first_new;
    int              index;
    pt_action_t      list      [$];
    pt_mode_e        s_mode;
    pt_mode_e        g_mode;
    test_begin($sformatf("256 TiB leaf hit and removed by a 4 KiB ADDR action, context %0d", ctx));
    l2_retry_pct = 0;
    s_mode       = contexts[ctx].s_mode;
    g_mode       = contexts[ctx].g_mode;
    contexts[ctx].s_mode = MODE_SV57;
    if (contexts[ctx].virt) begin
      contexts[ctx].g_mode = MODE_SV57;
    end
    base      = 64'h30_0000_0000;
    first_new = map_count;
    index     = sv57_map(ctx, base, 4);
    flush_all();

    load_page(ctx, base + 64'h1234_5678, 1'b0, 1'b0, "first page of the leaf");
    if (dut.u_array.valid_q != ENTRIES'(1) || dut.u_array.entry_q[0].size != PG_256T) begin
      fail("no 256 TiB entry written");
    end
    load_page(ctx, base + 64'h8_7654_3210, 1'b1, 1'b0, "far page of the leaf");
    load_page(ctx, base + 64'hF_FFFF_FFFF, 1'b1, 1'b0, "last page of the leaf");
    load_page(ctx, base, 1'b1, 1'b0, "first page of the leaf");
    load_page(ctx, base + 64'h10_0000_0000, 1'b0, 1'b0, "page past the leaf");

    list.delete();
    list.push_back(action_of(SD_ADDR, contexts[ctx].virt, 1'b0, 1'b0, ctx,
                             base + 64'h5_0000_0123, 1));
    apply_actions(list, 1'b0);
    if (dut.u_array.valid_q != '0) begin
      fail("256 TiB entry kept by an ADDR action inside it");
    end
    load_page(ctx, base + 64'h1234_5678, 1'b0, 1'b0, "leaf after its ADDR action");

    contexts[ctx].s_mode = s_mode;
    contexts[ctx].g_mode = g_mode;
    drop_maps(first_new);
    flush_all();
    l2_retry_pct = 8;
    test_end();
  endtask

  // An ADDR range from the top of the 47-bit page number on to page 1, and
  // Sv57 addresses that are not sign extended but equal a cached page in
  // every tag bit
  task automatic test_sv57_range();
    longint unsigned top;
    int unsigned     first_new;
    int              index;
    pt_action_t      list      [$];
    test_begin("ADDR range wrapping at the top of the tag, and Sv57 range check");
    l2_retry_pct       = 0;
    contexts[0].s_mode = MODE_SV57;
    top                = 64'hF_FFFF_FFFF_FFFF;
    first_new          = map_count;
    index              = sv57_map(0, top - 3, 0);
    index              = sv57_map(0, top, 0);
    index              = sv57_map(0, 64'h0, 0);
    index              = sv57_map(0, 64'h1, 0);
    index              = sv57_map(0, 64'h2, 0);
    flush_all();

    load_page(0, top - 3, 1'b0, 1'b0, "page 4 below the top");
    load_page(0, top, 1'b0, 1'b0, "top page");
    load_page(0, 64'h0, 1'b0, 1'b0, "page 0");
    load_page(0, 64'h1, 1'b0, 1'b0, "page 1");
    load_page(0, 64'h2, 1'b0, 1'b0, "page 2");

    // The range covers the two top pages of the tag and pages 0 and 1
    list.delete();
    list.push_back(action_of(SD_ADDR, 1'b0, 1'b0, 1'b0, 0, top - 1, 4));
    apply_actions(list, 1'b0);
    load_page(0, top - 3, 1'b1, 1'b0, "page 4 below the top after the range");
    load_page(0, 64'h2, 1'b1, 1'b0, "page 2 after the range");
    load_page(0, top, 1'b0, 1'b0, "top page after the range");
    load_page(0, 64'h0, 1'b0, 1'b0, "page 0 after the range");
    load_page(0, 64'h1, 1'b0, 1'b0, "page 1 after the range");

    // VA[58:56] set with VA[63:59] clear, and VA[60] set above page 2: the
    // tag bits equal a cached page's, but VA[63:57] does not extend VA[56]
    load_page(0, (top - 3) & 64'h7FFF_FFFF_FFFF, 1'b0, 1'b1, "upper page without sign extension");
    load_page(0, 64'h2 | 64'd1 << 48, 1'b0, 1'b1, "page 2 with VA bit 60 set");
    load_page(0, top - 3, 1'b1, 1'b0, "upper page after the addresses out of range");
    load_page(0, 64'h2, 1'b1, 1'b0, "page 2 after the addresses out of range");

    contexts[0].s_mode = MODE_SV48;
    drop_maps(first_new);
    flush_all();
    l2_retry_pct = 8;
    test_end();
  endtask

  // ===========================================================================
  // Ranges at the end of a 2 MiB frame
  // ===========================================================================
  // Page number of a tag as the context forms it, sign extended in the modes
  // that have an upper half
  function automatic longint unsigned tag_page(input int unsigned ctx,
                                               input longint unsigned tag);
    longint unsigned page;
    int              sign;
    page = tag & ((64'd1 << VPN_W) - 1);
    unique case (contexts[ctx].s_mode)
      MODE_SV39: sign = 26;
      MODE_SV48: sign = 35;
      MODE_SV57: sign = 44;
      default:   sign = -1;
    endcase
    if (sign >= 0 && page[sign]) begin
      page |= (64'd1 << 52) - (64'd1 << sign);
    end
    return page;
  endfunction

  // Valid entry of one size that holds a tag, or -1
  function automatic int entry_slot(input longint unsigned tag, input int unsigned size);
    longint unsigned want;
    want = (tag & ((64'd1 << VPN_W) - 1)) >> (9 * size);
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (dut.u_array.valid_q[e] && int'(dut.u_array.entry_q[e].size) == size
          && 64'(dut.u_array.entry_q[e].vpn) >> (9 * size) == want) begin
        return int'(e);
      end
    end
    return -1;
  endfunction

  // Entries of one size lie in the range's first frame, the next frame and
  // the frame after. The range starts at page 500 of the first frame and
  // ends at its page 511 or, one page longer, at page 0 of the next frame.
  // Each entry is expected kept or removed from where it lies, and then
  // found there or missed.
  task automatic frame_purge(input pt_sd_kind_e kind, input string kind_name,
                             input int unsigned ctx, input longint unsigned frame,
                             input int unsigned size, input bit crosses);
    longint unsigned  mask;
    longint unsigned  tags      [$];
    int unsigned      near      [$];
    int unsigned      low       [$];
    bit               gone      [$];
    int               slot      [$];
    bit [GHASH_W-1:0] hash      [3];
    int unsigned      first_new;
    int               index;
    pt_action_t       list      [$];
    string            what;

    mask = (64'd1 << VPN_W) - 1;
    what = $sformatf("%s of %0d pages from frame %h, %s entries", kind_name, crosses ? 13 : 12,
                     frame, size == 0 ? "4 KiB" : size == 1 ? "2 MiB" : "1 GiB");

    // Entry pages, each with the first of the three frames it lies in
    if (size == 0) begin
      int unsigned frame_index[6] = '{0, 0, 0, 1, 1, 2};
      int unsigned frame_page [6] = '{499, 505, 511, 0, 1, 0};
      foreach (frame_index[p]) begin
        tags.push_back((((frame + frame_index[p]) << 9) + frame_page[p]) & mask);
        near.push_back(frame_index[p]);
        low.push_back(frame_page[p]);
      end
    end else begin
      for (int unsigned k = 0; k < 3; k++) begin
        longint unsigned tag;
        bit              seen;
        tag  = ((frame + k) << 9) & mask & ~(pages_of(size) - 1);
        seen = 1'b0;
        foreach (tags[p]) begin
          seen |= tags[p] == tag;
        end
        if (!seen) begin
          tags.push_back(tag);
          near.push_back(k);
          low.push_back(0);
        end
      end
    end

    // ADDR removes what overlaps the range. GPA removes every entry of a
    // frame the range touches, and a 1 GiB entry always (gbig).
    foreach (tags[p]) begin
      if (kind == SD_GPA && size >= 2) begin
        gone.push_back(1'b1);
      end else if (kind == SD_ADDR && size == 0) begin
        gone.push_back(near[p] == 0 ? low[p] >= 500 : near[p] == 1 && crosses && low[p] == 0);
      end else begin
        gone.push_back(near[p] == 0 || (near[p] == 1 && crosses));
      end
    end

    // The three frames must differ in their guest hash, or a kept entry
    // would be an allowed overpurge
    if (kind == SD_GPA) begin
      for (int unsigned k = 0; k < 3; k++) begin
        hash[k] = pt_ghash(FULL_VPN_W'(((frame + k) << 9) & mask));
      end
      if (hash[0] == hash[1] || hash[1] == hash[2] || hash[0] == hash[2]) begin
        fail($sformatf("%s: frames share a guest hash", what));
      end
    end

    first_new = map_count;
    foreach (tags[p]) begin
      index = sv57_map(ctx, tag_page(ctx, tags[p]), size);
      maps[index].gbig = contexts[ctx].virt && size >= 2;
    end
    flush_all();
    foreach (tags[p]) begin
      load_page(ctx, tag_page(ctx, tags[p]), 1'b0, 1'b0, $sformatf("%s: page %h", what, tags[p]));
      slot.push_back(entry_slot(tags[p], size));
      if (slot[p] < 0) begin
        fail($sformatf("%s: no entry written for page %h", what, tags[p]));
      end
    end

    list.push_back(action_of(kind, contexts[ctx].virt, 1'b0, 1'b0, ctx,
                             tag_page(ctx, (frame << 9) + 500), crosses ? 13 : 12));
    apply_actions(list, 1'b0);
    foreach (tags[p]) begin
      if (slot[p] >= 0 && dut.u_array.valid_q[slot[p]] == gone[p]) begin
        fail($sformatf("%s: entry of page %h %s", what, tags[p], gone[p] ? "kept" : "removed"));
      end
    end
    foreach (tags[p]) begin
      load_page(ctx, tag_page(ctx, tags[p]), !gone[p], 1'b0,
                $sformatf("%s: page %h after the action", what, tags[p]));
    end

    drop_maps(first_new);
    flush_all();
  endtask

  task automatic test_frame_end(input pt_sd_kind_e kind, input string kind_name,
                                input int unsigned ctx, input longint unsigned frame,
                                input string where);
    test_begin($sformatf("%s range to or across the end of %s", kind_name, where));
    l2_retry_pct = 0;
    for (int unsigned size = 0; size < 3; size++) begin
      frame_purge(kind, kind_name, ctx, frame, size, 1'b0);
      frame_purge(kind, kind_name, ctx, frame, size, 1'b1);
    end
    l2_retry_pct = 8;
    test_end();
  endtask

  task automatic test_purge_kinds();
    test_begin("purge of every kind and flush");
    for (int unsigned round = 0; round < 40; round++) begin
      traffic(150, 90, 32'hCF);
      shootdown(1 + rnd(3), round % 10 == 9);
    end
    wait_idle(2000);
    test_end();
  endtask

  // Errors are injected at the fill, by forcing the parity written or the
  // overlap compare, so that the next hit finds them
  // Error log detail of an L1 entry: [15:8] entry, [0] DTLB
  function automatic logic [55:0] error_detail(input int unsigned entry);
    logic [55:0] detail;
    detail       = '0;
    detail[15:8] = 8'(entry);
    detail[0]    = ENTRIES == DTLB_ENTRIES;
    return detail;
  endfunction

  // Value forced onto the parity written, static for the force
  logic forced_parity;

  task automatic flush_all();
    hold = 1'b1;
    step();
    flush = 1'b1;
    step();
    hold = 1'b0;
  endtask

  task automatic test_parity();
    int unsigned tag;
    int          first;
    bit          seen;
    int unsigned misses;
    test_begin("parity error and multiple hit");
    l2_retry_pct    = 0;
    errors_expected = 1'b1;
    first = easy_map(0, 0, 18);

    // Wrong parity: one of the two forced values differs from the right one
    for (int unsigned value = 0; value < 2; value++) begin
      flush_all();
      forced_parity = value[0];
      force dut.u_array.write_parity = forced_parity;
      send(user_load(0, first), tag);
      wait_idle(200);
      release dut.u_array.write_parity;
      if (dut.u_array.parity_q[0] != ^dut.u_array.entry_q[0]) begin
        break;
      end
    end
    send(user_load(0, first), tag);
    seen = 1'b0;
    for (int unsigned n = 0; n < 4; n++) begin
      seen |= err_valid && err.kind == ERR_L1_PARITY && err.info == error_detail(0);
      step();
    end
    if (!seen) begin
      fail("no parity error report for entry 0");
    end
    wait_idle(200);
    if (dut.u_array.parity_q[0] != ^dut.u_array.entry_q[0]) begin
      fail("entry with bad parity not replaced");
    end

    // Second copy: a D-bit upgrade that misses the entry already held
    flush_all();
    maps[first].perm.d = 1'b0;
    send(user_load(0, first), tag);
    wait_idle(200);
    force dut.u_array.overlap = '0;
    begin
      tb_req_t r;
      r        = user_load(0, first);
      r.access = ACC_STORE;
      r.adue   = 1'b1;
      send(r, tag);
    end
    wait_idle(200);
    release dut.u_array.overlap;
    if (dut.u_array.valid_q[1:0] != 2'b11) begin
      fail("no second copy made");
    end
    misses = miss_count;
    rsp_log_cycle.delete();
    send(user_load(0, first), tag);
    seen = 1'b0;
    for (int unsigned n = 0; n < 8; n++) begin
      seen |= err_valid && err.kind == ERR_L1_MULTIHIT && err.info == error_detail(0);
      step();
    end
    wait_idle(200);
    if (miss_count == misses || rsp_log_cycle.size() != 1
        || rsp_log_cycle[0] <= pending_cycle[tag] + 2) begin
      fail("multiple hit not turned into a miss");
    end
    if (!seen) begin
      fail("no multiple hit report");
    end
    wait_idle(200);
    errors_expected = 1'b0;
    l2_retry_pct    = 8;
    test_end();
  endtask

  task automatic test_random(input int unsigned rounds);
    test_begin("random traffic with shootdowns");
    for (int unsigned round = 0; round < rounds; round++) begin
      l2_delay_max = chance(30) ? 60 : 12;
      l2_ready_pct = chance(30) ? 30 : 90;
      traffic(400, chance(50) ? 95 : 40, 32'hFF);
      if (chance(60)) begin
        shootdown(1 + rnd(2), chance(10));
      end
    end
    wait_idle(5000);
    l2_delay_max = 20;
    l2_ready_pct = 80;
    test_end();
  endtask

  // ===========================================================================
  // Misses of an earlier context
  // ===========================================================================
  function automatic int unsigned page_copies(input int map_index);
    int unsigned copies;
    copies = 0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (dut.u_array.valid_q[e]
          && dut.u_array.entry_q[e].vpn[VPN_W-1:0] == VPN_W'(maps[map_index].vpn)
          && dut.u_array.entry_q[e].virt == maps[map_index].virt) begin
        copies++;
      end
    end
    return copies;
  endfunction

  // Hold the L2 answers until the miss of the request just sent is taken
  task automatic wait_miss_taken();
    int unsigned n;
    n = 0;
    while (!l2_busy() && n < 100) begin
      step();
      n++;
    end
    if (!l2_busy()) begin
      fail("miss not taken by the L2 side");
    end
  endtask

  // The live registers move to other roots under the same ASID and VMID
  task automatic move_live_context();
    live_force  = moved_csr(csr);
    live_forced = 1'b1;
  endtask

  task automatic test_context_change(input int unsigned ctx);
    int          index;
    int unsigned tag;
    int unsigned misses;
    test_begin($sformatf("no fill for a miss whose context changed, context %0d", ctx));
    l2_retry_pct = 0;
    l2_delay_max = 0;
    flush_all();

    // Change with the miss outstanding, answered three cycles after the change
    if (easy_map(ctx, 0, 11) < 0) begin
      fail("too few pages in the context");
    end
    index = easy_map(ctx, 0, 8);
    l2_hold_answers = 1'b1;
    send(user_load(ctx, index), tag);
    wait_miss_taken();
    move_live_context();
    step();
    step();
    l2_hold_answers = 1'b0;
    step();
    if (!fill_valid) begin
      fail("answer not sent three cycles after the change");
    end
    wait_idle(200);
    if (page_copies(index) != 0) begin
      fail("answer of a changed context written");
    end
    live_forced = 1'b0;

    // A request of the new context does not join the old miss. Its own miss
    // is written, the old one is not.
    index = easy_map(ctx, 0, 9);
    l2_hold_answers = 1'b1;
    misses = miss_count;
    send(user_load(ctx, index), tag);
    wait_miss_taken();
    move_live_context();
    step();
    step();
    moved_root = 1'b1;
    send(user_load(ctx, index), tag);
    moved_root = 1'b0;
    for (int unsigned n = 0; n < 6; n++) begin
      step();
    end
    if (miss_count - misses != 2) begin
      fail($sformatf("%0d miss requests for the page under two roots", miss_count - misses));
    end
    l2_hold_answers = 1'b0;
    wait_idle(300);
    if (page_copies(index) != 1) begin
      fail($sformatf("%0d copies of the page, expected the new context's only",
                     page_copies(index)));
    end
    live_forced = 1'b0;

    // A waiter of the old context replays after the answer, walks on its own
    // and is not written either
    index = easy_map(ctx, 0, 10);
    l2_hold_answers = 1'b1;
    send(user_load(ctx, index), tag);
    send(user_load(ctx, index), tag);
    wait_miss_taken();
    move_live_context();
    for (int unsigned n = 0; n < 4; n++) begin
      step();
    end
    l2_hold_answers = 1'b0;
    wait_idle(300);
    if (page_copies(index) != 0) begin
      fail("waiter of a changed context written");
    end
    live_forced = 1'b0;

    // Change and change back: answered, written or not
    index = easy_map(ctx, 0, 11);
    l2_hold_answers = 1'b1;
    send(user_load(ctx, index), tag);
    wait_miss_taken();
    move_live_context();
    step();
    live_forced = 1'b0;
    for (int unsigned n = 0; n < 4; n++) begin
      step();
    end
    l2_hold_answers = 1'b0;
    wait_idle(300);

    l2_delay_max = 20;
    l2_retry_pct = 8;
    test_end();
  endtask

  // Give a context another ASID, with every page of it
  task automatic rename_asid(input int unsigned ctx, input bit [15:0] asid);
    for (int unsigned index = 0; index < map_count; index++) begin
      if (maps[index].virt == contexts[ctx].virt && maps[index].asid == contexts[ctx].asid
          && (!contexts[ctx].virt || maps[index].vmid == contexts[ctx].vmid)) begin
        maps[index].asid = asid;
      end
    end
    contexts[ctx].asid = asid;
  endtask

  function automatic bit same_tables(input pt_wctx_t a, input pt_wctx_t b);
    return a.virt == b.virt && a.s_mode == b.s_mode && a.asid == b.asid && a.s_root == b.s_root
        && a.g_mode == b.g_mode && a.vmid == b.vmid && a.g_root == b.g_root;
  endfunction

  // A request for the page of an outstanding miss, accepted in the cycle in
  // which one root of the hart's context changes or in one of the four cycles
  // after it, keeps the ASID and VMID of the miss but must not join it. Its
  // own miss request goes out, under the new root, while the old one is still
  // unanswered.
  task automatic test_join_after_change(input int unsigned ctx, input bit [2:0] regs,
                                        input string reg_name);
    int          index;
    int unsigned tag;
    int unsigned misses;
    int unsigned changed;
    int unsigned n;
    tb_req_t     r;
    bit          taken;
    pt_wctx_t    new_ctx;
    test_begin($sformatf("no join across a change of %s, context %0d", reg_name, ctx));
    l2_retry_pct = 0;
    l2_delay_max = 0;
    moved_regs   = regs;
    index        = easy_map(ctx, 0, 8);

    for (int unsigned delay = 0; delay <= 4; delay++) begin
      flush_all();
      l2_hold_answers = 1'b1;
      misses = miss_count;
      send(user_load(ctx, index), tag);
      wait_miss_taken();

      // The change reaches the context port at this edge and the live view a
      // cycle later, as the top registers it
      r       = user_load(ctx, index);
      csr     = moved_csr(make_csr(r));
      changed = cycle;
      for (n = 0; n < delay; n++) begin
        step();
      end
      moved_root = 1'b1;
      issue(r, taken);
      new_ctx = pt_make_wctx(csr, contexts[ctx].virt);
      step();
      moved_root = 1'b0;
      if (!taken || !last_accept || pending_cycle[req.tag] != changed + delay + 1) begin
        fail($sformatf("request not accepted %0d cycles after the change", delay));
      end

      n = 0;
      while (miss_count - misses < 2 && n < 20) begin
        step();
        n++;
      end
      if (miss_count - misses != 2) begin
        fail($sformatf("accepted %0d cycles after the change: joined the old miss", delay));
      end else if (last_miss.vpn != FULL_VPN_W'(maps[index].vpn)
                   || !same_tables(last_miss.ctx, new_ctx)) begin
        fail($sformatf("accepted %0d cycles after the change: miss not of the new context",
                       delay));
      end

      l2_hold_answers = 1'b0;
      wait_idle(300);
      if (page_copies(index) != 1) begin
        fail($sformatf("accepted %0d cycles after the change: %0d copies of the page", delay,
                       page_copies(index)));
      end
    end

    moved_regs   = 3'b111;
    l2_delay_max = 20;
    l2_retry_pct = 8;
    test_end();
  endtask

  // A request of an earlier context may take the translation of an entry that
  // the live tables filled under its ASID and VMID, but never its fault. Its
  // own page lets the supervisor fetch, and the live tables map the page for
  // the user only, so the fault of their entry would be wrong. First the
  // miss is answered with the live leaf, as an L2 entry of the live context
  // would answer it. Then a waiter replays onto an L1 entry that a request of
  // the live context wrote.
  task automatic test_live_entry_fault(input int unsigned ctx);
    int              index;
    int unsigned     owner;
    int unsigned     waiter;
    int unsigned     live_tag;
    int unsigned     misses;
    tb_req_t         fetch;
    tb_req_t         load;
    pt_xlate_rsp_t   live_rsp;
    test_begin($sformatf("no fault of a live entry for an earlier context, context %0d", ctx));
    l2_retry_pct = 0;
    l2_delay_max = 0;

    index          = easy_map(ctx, 0, 12);
    maps[index].perm = '{r: 1, w: 1, x: 1, u: 0, d: 1};
    live_leaf_vpn  = maps[index].vpn;
    live_leaf_ppn  = (maps[index].ppn ^ 64'h5_5000) & 64'hFFF_FFFF_FFFF;
    live_leaf_perm = '{r: 1, w: 1, x: 1, u: 1, d: 1};
    fetch          = req_at(ctx, maps[index].vpn, ACC_FETCH);
    fetch.priv_u   = 1'b0;

    // Fill path
    flush_all();
    l2_hold_answers = 1'b1;
    send(fetch, owner);
    wait_miss_taken();
    move_live_context();
    for (int unsigned n = 0; n < 4; n++) begin
      step();
    end
    live_leaf_on    = 1'b1;
    live_leaf_gone  = 1'b1;
    misses          = miss_count;
    l2_hold_answers = 1'b0;
    wait_idle(300);
    if (miss_count - misses != 1 || !last_miss.must_walk) begin
      fail($sformatf("%0d misses after the live leaf, the last must-walk %0d",
                     miss_count - misses, last_miss.must_walk));
    end
    live_leaf_on = 1'b0;
    live_forced  = 1'b0;

    // Hit path: the live request's miss is answered first and written, then
    // the earlier context's miss with its own leaf, and its waiter replays
    flush_all();
    l2_hold_answers = 1'b1;
    send(fetch, owner);
    wait_miss_taken();
    misses = miss_count;
    send(fetch, waiter);
    move_live_context();
    for (int unsigned n = 0; n < 4; n++) begin
      step();
    end
    load       = user_load(ctx, index);
    moved_root = 1'b1;
    send(load, live_tag);
    moved_root = 1'b0;
    live_rsp       = '0;
    live_rsp.tag   = TAG_W'(live_tag);
    live_rsp.paddr = PA_W'({live_leaf_ppn[PPN_W-1:0], load.va[11:0]});
    expect_force[live_tag]  = live_rsp;
    expect_forced[live_tag] = 1'b1;
    for (int unsigned n = 0; n < 6; n++) begin
      step();
    end
    if (miss_count - misses != 1) begin
      fail($sformatf("%0d misses for the waiter and the live request", miss_count - misses));
    end
    live_leaf_on    = 1'b1;
    live_leaf_gone  = 1'b0;
    l2_hold_gone    = 1'b1;
    l2_hold_answers = 1'b0;
    for (int unsigned n = 0; n < 10; n++) begin
      step();
    end
    if (page_copies(index) != 1) begin
      fail("the live request's entry not written");
    end
    misses       = miss_count;
    l2_hold_gone = 1'b0;
    wait_idle(300);
    if (miss_count - misses != 1 || !last_miss.must_walk) begin
      fail($sformatf("%0d misses after the live entry, the last must-walk %0d",
                     miss_count - misses, last_miss.must_walk));
    end
    live_leaf_on = 1'b0;
    live_forced  = 1'b0;
    flush_all();

    l2_delay_max = 20;
    l2_retry_pct = 8;
    test_end();
  endtask

  task automatic test_reset_mid_traffic();
    tb_req_t r;
    bit      taken;
    test_begin("reset in mid-traffic");
    traffic(300, 90, 32'hFF);
    #3 rst_n = 1'b0;
    monitor_on = 1'b0;
    clear_model();
    @(negedge clk);
    @(negedge clk);
    if (dut.u_array.valid_q != '0 || rsp_valid || miss_valid || req_ready) begin
      fail("state survived the reset, or the port is open in reset");
    end
    r = random_req(0);
    issue(r, taken);
    rst_n = 1'b1;
    monitor_on = 1'b1;
    step();
    if (!last_accept) begin
      fail("request not taken in the first cycle after reset");
    end
    traffic(500, 90, 32'hFF);
    wait_idle(3000);
    test_end();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int unsigned seed;
    // Without +seed the simulator's own seed picks the stream
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = $urandom;
    end
    rng_state ^= longint'(seed) * 64'hD1B5_4A32_D192_ED03;
    void'(rnd64());
    $display("tb_l1tlb: %s build, %0d entries, seed %0d", HYP ? "HYP" : "NATIVE", ENTRIES, seed);
    test_name = "setup";
    clear_model();
    init_contexts();
    build_table();

    test_first_cycle();
    test_hit_timing();
    test_merge_and_order();
    test_all_busy();
    test_fill_in_place();
    test_faults_to_waiters();
    test_dep_fault_adue(0, 1'b0);
    if (HYP) begin
      test_dep_fault_adue(2, 1'b0);
      test_dep_fault_adue(2, 1'b1);
    end
    test_epoch();
    test_starving();
    test_parity();
    test_purge_directed();
    test_fill_race(0);
    test_fill_race(1);
    test_fill_back_to_back();
    test_fill_meets_purge();
    if (HYP) begin
      test_vs_bare();
      test_guest_tag_width();
      test_top_chunk();
      test_huge_page(0);
      test_huge_page(2);
      test_sv57_range();
    end

    // First frames: inside a 1 GiB page, at the end of one, and the top of the tag
    test_frame_end(SD_ADDR, "ADDR", 0, 64'h2_8123, "a 2 MiB frame");
    test_frame_end(SD_ADDR, "ADDR", 0, 64'h3_FFFF, "a 1 GiB page, a carry into VA bit 39");
    test_frame_end(SD_ADDR, "ADDR", 0, (64'd1 << (VPN_W - 9)) - 1,
                   "the top frame of the tag, wrapping to frame 0");
    if (HYP) begin
      test_frame_end(SD_GPA, "GPA", 6, 64'h2_8123, "a 2 MiB guest frame");
      test_frame_end(SD_GPA, "GPA", 6, 64'h3_FFFF, "a 1 GiB guest page, a carry into GPA bit 39");
      contexts[6].g_mode = MODE_SV57;
      test_frame_end(SD_GPA, "GPA", 6, (64'd1 << (VPN_W - 9)) - 1,
                     "the top guest frame of the tag, wrapping to frame 0");
      contexts[6].g_mode = MODE_SV48;
    end
    test_purge_kinds();
    test_context_change(0);
    if (HYP) begin
      test_context_change(2);
    end
    // The satp case runs under ASID 5, which context 3 has in the NATIVE
    // build and context 0 takes for the case in the HYP build
    if (HYP) begin
      rename_asid(0, 16'd5);
      test_join_after_change(0, 3'b001, "satp");
      rename_asid(0, 16'd1);
      test_join_after_change(2, 3'b010, "vsatp");
      test_join_after_change(2, 3'b100, "hgatp");
    end else begin
      test_join_after_change(3, 3'b001, "satp");
    end
    test_live_entry_fault(0);
    if (HYP) begin
      test_live_entry_fault(2);
    end
    test_random(60);
    test_reset_mid_traffic();

    test_begin("every request answered once");
    wait_idle(5000);
    if (any_pending() || busy) begin
      fail("requests left at the end");
    end
    $display("note: %0d answers, %0d in two cycles, %0d fill answers checked, %0d misses",
             answered, hits_on_time, owner_checks, miss_count);
    test_end();

    test_begin("replacement victim as the flat tree");
    $display("note: victim checked in %0d cycles, %0d fills on the victim, %0d random cycles",
             victim_checks, victim_fills, side_checks);
    if (victim_fills == 0) begin
      fail("no fill replaced a victim");
    end
    test_end();

    if (failed != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "unit test failed");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
