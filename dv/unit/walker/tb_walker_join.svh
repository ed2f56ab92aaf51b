// =============================================================================
// tb_walker_join.svh : walk join tests of tb_walker
// =============================================================================

// ===========================================================================
// Join census
// ===========================================================================
int unsigned joins = 0;
int unsigned fresh_matches = 0;
int unsigned chosen_without_credit = 0;

// Joins, and first steps that match a slot still before its own first step.
// Such a slot is no target, because it may join another walk and leave.
always @(posedge clk) begin
  if (rst_n && dut.s2_join) begin
    joins++;
  end
  if (rst_n && dut.s2_live && (dut.s2_pick_q & dut.lead_q) == '0
      && (dut.join_row & dut.busy_q & ~dut.lead_q) != '0) begin
    fresh_matches++;
  end
  if (rst_n && (dut.join_next_q & ~dut.credit_ok) != '0) begin
    chosen_without_credit++;
  end
end

// A busy slot of the hart
function automatic bit hart_in_slot(input int h);
  for (int s = 0; s < WALK_SLOTS; s++) begin
    if (dut.busy_q[s] && dut.hart_q[s] == HART_W'(h)) begin
      return 1;
    end
  end
  return 0;
endfunction

task automatic wait_slot(input int h, input string what);
  int n;
  n = 0;
  while (!hart_in_slot(h) && n < 100) begin
    @(posedge clk);
    n++;
  end
  if (!hart_in_slot(h)) fail($sformatf("%s: walk of hart %0d never took a slot", what, h));
endtask

task automatic wait_record(input int h, input string what);
  int n;
  n = 0;
  while (!dut.join_valid_q[h] && n < 100) begin
    @(posedge clk);
    n++;
  end
  if (!dut.join_valid_q[h]) fail($sformatf("%s: hart %0d joined no walk", what, h));
endtask

task automatic wait_answer(input int h, input string what, input int limit);
  int n;
  n = 0;
  while (busy[h] && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (busy[h]) fail($sformatf("%s: hart %0d unanswered after %0d cycles", what, h, limit));
endtask

// Requests of two harts at once, and the joins they make
task automatic join_race(input string what, input int first, input pt_walk_req_t a,
                         input int second, input pt_walk_req_t b, input int unsigned want_joins);
  int unsigned prior;
  prior = joins;
  queue[first].push_back(a);
  queue[second].push_back(b);
  wait_idle();
  if (joins - prior != want_joins) begin
    fail($sformatf("%s: %0d joins, expected %0d", what, joins - prior, want_joins));
  end
endtask

// ===========================================================================
// Tests
// ===========================================================================

// Harts with the same request take one walk, each answered with its own id
task automatic test_join_same();
  int unsigned       mark;
  pt_wctx_t          c;
  logic       [63:0] va;
  int unsigned       prior;
  int unsigned       prior_joins;
  int                harts [$];
  begin_test("harts with one request share one walk", mark);
  do_reset();

  // Two harts, cold Sv48
  c  = single_ctx(MODE_SV48, 16'h5e0);
  va = 64'h0000_3c3c_2000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | W | A | D, '0);
  prior = reads;
  join_race("two harts", 0, make_req(c, va, ACC_LOAD, 1'b0, 3), 9,
            make_req(c, va, ACC_LOAD, 1'b0, 5), 1);
  if (reads - prior != 4) fail($sformatf("two harts read %0d PTEs, expected 4", reads - prior));
  expect_leaf("two harts, hart 0", last_rsp[0], PG_4K);
  expect_leaf("two harts, hart 9", last_rsp[9], PG_4K);
  if (last_rsp[0].id != 3 || last_rsp[9].id != 5) fail("two harts: answers carry the wrong ids");

  // Six harts on one slot, with a store that sets A and D
  c  = single_ctx(MODE_SV39, 16'h5e1);
  va = 64'h0000_0011_2220_0000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | W, '0);
  harts       = '{1, 2, 4, 7, 11, 15};
  prior       = reads;
  prior_joins = joins;
  c.adue      = 1'b1;
  foreach (harts[i]) begin
    queue[harts[i]].push_back(make_req(c, va, ACC_STORE, 1'b0, MSHR_ID_W'(i)));
  end
  wait_idle();
  if (joins - prior_joins != 5) begin
    fail($sformatf("six harts: %0d joins, expected 5", joins - prior_joins));
  end
  if (reads - prior != 3) fail($sformatf("six harts read %0d PTEs, expected 3", reads - prior));
  foreach (harts[i]) begin
    expect_leaf($sformatf("six harts, hart %0d", harts[i]), last_rsp[harts[i]], PG_4K);
    if (last_rsp[harts[i]].id != MSHR_ID_W'(i)) fail($sformatf("six harts: hart %0d id", harts[i]));
  end

  // A two-stage walk, cold Sv39 over Sv39x4. The walk's own G-stage entries
  // serve its later VS tables, which sit in adjacent guest pages.
  if (HYP) begin
    c  = two_stage_ctx(MODE_SV39, MODE_SV39, 16'h5e2, 14'h52);
    va = 64'h0000_0033_4440_0000;
    void'(map_guest(c, va, 0, V | R | X | U | A | D, 0, V | R | X | U | A | D));
    prior = reads;
    join_race("two-stage", 3, make_req(c, va, ACC_FETCH, 1'b1, 6), 12,
              make_req(c, va, ACC_FETCH, 1'b1, 2), 1);
    if (reads - prior != 11) fail($sformatf("two-stage read %0d PTEs, expected 11", reads - prior));
    expect_leaf("two-stage, hart 3", last_rsp[3], PG_4K);
    expect_leaf("two-stage, hart 12", last_rsp[12], PG_4K);
  end
  end_test("harts with one request share one walk", mark);
endtask

// A request that differs in any one field walks on its own. The walk caches
// keep a hart's entries by ASID and VMID, so a change of root alone runs on
// harts that have not walked the other tables.
task automatic test_join_differ();
  int unsigned  mark;
  pt_wctx_t     c;
  pt_wctx_t     other;
  pt_walk_req_t a;
  pt_walk_req_t b;
  logic  [63:0] va;
  string        what;
  begin_test("requests that differ in one field are not joined", mark);
  do_reset();
  c = single_ctx(MODE_SV48, 16'h5e4);
  for (int k = 0; k < 10; k++) begin
    va = 64'h0000_4d4d_0000_0000 + 64'h20_0000 * k;
    map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0,
          V | R | W | X | A | D, '0);
    a = make_req(c, va, ACC_LOAD, 1'b0, 1);
    b = make_req(c, va, ACC_LOAD, 1'b0, 2);
    unique case (k)
      0: what = "same request";
      1: begin
        what     = "access";
        b.access = ACC_STORE;
      end
      2: begin
        what     = "priv_u";
        b.priv_u = 1'b1;
      end
      3: begin
        what   = "hlvx";
        b.hlvx = 1'b1;
      end
      4: begin
        what       = "SUM";
        b.ctx.sum  = 1'b1;
      end
      5: begin
        what      = "MXR";
        b.ctx.mxr = 1'b1;
      end
      6: begin
        what       = "ADUE";
        b.ctx.adue = 1'b1;
      end
      7: begin
        what       = "ASID";
        b.ctx.asid = 16'h5e5;
      end
      8: begin
        what         = "first-stage root";
        other        = c;
        other.s_root = alloc_host(1, 1);
        map_s(other.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0,
              V | R | W | X | A | D, '0);
        b.ctx = other;
      end
      default: begin
        what  = "page";
        b.vpn = b.vpn + 1'b1;
        map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va + 64'h1000, random_ppn(0), 0,
              V | R | W | X | A | D, '0);
      end
    endcase
    if (k == 8) begin
      join_race(what, 14, a, 15, b, 0);
    end else begin
      join_race(what, 5, a, 6, b, k == 0);
    end
  end

  // G-stage fields, under vsatp Bare
  if (HYP) begin
    c = two_stage_ctx(MODE_BARE, MODE_SV48, 16'h5e6, 14'h56);
    for (int k = 0; k < 6; k++) begin
      va = 64'h0000_0012_0000_0000 + 64'h20_0000 * k;
      map_g(c.g_root, MODE_SV48, va, random_ppn(0), 0, V | R | W | X | U | A | D);
      a = make_req(c, va, ACC_LOAD, 1'b1, 1);
      b = make_req(c, va, ACC_LOAD, 1'b1, 2);
      unique case (k)
        0: what = "same guest request";
        1: begin
          what       = "VMID";
          b.ctx.vmid = 14'h57;
        end
        2: begin
          what         = "G-stage root";
          other        = c;
          other.g_root = alloc_host(4, 4);
          map_g(other.g_root, MODE_SV48, va, random_ppn(0), 0, V | R | W | X | U | A | D);
          b.ctx = other;
        end
        3: begin
          what        = "G-stage MXR";
          b.ctx.g_mxr = 1'b1;
        end
        4: begin
          what         = "G-stage ADUE";
          b.ctx.g_adue = 1'b1;
        end
        default: begin
          what     = "V";
          b.ctx    = single_ctx(MODE_SV48, 16'h5e6);
          b.priv_u = 1'b1;
          map_s(b.ctx.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0,
                V | R | W | X | U | A | D, '0);
        end
      endcase
      if (k == 2) begin
        join_race(what, 11, a, 12, b, 0);
      end else begin
        join_race(what, 10, a, 13, b, k == 0);
      end
    end
  end
  end_test("requests that differ in one field are not joined", mark);
endtask

// A purge that ends walks answers a joined walk RETRY when it targets the
// joining hart or the hart of the walk it waits on
task automatic test_join_purge();
  int unsigned       mark;
  pt_wctx_t          c;
  logic       [63:0] va;
  pt_action_t        acts[$];
  logic [DSEQ_W-1:0] dseq;
  int unsigned       prior;
  begin_test("ending purges of a joined walk", mark);
  do_reset();
  dseq    = '0;
  lat_min = 60;
  lat_max = 80;
  c       = single_ctx(MODE_SV48, 16'h5e8);

  for (int k = 0; k < 2; k++) begin
    string what;
    what = k == 0 ? "purge of the joining hart" : "purge of the leading hart";
    va = 64'h0000_5151_0000_0000 + 64'h4000_0000 * k;
    map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[2].push_back(make_req(c, va, ACC_LOAD, 1'b0, 1));
    wait_slot(2, what);
    queue[8].push_back(make_req(c, va, ACC_LOAD, 1'b0, 4));
    wait_record(8, what);
    acts = '{action(SD_ASID, 1'b0, 1'b0, 16'h5e8, 0)};
    dseq++;
    send_purge(dseq, acts, NUM_HARTS'(1) << (k == 0 ? 8 : 2));
    wait_idle();
    if (last_rsp[8].result != RES_RETRY) begin
      fail($sformatf("%s: joining hart not answered RETRY", what));
    end
    if (k == 0) begin
      expect_leaf($sformatf("%s, leading hart", what), last_rsp[2], PG_4K);
    end else if (last_rsp[2].result != RES_RETRY) begin
      fail($sformatf("%s: leading hart not answered RETRY", what));
    end
    if (last_rsp[8].id != 4 || last_rsp[2].id != 1) begin
      fail($sformatf("%s: answers carry the wrong ids", what));
    end
  end

  // An ADDR purge ends nothing: a joined walk answers as it is
  va = 64'h0000_5151_8000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  queue[2].push_back(make_req(c, va, ACC_LOAD, 1'b0, 2));
  wait_slot(2, "ADDR purge after the join");
  queue[8].push_back(make_req(c, va, ACC_LOAD, 1'b0, 3));
  wait_record(8, "ADDR purge after the join");
  acts = '{action(SD_ADDR, 1'b0, 1'b0, 16'h5e8, 0)};
  acts[0].vpn = FULL_VPN_W'(va >> 12);
  dseq++;
  send_purge(dseq, acts, NUM_HARTS'(1) << 8 | NUM_HARTS'(1) << 2);
  wait_idle();
  expect_leaf("ADDR purge after the join, hart 2", last_rsp[2], PG_4K);
  expect_leaf("ADDR purge after the join, hart 8", last_rsp[8], PG_4K);

  // A walk met by an ADDR purge has lost its fill right, so a later request
  // walks on its own
  va = 64'h0000_5152_0000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  prior = joins;
  queue[2].push_back(make_req(c, va, ACC_LOAD, 1'b0, 1));
  wait_slot(2, "ADDR purge before the second request");
  dseq++;
  acts[0].vpn = FULL_VPN_W'(va >> 12);
  send_purge(dseq, acts, NUM_HARTS'(1) << 2);
  wait_done(dseq, 40);
  queue[8].push_back(make_req(c, va, ACC_LOAD, 1'b0, 2));
  wait_idle();
  if (joins != prior) fail("a walk met by an ADDR purge was joined");
  expect_leaf("ADDR purge before the second request, hart 2", last_rsp[2], PG_4K);
  expect_leaf("ADDR purge before the second request, hart 8", last_rsp[8], PG_4K);

  lat_min = 5;
  lat_max = 60;
  end_test("ending purges of a joined walk", mark);
endtask

// A joined result waits for its own hart's credit, and the slot stays busy
// until every result of it has left
task automatic test_join_credits();
  int unsigned mark;
  pt_wctx_t    c;
  logic [63:0] va;
  begin_test("joined results sent only against the joining hart's credits", mark);
  do_reset();
  lat_min = 30;
  lat_max = 40;
  c       = single_ctx(MODE_SV39, 16'h5ea);

  for (int k = 0; k < 2; k++) begin
    int    held;
    int    free;
    string what;
    held = k == 0 ? 7 : 3;
    free = k == 0 ? 3 : 7;
    what = k == 0 ? "joining hart without credits" : "leading hart without credits";

    // Fill the held slice's buffer
    rsp_hold[held] = 1;
    for (int i = 0; i < WALK_RSP_BUF; i++) begin
      va = 64'h0000_0026_0000_0000 + 64'h4000_0000 * (4 * k + i);
      map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
      queue[held].push_back(make_req(c, va, ACC_LOAD, 1'b0, MSHR_ID_W'(i)));
    end
    wait_idle();
    if (rsp_buffered[held] != WALK_RSP_BUF) fail($sformatf("%s: slice buffer not full", what));

    // The leading walk goes first, the other hart joins it
    va = 64'h0000_0026_0000_0000 + 64'h4000_0000 * (4 * k + 3);
    map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[3].push_back(make_req(c, va, ACC_LOAD, 1'b0, 5));
    wait_slot(3, what);
    queue[7].push_back(make_req(c, va, ACC_LOAD, 1'b0, 6));
    wait_record(7, what);
    wait_answer(free, what, 2_000);
    repeat (100) @(posedge clk);
    if (!busy[held]) fail($sformatf("%s: answered without a credit", what));
    if (dut.busy_q == '0) fail($sformatf("%s: slot freed before its last result", what));
    rsp_hold[held] = 0;
    wait_idle();
    if (dut.busy_q != '0 || dut.join_valid_q != '0) begin
      fail($sformatf("%s: slot or record kept", what));
    end
    expect_leaf($sformatf("%s, hart 3", what), last_rsp[3], PG_4K);
    expect_leaf($sformatf("%s, hart 7", what), last_rsp[7], PG_4K);
    if (last_rsp[3].id != 5 || last_rsp[7].id != 6) fail($sformatf("%s: wrong ids", what));
  end
  lat_min = 5;
  lat_max = 60;
  end_test("joined results sent only against the joining hart's credits", mark);
endtask

// A hart with a join record walks its next request on its own
task automatic test_join_record_busy();
  int unsigned mark;
  pt_wctx_t    c;
  logic [63:0] va;
  logic [63:0] vb;
  int unsigned prior;
  int unsigned prior_joins;
  begin_test("second request of a hart with a join record walks", mark);
  do_reset();
  lat_min    = 60;
  lat_max    = 80;
  burst_mode = 1;
  c          = single_ctx(MODE_SV48, 16'h5ec);
  va         = 64'h0000_6a6a_0000_0000;
  vb         = 64'h0000_6b6b_0000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, vb, random_ppn(0), 0, V | R | A, '0);
  prior       = reads;
  prior_joins = joins;
  queue[0].push_back(make_req(c, va, ACC_LOAD, 1'b0, 0));
  queue[2].push_back(make_req(c, vb, ACC_LOAD, 1'b0, 0));
  wait_slot(0, "record busy");
  wait_slot(2, "record busy");
  queue[1].push_back(make_req(c, va, ACC_LOAD, 1'b0, 1));
  queue[1].push_back(make_req(c, vb, ACC_LOAD, 1'b0, 2));
  wait_idle();
  if (joins - prior_joins != 1) fail($sformatf("%0d joins, expected 1", joins - prior_joins));
  if (reads - prior != 12) fail($sformatf("%0d PTE reads, expected 12", reads - prior));
  burst_mode = 0;
  lat_min    = 5;
  lat_max    = 60;
  end_test("second request of a hart with a join record walks", mark);
endtask

// Every hart draws its requests from eight requests over a few pages, with
// random purges
task automatic test_join_random();
  int unsigned          mark;
  pt_wctx_t             c;
  pt_wctx_t             v;
  logic          [63:0] pages    [4];
  pt_walk_req_t         requests [8];
  logic    [DSEQ_W-1:0] dseq;
  int unsigned          prior;
  int unsigned          prior_fresh;
  begin_test("random joins against random purges", mark);
  do_reset();
  dseq        = '0;
  prior       = joins;
  prior_fresh = fresh_matches;
  c     = single_ctx(MODE_SV39, 16'h5ee);
  v     = two_stage_ctx(MODE_SV39, MODE_SV39, 16'h5ef, 14'h5e);
  random_ctx_bits(c);
  random_ctx_bits(v);
  foreach (pages[k]) begin
    pages[k] = 64'h0000_0007_0000_0000 + 64'h20_3000 * k;
    map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, pages[k], random_ppn(0), 0,
          random_flags(1'b0), '0);
    if (HYP) begin
      void'(map_guest(v, pages[k], 0, random_flags(1'b0), 0, random_flags(1'b1)));
    end
  end
  foreach (requests[i]) begin
    requests[i] = make_req(HYP && i % 2 == 1 ? v : c, pages[i / 2], random_access(),
                           1'($urandom_range(1)), 0);
  end
  for (int n = 0; n < 1500; n++) begin
    pt_walk_req_t r;
    r    = requests[$urandom_range(7)];
    r.id = MSHR_ID_W'(n);
    queue[$urandom_range(NUM_HARTS - 1)].push_back(r);
    if ($urandom_range(39) == 0) begin
      pt_action_t acts[$];
      acts = '{action(pt_sd_kind_e'($urandom_range(4)), 1'($urandom_range(1)), 1'b1, 0, 0)};
      acts[0].vpn = FULL_VPN_W'(pages[$urandom_range(3)] >> 12);
      dseq++;
      send_purge(dseq, acts, NUM_HARTS'({$urandom, $urandom}));
    end
    if ($urandom_range(3) == 0) begin
      @(posedge clk);
    end
  end
  wait_idle(1_000_000);
  if (done_dseq != dseq) fail($sformatf("purge done %0d, expected %0d", done_dseq, dseq));
  if (joins == prior) fail("no request joined a walk");
  if (fresh_matches == prior_fresh) fail("no first step met a matching walk before its own");
  $display("[%0d] %0d joins, %0d first steps met a matching walk before its own", cycle,
           joins - prior, fresh_matches - prior_fresh);
  end_test("random joins against random purges", mark);
endtask

// An ending purge of the leading hart near the cycle in which a joined result
// leaves. Its own credit returns at a fixed cycle, and the purge fires at
// each offset from it in turn, so that one run meets the cycle between the
// purge and the RETRY that it writes into the lead slot.
task automatic test_join_purge_window();
  int unsigned       mark;
  pt_wctx_t          c;
  logic       [63:0] va;
  pt_action_t        acts[$];
  logic [DSEQ_W-1:0] dseq;
  begin_test("ending purge of the leading hart as a joined result leaves", mark);
  do_reset();
  dseq         = '0;
  rsp_take_pct = 100;
  c            = single_ctx(MODE_SV39, 16'h5f0);
  acts         = '{action(SD_ASID, 1'b0, 1'b0, 16'h5f0, 0)};
  for (int offset = 0; offset < 8; offset++) begin
    rsp_hold[3] = 1;
    rsp_hold[7] = 1;
    for (int i = 0; i < WALK_RSP_BUF; i++) begin
      va = 64'h0000_0031_0000_0000 + 64'h4000_0000 * i;
      map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
      queue[3].push_back(make_req(c, va, ACC_LOAD, 1'b0, MSHR_ID_W'(i)));
      queue[7].push_back(make_req(c, va, ACC_LOAD, 1'b0, MSHR_ID_W'(i)));
    end
    wait_idle();
    va = 64'h0000_0032_0000_0000 + 64'h1000 * offset;
    map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[3].push_back(make_req(c, va, ACC_LOAD, 1'b0, 5));
    wait_slot(3, "purge window");
    queue[7].push_back(make_req(c, va, ACC_LOAD, 1'b0, 6));
    wait_record(7, "purge window");
    while ((dut.done_q & dut.busy_q) == '0) @(posedge clk);
    rsp_hold[7] = 0;
    repeat (offset) @(posedge clk);
    dseq++;
    send_purge(dseq, acts, NUM_HARTS'(1) << 3);
    wait_done(dseq, 40);
    rsp_hold[3] = 0;
    wait_idle();
  end
  rsp_take_pct = 80;
  end_test("ending purge of the leading hart as a joined result leaves", mark);
endtask

// A hart without credits whose own walk and joined walk are both done gets
// one credit back. Its own result takes it in the cycle that its joined
// result is chosen, and the joined result must then wait.
task automatic test_join_credit_race();
  int unsigned mark;
  pt_wctx_t    c;
  logic [63:0] va;
  logic [63:0] vb;
  int unsigned prior;
  begin_test("own result takes the last credit as the joined result is chosen", mark);
  do_reset();
  prior        = chosen_without_credit;
  burst_mode   = 1;
  rsp_take_pct = 100;
  c            = single_ctx(MODE_SV39, 16'h5f4);

  // No credit left for hart 7
  rsp_hold[7] = 1;
  for (int i = 0; i < WALK_RSP_BUF; i++) begin
    va = 64'h0000_0034_0000_0000 + 64'h4000_0000 * i;
    map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[7].push_back(make_req(c, va, ACC_LOAD, 1'b0, MSHR_ID_W'(i)));
  end
  repeat (400) @(posedge clk);

  // Hart 7 joins the walk of hart 3 and walks another page of its own
  va = 64'h0000_0035_0000_0000;
  vb = 64'h0000_0036_0000_0000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, vb, random_ppn(0), 0, V | R | A, '0);
  queue[3].push_back(make_req(c, va, ACC_LOAD, 1'b0, 1));
  wait_slot(3, "credit race");
  queue[7].push_back(make_req(c, va, ACC_LOAD, 1'b0, 2));
  queue[7].push_back(make_req(c, vb, ACC_LOAD, 1'b0, 3));
  wait_record(7, "credit race");
  repeat (400) @(posedge clk);
  if ($countones(dut.done_q & dut.busy_q) != 2) fail("credit race: walks of hart 7 not done");

  // One credit back, then the rest
  @(negedge clk);
  rsp_hold[7] = 0;
  @(negedge clk);
  rsp_hold[7] = 1;
  repeat (20) @(posedge clk);
  rsp_hold[7] = 0;
  wait_idle();
  if (chosen_without_credit == prior) fail("credit race: the chosen joined result kept its credit");
  burst_mode   = 0;
  rsp_take_pct = 80;
  end_test("own result takes the last credit as the joined result is chosen", mark);
endtask

// Every hart keeps up to four requests in flight, drawn from a few requests,
// while the slices take their results slowly
task automatic test_join_burst();
  int unsigned  mark;
  pt_wctx_t     c;
  pt_walk_req_t requests [6];
  int unsigned  prior;
  begin_test("random joins in bursts against slow slices", mark);
  do_reset();
  prior        = joins;
  burst_mode   = 1;
  rsp_take_pct = 20;
  c            = single_ctx(MODE_SV48, 16'h5f2);
  foreach (requests[i]) begin
    logic [63:0] va;
    va = 64'h0000_0a0a_0000_0000 + 64'h20_1000 * i;
    map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, random_flags(1'b0), '0);
    requests[i] = make_req(c, va, random_access(), 1'($urandom_range(1)), 0);
  end
  for (int round = 0; round < 30; round++) begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      int unsigned count;
      count = $urandom_range(4);
      for (int i = 0; i < count; i++) begin
        pt_walk_req_t r;
        r    = requests[$urandom_range(5)];
        r.id = MSHR_ID_W'(i);
        queue[h].push_back(r);
      end
    end
    wait_idle(1_000_000);
  end
  if (joins == prior) fail("no request joined a walk");
  $display("[%0d] %0d joins, %0d cycles with the chosen joiner out of credits", cycle,
           joins - prior, chosen_without_credit);
  burst_mode   = 0;
  rsp_take_pct = 80;
  end_test("random joins in bursts against slow slices", mark);
endtask

task automatic test_join();
  test_join_same();
  test_join_differ();
  test_join_purge();
  test_join_credits();
  test_join_record_busy();
  test_join_purge_window();
  test_join_credit_race();
  test_join_burst();
  test_join_random();
endtask
