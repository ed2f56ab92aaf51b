// =============================================================================
// tb_agent.sv : unit testbench of the shootdown agent
// =============================================================================

module tb_agent;

  // The models below run in program order at each clock edge, on variables
  // the design never reads, so blocking assignments are intended.
  // verilator lint_off BLKSEQ

  import pt_cfg_pkg::*;
  import pt_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned TRAFFIC_CYCLES = 4000;
  localparam longint      WATCHDOG       = 20000;
  localparam int unsigned MAX_REQ        = 4096;
  // verilog_format: on

  typedef struct {
    string       name;
    int unsigned request_pct;   // chance of a new request when idle
    int unsigned max_actions;
    int unsigned ready_pct;     // array purge_ready
    int unsigned done_delay;    // longest purge_done delay
    int unsigned walker_delay;  // longest walker purge per request
    int unsigned target_pct;
    int unsigned offline_pct;   // per-cycle chance to flip online_i, in 1/10000
    int unsigned starve_pct;    // per-cycle chance to start starving, in 1/1000
    int unsigned miss_pct;      // per-cycle chance of a new miss when open
  } test_cfg_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                                     clk;

  // Reset is sampled in the disable clause of every assertion, which lint
  // reports as a synchronous use of an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  logic                                     rst_n;
  // verilator lint_on SYNCASYNCNET

  logic                                     online;
  logic                                     offline;
  logic                                     disp_valid;
  pt_sd_disp_t                              disp;
  logic                                     disp_target;
  logic                                     disp_credit;
  logic        [DSEQ_W-1:0]                 last_dseq;
  logic        [DSEQ_W-1:0]                 walker_done;
  logic                                     ack_valid;
  pt_sd_ack_t                               ack;
  logic                                     hold;
  logic                                     close;
  logic                                     epoch_bump;
  logic                                     flush;
  logic        [       2:0]                 drained;
  logic        [       2:0]                 busy;
  logic        [       2:0]                 starving;
  logic        [       2:0]                 purge_valid;
  logic        [       2:0]                 purge_ready;
  pt_purge_t                                purge;
  logic        [       2:0][AGENT_FIFO-1:0] purge_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  pt_sd_agent u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .online_i          (online),
      .offline_o         (offline),
      .disp_valid_i      (disp_valid),
      .disp_i            (disp),
      .disp_target_i     (disp_target),
      .disp_credit_o     (disp_credit),
      .last_dseq_i       (last_dseq),
      .walker_done_dseq_i(walker_done),
      .ack_valid_o       (ack_valid),
      .ack_o             (ack),
      .hold_o            (hold),
      .close_o           (close),
      .epoch_bump_o      (epoch_bump),
      .flush_o           (flush),
      .drained_i         (drained),
      .busy_i            (busy),
      .starving_i        (starving),
      .purge_valid_o     (purge_valid),
      .purge_ready_i     (purge_ready),
      .purge_o           (purge),
      .purge_done_i      (purge_done)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int unsigned tests_passed;
  int unsigned tests_failed;
  int unsigned errors;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 10) begin
      $display("%0t ERROR %s", $time, msg);
    end
  endfunction

  function automatic int unsigned chance(input int unsigned pct, input int unsigned scale = 100);
    return int'($urandom_range(scale - 1, 0) < pct);
  endfunction

  // ===========================================================================
  // Request records, indexed by dseq count
  // ===========================================================================
  test_cfg_t         cfg;
  bit                traffic_on;

  int unsigned       req_count;
  int unsigned       req_actions                                          [MAX_REQ];
  bit                req_targeted                                         [MAX_REQ];
  bit                req_started                                          [MAX_REQ];
  logic        [4:0] req_slot                                             [MAX_REQ];
  int unsigned       req_applied                                          [MAX_REQ] [3];
  bit                req_acked                                            [MAX_REQ];
  bit                req_sent                                             [MAX_REQ];
  longint            req_accept_cyc                                       [MAX_REQ];

  int unsigned       ack_next;  // next targeted request expected to ack
  int unsigned       walker_count;  // requests finished by the walker
  int unsigned       walker_wait;
  longint            cycle;
  longint            last_flush_cyc;
  longint            window_open_cyc;
  bit                drained_seen;
  int unsigned       snap_count;
  bit                snap_valid;
  int unsigned       applied_max;  // highest request with an action taken
  int unsigned       flushes;
  int unsigned       skips;
  int unsigned       windows;
  longint            latency_sum;
  longint            latency_min;
  longint            latency_count;

  // Request numbers wrap into the dispatch sequence number
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [DSEQ_W-1:0] dseq_of(input int unsigned n);
    return DSEQ_W'(n);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Dispatcher and walker
  // ===========================================================================
  int unsigned cur;  // request being sent, 0 when none
  int unsigned cur_action;
  bit          cur_target;
  bit          cur_wants;
  int unsigned last_first;  // last request whose first action went out
  bit          req_offline                                             [MAX_REQ];

  // The distributor's side of the bus and its credits. The action is sent
  // only with a credit and reaches the agent one cycle later, through the
  // dispatch stage. Credits come back through one register.
  logic        send_valid;
  pt_sd_disp_t send;
  logic        send_target;
  logic        stage_valid;
  pt_sd_disp_t stage;
  logic        stage_target;
  int unsigned credits;
  int unsigned credit_need;
  logic        credit_stage;
  longint      actions_sent;
  longint      credits_back;
  longint      credit_stalls;
  logic [DSEQ_W-1:0] last_dseq_stage;
  logic [DSEQ_W-1:0] walker_done_stage;

  // VA bits 63:56 of each action, which cover the top of the 47-bit tag
  localparam int unsigned HIGH_LSB = FULL_VPN_W - 8;

  function automatic logic [FULL_VPN_W-1:0] high_bits(input int unsigned request);
    return FULL_VPN_W'(8'(request * 37 + 1));
  endfunction

  task automatic drive_dispatch();
    // At most SLOTS requests are open, as in the request table
    if (cur == 0 && traffic_on && req_count + 1 < MAX_REQ && req_count - walker_count < SLOTS &&
        chance(
            cfg.request_pct
        ) != 0) begin
      req_count++;
      cur               = req_count;
      cur_action        = 0;
      req_actions[cur]  = $urandom_range(cfg.max_actions, 1);
      req_slot[cur]     = 5'($urandom);
      req_applied[cur]  = '{0, 0, 0};
      req_acked[cur]    = 1'b0;
      req_sent[cur]     = 1'b0;
      cur_wants         = chance(cfg.target_pct) != 0;
      req_targeted[cur] = 1'b0;
      req_started[cur]  = 1'b0;
    end
    // The mask is taken from offline_o in the cycle the first action goes out
    if (cur != 0 && cur_action == 0) begin
      cur_target = cur_wants && !offline;
    end
    send_valid  = cur != 0;
    send_target = cur != 0 && cur_target;
    send        = '0;
    if (cur != 0) begin
      send.slot         = req_slot[cur];
      send.dseq         = dseq_of(cur);
      send.first        = cur_action == 0;
      send.last         = cur_action + 1 == req_actions[cur];
      send.action.kind  = SD_ADDR;
      send.action.pages = 10'd1;
      send.action.vpn   = FULL_VPN_W'(cur * 16 + cur_action) | high_bits(cur) << HIGH_LSB;
      send.action.asid  = ASID_W'(cur_action);
    end
  endtask

  // ===========================================================================
  // Behavioural arrays
  // ===========================================================================
  int unsigned done_timer [3] [AGENT_FIFO];
  int unsigned done_req   [3] [AGENT_FIFO];
  int unsigned misses     [3];
  int unsigned starve_left[3];
  int unsigned drain_left;

  task automatic drive_arrays();
    for (int a = 0; a < 3; a++) begin
      purge_ready[a] = chance(cfg.ready_pct) != 0;
      busy[a]        = misses[a] != 0;
      starving[a]    = starve_left[a] != 0;
    end
    drained = (hold && drain_left == 0) ? 3'b111 : (hold ? 3'b000 : 3'($urandom));
  endtask

  // ===========================================================================
  // Clocked models and checks
  // ===========================================================================
  // Outputs are sampled at the rising edge, before the design's flops move,
  // and inputs are driven at the falling edge.

  logic [       2:0][AGENT_FIFO-1:0] purge_done_next;
  logic                              online_next;
  logic [DSEQ_W-1:0]                 last_dseq_next;
  logic                              hold_prev;
  logic                              offline_prev;
  logic                              close_prev;
  logic                              flush_prev;
  logic [       2:0]                 busy_prev;
  logic [       2:0]                 starving_prev;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      purge_done_next = '0;

      // Array purges: take, then pulse done after a delay
      for (int a = 0; a < 3; a++) begin
        for (int t = 0; t < AGENT_FIFO; t++) begin
          if (done_timer[a][t] == 1) begin
            purge_done_next[a][t] = 1'b1;
            req_applied[done_req[a][t]][a]++;
          end
          if (done_timer[a][t] != 0) begin
            done_timer[a][t]--;
          end
        end
        if (purge_valid[a] && purge_ready[a]) begin
          int unsigned n;
          n = int'(purge.action.vpn[HIGH_LSB-1:0]) / 16;
          if (purge.action.vpn >> HIGH_LSB != high_bits(n)) begin
            fail($sformatf("array %0d was offered VA bits 63:56 %h for request %0d", a,
                           purge.action.vpn >> HIGH_LSB, n));
          end
          if (done_timer[a][purge.tag] != 0) begin
            fail($sformatf("array %0d took tag %0d while it was still in use", a, purge.tag));
          end
          if (!hold) begin
            fail("purge offered without the hold");
          end
          if (!drained_seen) begin
            fail("purge offered before the arrays drained");
          end
          if (!req_targeted[n]) begin
            fail($sformatf("purge of request %0d, which did not target the hart", n));
          end
          if (req_accept_cyc[n] > window_open_cyc + longint'(WINDOW_LIMIT) + 1) begin
            fail($sformatf("request %0d joined a window after its admission ended", n));
          end
          done_timer[a][purge.tag] = $urandom_range(cfg.done_delay, 1);
          done_req[a][purge.tag]   = n;
          if (n > applied_max) begin
            applied_max = n;
          end
        end
        if (misses[a] != 0 && chance(10) != 0) begin
          misses[a]--;
        end
        if (!hold && !close && traffic_on && chance(cfg.miss_pct) != 0 && misses[a] < 4) begin
          misses[a]++;
        end
        if (starve_left[a] != 0) begin
          starve_left[a]--;
        end else if (traffic_on && chance(cfg.starve_pct, 1000) != 0) begin
          starve_left[a] = $urandom_range(40, 5);
        end
      end

      // Hold, epoch and drain
      if (epoch_bump) begin
        windows++;
        window_open_cyc = cycle;
        drained_seen  = 1'b0;
        drain_left    = $urandom_range(6, 0);
        if (starving_prev != '0) begin
          fail("window opened while a miss was starving");
        end
        if (!hold) begin
          fail("epoch bump without the hold");
        end
      end else if (hold && drain_left != 0) begin
        drain_left--;
      end
      if (hold && !hold_prev && !epoch_bump && !close) begin
        fail("hold rose without an epoch bump");
      end
      if (hold && drained == 3'b111 && cycle > window_open_cyc) begin
        drained_seen = 1'b1;
      end
      if (!hold && hold_prev) begin
        if (int'(walker_count) < int'(applied_max)) begin
          fail($sformatf("hold released before the walker finished request %0d", applied_max));
        end
      end

      // Flush, offline and online
      if (flush) begin
        flushes++;
        last_flush_cyc = cycle;
        if (busy_prev != '0) begin
          fail("flush while busy");
        end
      end
      if (offline && !offline_prev && !flush_prev) begin
        fail("offline_o rose without a flush");
      end
      if (!offline && offline_prev) begin
        snap_count = last_first;
        snap_valid = 1'b1;
      end
      if (!close && close_prev && snap_valid && walker_count < snap_count) begin
        fail($sformatf("ports opened before the walker reached request %0d", snap_count));
      end
      if (offline && !close) begin
        fail("offline hart with open ports");
      end

      // Acks in dispatch order
      if (ack_valid) begin
        while (ack_next <= req_count && req_started[ack_next] && !req_targeted[ack_next]) begin
          ack_next++;
        end
        if (ack_next > req_count) begin
          fail($sformatf("ack for dseq %0d with no request waiting", ack.dseq));
        end else begin
          if (ack.dseq != dseq_of(ack_next) || ack.slot != req_slot[ack_next]) begin
            fail($sformatf(
                 "ack for dseq %0d slot %0d, expected dseq %0d slot %0d",
                 ack.dseq,
                 ack.slot,
                 dseq_of(
                     ack_next
                 ),
                 req_slot[ack_next]
                 ));
          end
          if (walker_count < ack_next) begin
            fail($sformatf("request %0d acked before the walker", ack_next));
          end
          if (ack.skipped) begin
            skips++;
            if (last_flush_cyc < req_accept_cyc[ack_next] && !req_offline[ack_next]) begin
              fail($sformatf("request %0d skipped with no flush after it", ack_next));
            end
          end else begin
            for (int a = 0; a < 3; a++) begin
              if (req_applied[ack_next][a] != req_actions[ack_next]) begin
                fail($sformatf(
                     "request %0d acked with %0d of %0d actions done in array %0d",
                     ack_next,
                     req_applied[ack_next][a],
                     req_actions[ack_next],
                     a
                     ));
              end
            end
          end
          req_acked[ack_next] = 1'b1;
          latency_sum += cycle - req_accept_cyc[ack_next];
          latency_count++;
          if (latency_min == 0 || cycle - req_accept_cyc[ack_next] < latency_min) begin
            latency_min = cycle - req_accept_cyc[ack_next];
          end
          ack_next++;
        end
      end

      // Walker: finishes sent requests in order
      if (walker_count < req_count && req_sent[walker_count+1]) begin
        if (walker_wait == 0) begin
          walker_count++;
          walker_wait = $urandom_range(cfg.walker_delay, 0);
        end else begin
          walker_wait--;
        end
      end

      // Dispatch transfer on a credit, into the stage
      stage_valid = 1'b0;
      // The first action waits for credits for the whole request
      credit_need = send.first ? req_actions[cur] : 1;
      if (send_valid && send_target && credits < credit_need) begin
        credit_stalls++;
        if (!send.first) begin
          fail("later action of a request without a credit");
        end
      end
      if (send_valid && (!send_target || credits >= credit_need)) begin
        if (send.first) begin
          last_dseq_next      = dseq_of(cur);
          last_first          = cur;
          req_accept_cyc[cur] = cycle;
          req_targeted[cur]   = send_target;
          req_started[cur]    = 1'b1;
          req_offline[cur]    = offline;
        end
        if (send_target) begin
          credits--;
          actions_sent++;
        end
        stage_valid  = 1'b1;
        stage        = send;
        stage_target = send_target;
        cur_action++;
        if (cur_action == req_actions[cur]) begin
          req_sent[cur] = 1'b1;
          cur           = 0;
        end
      end

      // Credits come back once per action, through one register
      if (credit_stage) begin
        credits++;
        credits_back++;
        if (credits > AGENT_FIFO) begin
          fail("more credits back than the FIFO holds");
        end
        if (credits_back > actions_sent) begin
          fail("credit returned for an action never sent");
        end
      end
      credit_stage = disp_credit;

      // Online bit
      if (traffic_on && chance(cfg.offline_pct, 10000) != 0) begin
        online_next = !online;
      end else if (!traffic_on) begin
        online_next = 1'b1;
      end
    end
    hold_prev     = hold;
    offline_prev  = offline;
    close_prev    = close;
    flush_prev    = flush;
    busy_prev     = busy;
    starving_prev = starving;
  end


  always @(negedge clk) begin
    purge_done        <= purge_done_next;
    walker_done       <= walker_done_stage;
    walker_done_stage = dseq_of(walker_count);
    last_dseq         <= last_dseq_stage;
    last_dseq_stage   = last_dseq_next;
    online            <= online_next;
    disp_valid        <= stage_valid;
    disp              <= stage;
    disp_target       <= stage_target;
    drive_arrays();
    drive_dispatch();
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  task automatic run_test(input test_cfg_t test);
    longint start;
    cfg             = test;
    errors          = 0;
    rst_n           = 1'b0;
    traffic_on      = 1'b0;
    online          = 1'b1;
    req_count       = 0;
    last_first      = 0;
    ack_next        = 1;
    walker_count    = 0;
    walker_wait     = 0;
    cycle           = 0;
    last_flush_cyc  = -1;
    window_open_cyc = 0;
    drained_seen    = 1'b0;
    snap_valid      = 1'b0;
    snap_count      = 0;
    applied_max     = 0;
    flushes         = 0;
    skips           = 0;
    windows         = 0;
    latency_sum     = 0;
    latency_min     = 0;
    latency_count   = 0;
    cur             = 0;
    last_dseq_next  = '0;
    last_dseq_stage = '0;
    walker_done_stage = '0;
    stage_valid     = 1'b0;
    stage           = '0;
    stage_target    = 1'b0;
    credits         = AGENT_FIFO;
    credit_stage    = 1'b0;
    actions_sent    = 0;
    credits_back    = 0;
    credit_stalls   = 0;
    online_next     = 1'b1;
    purge_done_next = '0;
    hold_prev       = 1'b0;
    offline_prev    = 1'b0;
    close_prev      = 1'b0;
    flush_prev      = 1'b0;
    busy_prev       = '0;
    starving_prev   = '0;
    drain_left      = 0;
    for (int a = 0; a < 3; a++) begin
      misses[a]      = 0;
      starve_left[a] = 0;
      for (int t = 0; t < AGENT_FIFO; t++) begin
        done_timer[a][t] = 0;
      end
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    traffic_on = 1'b1;
    repeat (TRAFFIC_CYCLES) @(posedge clk);
    traffic_on = 1'b0;

    // Let everything settle, then every targeted request must have acked
    start = cycle;
    while (cycle - start < WATCHDOG &&
           (cur != 0 || ack_next <= req_count || offline || close || hold ||
            credits != AGENT_FIFO)) begin
      @(posedge clk);
      while (ack_next <= req_count && req_started[ack_next] && !req_targeted[ack_next]) begin
        ack_next++;
      end
    end
    for (int unsigned n = 1; n <= req_count; n++) begin
      if (req_targeted[n] && !req_acked[n]) begin
        fail($sformatf("request %0d never acked", n));
      end
    end
    if (cycle - start >= WATCHDOG) begin
      fail($sformatf(
           "cycle watchdog: %0d of %0d requests acked, offline %0b close %0b hold %0b",
           ack_next - 1,
           req_count,
           offline,
           close,
           hold
           ));
    end
    if (credits != AGENT_FIFO || credits_back != actions_sent) begin
      fail($sformatf("%0d credits back for %0d actions, %0d held", credits_back, actions_sent,
                     credits));
    end
    if (test.name == "full_fifo" && credit_stalls == 0) begin
      fail("the FIFO never ran out of credits");
    end
    $display("%s: %0d requests, %0d windows, %0d flushes, %0d skipped acks, %0d errors", test.name,
             req_count, windows, flushes, skips, errors);
    $display("%s: %0d actions, %0d cycles waiting for a credit", test.name, actions_sent,
             credit_stalls);
    if (latency_count != 0) begin
      $display("%s: accept to ack %0d cycles at least, %0d on average", test.name, latency_min,
               latency_sum / latency_count);
    end
    if (errors == 0) begin
      tests_passed++;
    end else begin
      tests_failed++;
    end
  endtask

  initial begin
    test_cfg_t tests[$];
    tests_passed = 0;
    tests_failed = 0;
    rst_n        = 1'b0;
    tests.push_back('{"single", 2, 1, 100, 3, 4, 100, 0, 0, 20});
    tests.push_back('{"stream", 90, 3, 60, 30, 10, 100, 0, 0, 20});
    tests.push_back('{"slow_arrays", 40, 8, 20, 60, 20, 80, 0, 0, 20});
    tests.push_back('{"slow_walker", 40, 2, 80, 5, 80, 100, 0, 0, 20});
    tests.push_back('{"starving", 30, 2, 80, 10, 10, 100, 0, 8, 30});
    tests.push_back('{"offline", 30, 3, 70, 10, 10, 80, 20, 0, 20});
    tests.push_back('{"offline_stream", 90, 8, 50, 20, 20, 100, 40, 2, 30});
    tests.push_back('{"offline_storm", 60, 4, 60, 10, 30, 70, 150, 4, 40});
    tests.push_back('{"full_fifo", 95, 8, 3, 60, 10, 100, 0, 0, 20});
    tests.push_back('{"full_offline", 95, 8, 5, 40, 20, 100, 60, 0, 20});
    foreach (tests[i]) begin
      run_test(tests[i]);
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "%0d passed, %0d failed", tests_passed, tests_failed);
    end
    $finish;
  end

endmodule
