// =============================================================================
// tb_walker_race.svh : fills that race a walk's root-tag bits
// =============================================================================

// ===========================================================================
// Race census
// ===========================================================================
// While a race is watched, the bench notes the first fill that the filling
// slot writes into the watched bank, and the acceptance and first lookup of
// every slot, all on a clock of its own. A lookup before that fill cannot
// have chosen its entry.
bit          race_on;
bit          race_g;
int unsigned race_filler;
longint      race_clock;
bit          race_strobe_q;
bit          race_fill_seen;
longint      race_fill_at;
logic [31:0] race_victim;
longint      race_accept_at [WALK_SLOTS];
bit          race_looked    [WALK_SLOTS];
bit          race_hit       [WALK_SLOTS];
bit          race_hit_fill  [WALK_SLOTS];

always @(posedge clk) begin
  if (rst_n && race_on) begin
    bit          strobe;
    bit          write;
    bit          look;
    bit          hit;
    logic [31:0] victim;
    logic [31:0] chosen;
    race_clock++;
    strobe = dut.u_pwc.fill_vs_i;
    write  = dut.u_pwc.u_vs.fill_write;
    victim = 32'(dut.u_pwc.u_vs.victim);
    chosen = 32'(dut.u_pwc.u_vs.chosen);
    hit    = dut.s2_vs_hit;
    look   = dut.s2_state.phase == pt_walker_pkg::PH_LOOK;
`ifndef PT_NATIVE
    if (race_g) begin
      strobe = dut.u_pwc.fill_g_i;
      write  = dut.u_pwc.g_hyp.u_g.fill_write;
      victim = 32'(dut.u_pwc.g_hyp.u_g.victim);
      chosen = 32'(dut.u_pwc.g_hyp.u_g.chosen);
      hit    = dut.s2_g_hit;
      look   = dut.s2_state.phase == pt_walker_pkg::PH_GLOOK;
    end
`endif

    // The bank writes a fill one cycle after the strobe from S2
    if (write && race_strobe_q && !race_fill_seen) begin
      race_fill_seen = 1;
      race_fill_at   = race_clock;
      race_victim    = victim;
    end
    race_strobe_q = strobe && dut.s2_slot_q == SLOT_ID_W'(race_filler);

    if (dut.s2_live && look && !race_looked[dut.s2_slot_q]) begin
      race_looked[dut.s2_slot_q]   = 1;
      race_hit[dut.s2_slot_q]      = hit;
      race_hit_fill[dut.s2_slot_q] = hit && race_fill_seen && (chosen & race_victim) != '0;
    end
    if (dut.accept) begin
      race_accept_at[dut.free_slot] = race_clock;
      race_looked[dut.free_slot]    = 0;
    end
  end
end

task automatic race_start();
  race_clock     = 0;
  race_strobe_q  = 0;
  race_fill_seen = 0;
  for (int s = 0; s < WALK_SLOTS; s++) begin
    race_accept_at[s] = -100;
    race_looked[s]    = 1;
    race_hit[s]       = 0;
    race_hit_fill[s]  = 0;
  end
  race_on = 1;
endtask

// ===========================================================================
// Helpers
// ===========================================================================
// A page of a race: a first-stage leaf for V=0, a G-stage leaf under vsatp
// Bare for V=1
function automatic void race_map(input pt_wctx_t c, input logic [63:0] va);
  if (c.virt) begin
    map_g(c.g_root, c.g_mode, va, random_ppn(0), 0, V | R | W | U | A | D);
  end else begin
    map_s(c.s_root, c.s_mode, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | W | A | D, '0);
  end
endfunction

// Contexts of one ASID (and VMID) over two trees of the tags' stage
function automatic void race_ctxs(input bit guest, output pt_wctx_t a, output pt_wctx_t b);
  if (guest) begin
    a        = two_stage_ctx(MODE_BARE, MODE_SV39, 16'h4c0, 14'h3d);
    b        = a;
    b.g_root = alloc_host(4, 4);
  end else begin
    a        = single_ctx(MODE_SV39, 16'h4c1);
    b        = a;
    b.s_root = alloc_host(1, 1);
  end
endfunction

task automatic wait_slots_idle(input string what);
  int n;
  n = 0;
  while (dut.busy_q != '0 && n < 1000) begin
    @(posedge clk);
    n++;
  end
  if (dut.busy_q != '0) fail($sformatf("%s: walk slots still busy", what));
endtask

// ===========================================================================
// Race of a fill and the acceptances of new walks
// ===========================================================================
// The walk in slot 0 fills the level 1 entry of one 2 MiB region, and new
// walks to the next pages of that region take slots 1 and up on
// consecutive cycles. The fill's memory answer is held and let go at each
// offset in turn from the first request, so that the fill lands before, in
// and after each acceptance cycle. A new walk runs under the filling walk's
// roots or under the other tree of the same ASID and VMID, whose region is
// cold. Each raced slot last held a walk under the opposite roots, so that
// root bits kept from that walk give the wrong answer. After the fill, the
// first lookup must choose the filled entry under the same roots and hit
// nothing under the other.
task automatic root_race(input string what, input bit guest, input bit same[$],
                         input logic [63:0] base, output int unsigned in_cycle[$],
                         output int unsigned after_cycle[$], output int unsigned between);
  pt_wctx_t          a;
  pt_wctx_t          b;
  pt_wctx_t          w;
  pt_action_t        acts[$];
  logic [DSEQ_W-1:0] dseq;
  logic       [63:0] filled_page;
  int                waited;
  int                push_at;
  int                release_at;

  in_cycle.delete();
  after_cycle.delete();
  between = 0;
  foreach (same[k]) begin
    in_cycle.push_back(0);
    after_cycle.push_back(0);
  end
  dseq = done_dseq;

  for (int offset = -6; offset <= 6; offset++) begin
    // Empty banks and fresh trees
    wait_idle();
    acts = '{action(SD_ALL, 1'b0, 1'b1, 0, 0)};
    dseq++;
    send_purge(dseq, acts, '0);
    wait_done(dseq, 40);
    race_ctxs(guest, a, b);
    filled_page = base + 64'h20_0000;
    race_map(a, base);
    race_map(a, filled_page);
    race_map(b, base + 64'h4000_0000);
    race_map(a, base + 64'h4000_0000 + 64'h1000);
    foreach (same[k]) begin
      race_map(same[k] ? a : b, filled_page + 64'h1000 * (k + 1));
    end

    // Slot history: the upper levels of a, then a walk under the other
    // roots in each raced slot
    wait_slots_idle(what);
    mem_hold = '1;
    @(negedge clk);
    queue[0].push_back(make_req(a, base, ACC_LOAD, a.virt, 0));
    foreach (same[k]) begin
      w = same[k] ? b : a;
      @(negedge clk);
      queue[2 + k].push_back(make_req(w, base + 64'h4000_0000 + 64'h1000 * (same[k] ? 0 : 1),
                                      ACC_LOAD, w.virt, 1));
    end
    repeat (8) @(negedge clk);
    mem_hold = '0;
    wait_idle();
    foreach (same[k]) begin
      w = same[k] ? b : a;
      if (dut.slot_q[k+1].req.ctx != w) begin
        fail($sformatf("%s, offset %0d: slot %0d does not hold its earlier walk", what, offset,
                       k + 1));
      end
    end

    // Filling walk, held at its level 1 read
    wait_slots_idle(what);
    mem_hold[0] = 1'b1;
    queue[0].push_back(make_req(a, filled_page, ACC_LOAD, a.virt, 2));
    waited = 0;
    while (mem_ops.size() == 0 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (mem_ops.size() == 0 || mem_ops[0].slot != '0) begin
      fail($sformatf("%s, offset %0d: filling walk issued no read from slot 0", what, offset));
    end
    repeat (lat_max + 2) @(negedge clk);

    // New walks on consecutive cycles, the answer let go at the offset
    race_g      = guest;
    race_filler = 0;
    race_start();
    push_at    = offset < 0 ? -offset : 0;
    release_at = offset < 0 ? 0 : offset;
    for (int t = 0; t <= push_at + release_at + same.size(); t++) begin
      @(negedge clk);
      if (t >= push_at && t < push_at + same.size()) begin
        int k;
        k = t - push_at;
        w = same[k] ? a : b;
        queue[2 + k].push_back(make_req(w, filled_page + 64'h1000 * (k + 1), ACC_LOAD, w.virt,
                                        3));
      end
      if (t == release_at) mem_hold = '0;
    end
    wait_idle();
    race_on = 0;

    if (!race_fill_seen) begin
      fail($sformatf("%s, offset %0d: the held walk wrote no fill", what, offset));
      continue;
    end
    for (int k = 1; k < same.size(); k++) begin
      if (race_fill_at == race_accept_at[k+1] && race_fill_at == race_accept_at[k] + 1) between++;
    end
    foreach (same[k]) begin
      longint lag;
      lag = race_fill_at - race_accept_at[k+1];
      if (lag == 0) in_cycle[k]++;
      if (lag == 1) after_cycle[k]++;
      if (lag != 0 && lag != 1) continue;
      if (same[k] && !race_hit_fill[k+1]) begin
        fail($sformatf("%s, offset %0d: walk in slot %0d under the same roots missed the entry filled %0d cycle(s) after its acceptance",
                       what, offset, k + 1, lag));
      end
      if (!same[k] && race_hit[k+1]) begin
        fail($sformatf("%s, offset %0d: walk in slot %0d under other roots hit, %0d cycle(s) after its acceptance",
                       what, offset, k + 1, lag));
      end
    end
  end
endtask

// ===========================================================================
// Tests
// ===========================================================================
task automatic test_root_race();
  int unsigned mark;
  int unsigned in_cycle[$];
  int unsigned after_cycle[$];
  int unsigned between;
  int unsigned saved_ready;
  int unsigned saved_min;
  int unsigned saved_max;
  begin_test("fills in and after the acceptance cycle of a walk", mark);
  do_reset();
  saved_ready   = mem_ready_pct;
  saved_min     = lat_min;
  saved_max     = lat_max;
  mem_ready_pct = 100;
  lat_min       = 8;
  lat_max       = 8;

  for (int guest = 0; guest <= (HYP ? 1 : 0); guest++) begin
    string stage;
    stage = guest ? "G-stage tree" : "first-stage tree";

    // One new walk under each kind of roots
    for (int k = 0; k < 2; k++) begin
      string what;
      what = $sformatf("%s, %s", stage, k == 0 ? "same roots" : "other root, same tags");
      root_race(what, guest, '{k == 0}, 64'h0000_0026_0000_0000, in_cycle, after_cycle, between);
      $display("[%0d] %s: fill in the acceptance cycle %0d times, in the cycle after %0d times",
               cycle, what, in_cycle[0], after_cycle[0]);
      if (in_cycle[0] == 0) fail($sformatf("%s: no fill landed in the acceptance cycle", what));
      if (after_cycle[0] == 0) fail($sformatf("%s: no fill landed in the cycle after", what));
    end

    // Two acceptances back to back, the second in the cycle of the fill
    begin
      string what;
      what = $sformatf("%s, back to back", stage);
      root_race(what, guest, '{1'b1, 1'b0}, 64'h0000_0026_0000_0000, in_cycle, after_cycle,
                between);
      $display("[%0d] %s: fill in the second acceptance cycle %0d times", cycle, what, between);
      if (between == 0) fail($sformatf("%s: no fill landed in the second acceptance cycle", what));
    end
  end

  mem_ready_pct = saved_ready;
  lat_min       = saved_min;
  lat_max       = saved_max;
  end_test("fills in and after the acceptance cycle of a walk", mark);
endtask
