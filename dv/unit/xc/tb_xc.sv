// =============================================================================
// tb_xc.sv : unit testbench of the inter-cluster link unit
// =============================================================================

module tb_xc;
  import pt_cfg_pkg::*;
  import pt_pkg::*;

  // verilog_format: off
  localparam int unsigned UNITS      = 2;
  localparam int unsigned MAX_CYCLES = 600_000;
  localparam int unsigned CONTEXTS   = 2 * (MAX_CLUSTERS - 1);
  localparam int unsigned LINK_DEPTH = 4;
  localparam logic [2:0]  SILENT     = 3'd6;
  localparam int unsigned SETTLE     = 3_000;
  localparam int unsigned HELLO_BOUND = 64;
  // verilog_format: on

  // Cluster numbers of the two units; not neighbours, so the context number
  // of a peer is checked away from zero
  function automatic logic [2:0] cluster_of(input int unsigned u);
    return (u == 0) ? 3'd1 : 3'd4;
  endfunction

  function automatic int unsigned context_of(input logic [2:0] own, input logic [2:0] src,
                                             input logic tracker);
    int unsigned p;
    p = (src > own) ? int'(src) - 1 : int'(src);
    return 2 * p + int'(tracker);
  endfunction

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic             clk;
  logic [UNITS-1:0] rst_n;
  logic [UNITS-1:0] cold_rst_n;
  int unsigned      cycle;

  // Link generation of each unit's current life: 1 after the cold reset,
  // one more after every cluster reset
  logic [3:0]       generation[UNITS];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  int unsigned passed;
  int unsigned failed;
  int unsigned checks_failed;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      checks_failed++;
      if (checks_failed < 40) $error("check failed at cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic finish_test(input string name, input int unsigned failed_before);
    if (checks_failed == failed_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // ===========================================================================
  // Units under test
  // ===========================================================================
  logic       [UNITS-1:0]                                     tx_valid;
  logic       [UNITS-1:0][XC_FLIT_W-1:0]                      tx_flit;
  logic       [UNITS-1:0]                                     tx_vc;
  logic       [UNITS-1:0]                                     tx_head;
  logic       [UNITS-1:0]                                     tx_tail;
  logic       [UNITS-1:0][1:0]                                tx_credit;
  logic       [UNITS-1:0]                                     rx_valid;
  logic       [UNITS-1:0][XC_FLIT_W-1:0]                      rx_flit;
  logic       [UNITS-1:0]                                     rx_vc;
  logic       [UNITS-1:0]                                     rx_head;
  logic       [UNITS-1:0]                                     rx_tail;
  logic       [UNITS-1:0][1:0]                                rx_credit;

  logic       [UNITS-1:0][SLOTS-1:0][MAX_CLUSTERS-1:0]        req_pend;
  logic       [UNITS-1:0]                                     take_valid;
  logic       [UNITS-1:0]                                     take_ready;
  logic       [UNITS-1:0][SLOT_W-1:0]                         take_slot;
  logic       [UNITS-1:0][2:0]                                take_cluster;
  logic       [UNITS-1:0][SEQ_W-1:0]                          req_seq;
  logic       [UNITS-1:0][3:0]                                req_origin;
  logic       [UNITS-1:0][ACT_IX_W:0]                         req_count;
  logic       [UNITS-1:0][HARTS_PER_CL-1:0]                   req_harts;
  logic       [UNITS-1:0]                                     hold_valid;
  logic       [UNITS-1:0][SLOT_W-1:0]                         hold_slot;
  logic       [UNITS-1:0]                                     cancel_valid;
  logic       [UNITS-1:0][SLOT_W-1:0]                         cancel_slot;
  logic       [UNITS-1:0]                                     act_valid;
  logic       [UNITS-1:0]                                     act_grant;
  logic       [UNITS-1:0][SLOT_W-1:0]                         act_slot;
  logic       [UNITS-1:0][ACT_IX_W-1:0]                       act_index;
  pt_action_t [UNITS-1:0]                                     act_data;
  logic       [UNITS-1:0]                                     res_valid;
  logic       [UNITS-1:0]                                     res_ready;
  logic       [UNITS-1:0][SLOT_W-1:0]                         res_slot;
  logic       [UNITS-1:0][SEQ_W-1:0]                          res_seq;
  logic       [UNITS-1:0][2:0]                                res_cluster;
  logic       [UNITS-1:0][2*HARTS_PER_CL-1:0]                 res_word;
  logic       [UNITS-1:0]                                     hello_valid;
  logic       [UNITS-1:0][2:0]                                hello_cluster;
  logic       [UNITS-1:0]                                     rmt_valid;
  logic       [UNITS-1:0]                                     rmt_ready;
  pt_sd_req_t [UNITS-1:0]                                     rmt;
  logic       [UNITS-1:0]                                     rd_valid;
  logic       [UNITS-1:0]                                     rd_ready;
  logic       [UNITS-1:0][SLOT_W-1:0]                         rd_ctx;
  logic       [UNITS-1:0][ACT_IX_W-1:0]                       rd_index;
  pt_action_t [UNITS-1:0]                                     rd_data;
  logic       [UNITS-1:0]                                     ack_valid;
  logic       [UNITS-1:0]                                     ack_ready;
  logic       [UNITS-1:0][SLOT_W-1:0]                         ack_ctx;
  logic       [UNITS-1:0][2*HARTS_PER_CL-1:0]                 ack_word;
  logic       [UNITS-1:0]                                     err_valid;
  logic       [UNITS-1:0]                                     err_ready;
  pt_err_t    [UNITS-1:0]                                     err;
  logic       [UNITS-1:0]                                     late_ack;

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    pt_xc u_xc (
        .clk_i             (clk),
        .rst_ni            (rst_n[u]),
        .cold_rst_ni       (cold_rst_n[u]),
        .cluster_id_i      (cluster_of(u)),
        .xc_tx_valid_o     (tx_valid[u]),
        .xc_tx_flit_o      (tx_flit[u]),
        .xc_tx_vc_o        (tx_vc[u]),
        .xc_tx_head_o      (tx_head[u]),
        .xc_tx_tail_o      (tx_tail[u]),
        .xc_tx_credit_i    (tx_credit[u]),
        .xc_rx_valid_i     (rx_valid[u]),
        .xc_rx_flit_i      (rx_flit[u]),
        .xc_rx_vc_i        (rx_vc[u]),
        .xc_rx_head_i      (rx_head[u]),
        .xc_rx_tail_i      (rx_tail[u]),
        .xc_rx_credit_o    (rx_credit[u]),
        .req_pend_i        (req_pend[u]),
        .req_take_valid_o  (take_valid[u]),
        .req_take_ready_i  (take_ready[u]),
        .req_take_slot_o   (take_slot[u]),
        .req_take_cluster_o(take_cluster[u]),
        .req_seq_i         (req_seq[u]),
        .req_origin_i      (req_origin[u]),
        .req_count_i       (req_count[u]),
        .req_harts_i       (req_harts[u]),
        .req_hold_valid_o  (hold_valid[u]),
        .req_hold_slot_o   (hold_slot[u]),
        .req_cancel_valid_i(cancel_valid[u]),
        .req_cancel_slot_i (cancel_slot[u]),
        .act_rd_valid_o    (act_valid[u]),
        .act_rd_grant_i    (act_grant[u]),
        .act_rd_slot_o     (act_slot[u]),
        .act_rd_index_o    (act_index[u]),
        .act_rd_i          (act_data[u]),
        .res_valid_o       (res_valid[u]),
        .res_ready_i       (res_ready[u]),
        .res_slot_o        (res_slot[u]),
        .res_seq_o         (res_seq[u]),
        .res_cluster_o     (res_cluster[u]),
        .res_word_o        (res_word[u]),
        .hello_valid_o     (hello_valid[u]),
        .hello_cluster_o   (hello_cluster[u]),
        .rmt_valid_o       (rmt_valid[u]),
        .rmt_ready_i       (rmt_ready[u]),
        .rmt_o             (rmt[u]),
        .rmt_rd_valid_i    (rd_valid[u]),
        .rmt_rd_ready_o    (rd_ready[u]),
        .rmt_rd_ctx_i      (rd_ctx[u]),
        .rmt_rd_index_i    (rd_index[u]),
        .rmt_rd_o          (rd_data[u]),
        .rmt_ack_valid_i   (ack_valid[u]),
        .rmt_ack_ready_o   (ack_ready[u]),
        .rmt_ack_ctx_i     (ack_ctx[u]),
        .rmt_ack_word_i    (ack_word[u]),
        .err_valid_o       (err_valid[u]),
        .err_ready_i       (err_ready[u]),
        .err_o             (err[u]),
        .late_ack_o        (late_ack[u])
    );
  end

  // ===========================================================================
  // Knobs
  // ===========================================================================
  int unsigned fabric_delay;      // extra cycles a flit may wait in the fabric
  int unsigned req_delay;         // and every REQ channel flit waits
  int unsigned ack_delay;         // cycles the harts may take on a remote request
  int unsigned ack_min;           // and take at least
  int unsigned action_count;      // actions of every new request, 0 for random
  int unsigned timeout_cycles;    // request timer, 0 for none
  int unsigned dup_percent;       // ACK messages the fabric sends twice
  bit          stall_ready;       // random ready on the distributor ports
  int unsigned hello_wait_now;
  int unsigned hello_wait_longest;
  int unsigned hello_wait_flooded;
  bit          cancel_at_hello;   // time a request out in the cycle of unit 0's HELLO
  int unsigned hello_cancels;
  int unsigned hello_cancels_held;
  bit          hold_rx[UNITS];    // nothing is delivered to the unit
  bit          hide_pend[UNITS];  // the unit's pending bits are hidden, so it takes no REQ
  bit          trace;             // distributor events on the console

  // ===========================================================================
  // Expected ACK word, from the request's own fields
  // ===========================================================================
  // Skipped harts follow from the sequence number and origin, so an ACK of
  // another request with the same number is likely to differ
  function automatic logic [2*HARTS_PER_CL-1:0] word_of(input logic [HARTS_PER_CL-1:0] harts,
                                                        input logic [SEQ_W-1:0] seq,
                                                        input logic [3:0] origin);
    logic [2*HARTS_PER_CL-1:0] word;
    logic [SEQ_W-1:0]          key;
    word = '0;
    key  = seq ^ {origin, origin, origin, origin};
    for (int h = 0; h < HARTS_PER_CL; h++) begin
      if (harts[h]) word[2*h+:2] = (key[h] ^ key[0]) ? ST_SKIPPED : ST_DONE;
    end
    return word;
  endfunction

  function automatic pt_action_t random_action();
    pt_sd_raw_action_t raw;
    logic              bad;
    raw          = '0;
    raw.kind     = 3'($urandom_range(0, 4));
    raw.scope_vs = 1'($urandom);
    raw.use_asid = 1'($urandom);
    raw.every    = 1'($urandom);
    raw.pages    = 10'($urandom_range(1, MAX_PAGES));
    raw.asid     = 16'($urandom);
    raw.vmid     = 14'($urandom);
    raw.addr     = {$urandom, $urandom};
    return pt_decode_action(raw, bad);
  endfunction

  // ===========================================================================
  // Link state seen by the monitors
  // ===========================================================================
  bit          ready_for  [UNITS];    // HELLO_ACK of the current generation taken
  int unsigned hello_in   [UNITS];    // HELLOs of the peer handled since reset
  logic [15:0] hello_gens [UNITS];    // their generations
  int unsigned answers    [UNITS];    // HELLO_ACKs sent since reset
  int unsigned hello_sent [UNITS];
  int unsigned hello_acks [UNITS];
  int unsigned stale_acks [UNITS];    // HELLO_ACKs of another generation, ignored
  int unsigned reqs_sent  [UNITS];
  int unsigned acks_sent  [UNITS];

  // ===========================================================================
  // Requests of each unit's cluster
  // ===========================================================================
  typedef struct {
    bit                      live;
    bit                      pend;
    bit                      resolved;
    bit                      timed;
    bit                      silent;      // targets the cluster that never answers
    int unsigned             armed_at;
    int unsigned             sends;
    logic [SEQ_W-1:0]        seq;
    logic [3:0]              origin;
    int unsigned             count;
    logic [HARTS_PER_CL-1:0] harts;
    pt_action_t              action[MAX_ACTIONS];
  } slot_t;

  slot_t            slot_table[UNITS][SLOTS];
  slot_t            taken     [UNITS][$];    // REQs taken, until their tail is sent
  logic [SEQ_W-1:0] seq_next  [UNITS];
  int unsigned      issued    [UNITS];
  int unsigned      resolved  [UNITS];
  int unsigned      timed_out [UNITS];
  int unsigned      hellos    [UNITS];
  int unsigned      lates     [UNITS];
  int unsigned      errs      [UNITS];
  logic [SLOT_W-1:0] take_q_slot[UNITS];
  logic [2:0]        take_q_cluster[UNITS];

  function automatic logic [2:0] peer_of(input int unsigned u);
    return cluster_of(1 - u);
  endfunction

  function automatic int free_slot(input int unsigned u);
    for (int s = 0; s < SLOTS; s++) begin
      if (!slot_table[u][s].live) return s;
    end
    return -1;
  endfunction

  function automatic bit ring(input int unsigned u, input bit silent);
    int s;
    s = free_slot(u);
    if (s < 0) return 1'b0;
    slot_table[u][s].live     = 1'b1;
    slot_table[u][s].pend     = 1'b1;
    slot_table[u][s].resolved = 1'b0;
    slot_table[u][s].timed    = 1'b0;
    slot_table[u][s].silent   = silent;
    slot_table[u][s].armed_at = cycle;
    slot_table[u][s].sends    = 0;
    slot_table[u][s].seq      = seq_next[u];
    slot_table[u][s].origin   = 4'($urandom);
    slot_table[u][s].count    = action_count != 0 ? action_count : $urandom_range(1, MAX_ACTIONS);
    slot_table[u][s].harts    = HARTS_PER_CL'($urandom) | HARTS_PER_CL'(1);
    for (int i = 0; i < MAX_ACTIONS; i++) slot_table[u][s].action[i] = random_action();
    seq_next[u] = seq_next[u] + 1'b1;
    issued[u]++;
    return 1'b1;
  endfunction

  function automatic int unsigned open_requests(input int unsigned u);
    int unsigned n;
    n = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_table[u][s].live) n++;
    end
    return n;
  endfunction

  // Pending bits toward the peer and the silent cluster
  always_comb begin
    req_pend = '0;
    for (int u = 0; u < UNITS; u++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_table[u][s].live && slot_table[u][s].pend && !hide_pend[u]) begin
          req_pend[u][s][slot_table[u][s].silent ? SILENT : peer_of(u)] = 1'b1;
        end
      end
    end
  end

  // Slot fields in the cycle after the take
  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      req_seq[u]    = slot_table[u][take_q_slot[u]].seq;
      req_origin[u] = slot_table[u][take_q_slot[u]].origin;
      req_count[u]  = (ACT_IX_W + 1)'(slot_table[u][take_q_slot[u]].count);
      req_harts[u]  = slot_table[u][take_q_slot[u]].harts;
    end
  end

  // ===========================================================================
  // Distributor of each unit: takes, action reads, answers, HELLO, timeouts
  // ===========================================================================
  int unsigned cancel_pick[UNITS];

  for (genvar u = 0; u < UNITS; u++) begin : g_dist
    always @(posedge clk) begin
      if (!rst_n[u]) begin
        take_ready[u]   <= 1'b0;
        act_grant[u]    <= 1'b0;
        res_ready[u]    <= 1'b0;
        err_ready[u]    <= 1'b0;
        cancel_valid[u] <= 1'b0;
        cancel_slot[u]  <= '0;
      end else begin
        take_ready[u] <= !stall_ready || ($urandom_range(0, 3) != 0);
        act_grant[u]  <= !stall_ready || ($urandom_range(0, 2) != 0);
        res_ready[u]  <= !stall_ready || ($urandom_range(0, 3) != 0);
        err_ready[u]  <= !stall_ready || ($urandom_range(0, 1) != 0);

        // Take
        if (take_valid[u] && take_ready[u]) begin
          check(slot_table[u][take_slot[u]].live, $sformatf("unit %0d took free slot %0d", u,
                                                            take_slot[u]));
          check(slot_table[u][take_slot[u]].pend, $sformatf("unit %0d took slot %0d without its bit",
                                                            u, take_slot[u]));
          check(take_cluster[u] != SILENT, $sformatf("unit %0d took a REQ to a silent cluster", u));
          check(take_cluster[u] == peer_of(u), $sformatf("unit %0d took a REQ to cluster %0d", u,
                                                         take_cluster[u]));
          taken[u].push_back(slot_table[u][take_slot[u]]);
          if (trace) $display("%0d: unit %0d take slot %0d seq %0h", cycle, u, take_slot[u],
                              slot_table[u][take_slot[u]].seq);
          slot_table[u][take_slot[u]].pend <= 1'b0;
          slot_table[u][take_slot[u]].sends <= slot_table[u][take_slot[u]].sends + 1;
          take_q_slot[u]    <= take_slot[u];
          take_q_cluster[u] <= take_cluster[u];
        end

        // Action reads, data a cycle later
        if (act_valid[u] && act_grant[u]) begin
          check(slot_table[u][act_slot[u]].live, $sformatf("unit %0d read actions of free slot %0d",
                                                           u, act_slot[u]));
          check(int'(act_index[u]) < slot_table[u][act_slot[u]].count,
                $sformatf("unit %0d read action %0d of slot %0d", u, act_index[u], act_slot[u]));
          act_data[u] <= slot_table[u][act_slot[u]].action[act_index[u]];
        end else begin
          act_data[u] <= random_action();
        end

        // Answers. One that meets the cancel of its own slot is ignored, as
        // the distributor ignores an answer after the timeout.
        if (res_valid[u] && res_ready[u] && cancel_valid[u] && cancel_slot[u] == res_slot[u]) begin
          if (trace) $display("%0d: unit %0d answer slot %0d seq %0h with its cancel", cycle, u,
                              res_slot[u], res_seq[u]);
        end else if (res_valid[u] && res_ready[u]) begin
          automatic slot_t entry = slot_table[u][res_slot[u]];
          check(entry.live && !entry.silent, $sformatf("unit %0d answer for free slot %0d", u,
                                                       res_slot[u]));
          check(res_cluster[u] == peer_of(u), $sformatf("unit %0d answer from cluster %0d", u,
                                                        res_cluster[u]));
          check(res_seq[u] == entry.seq, $sformatf("unit %0d answer seq %0h for slot %0d of seq %0h",
                                                   u, res_seq[u], res_slot[u], entry.seq));
          check(!entry.resolved, $sformatf("unit %0d second answer for slot %0d", u, res_slot[u]));
          check(!entry.timed, $sformatf("unit %0d answer for timed-out slot %0d", u, res_slot[u]));
          check(entry.sends > 0, $sformatf("unit %0d answer for slot %0d never sent", u,
                                           res_slot[u]));
          check(res_word[u] == word_of(entry.harts, entry.seq, entry.origin),
                $sformatf("unit %0d answer word %0h, expected %0h", u, res_word[u],
                          word_of(entry.harts, entry.seq, entry.origin)));
          check(ready_for[u], $sformatf("unit %0d answer from an ACK before the peer's HELLO_ACK", u));
          if (trace) $display("%0d: unit %0d answer slot %0d seq %0h", cycle, u, res_slot[u],
                              res_seq[u]);
          slot_table[u][res_slot[u]].resolved <= 1'b1;
          slot_table[u][res_slot[u]].pend     <= 1'b0;
          resolved[u]++;
        end

        // HELLO re-arms the requests still waiting for that cluster
        if (hello_valid[u]) begin
          check(hello_cluster[u] == peer_of(u), $sformatf("unit %0d HELLO from cluster %0d", u,
                                                          hello_cluster[u]));
          hellos[u]++;
          for (int s = 0; s < SLOTS; s++) begin
            if (slot_table[u][s].live && !slot_table[u][s].silent && !slot_table[u][s].resolved &&
                !slot_table[u][s].timed) begin
              slot_table[u][s].pend <= 1'b1;
            end
          end
        end

        // Error log
        if (err_valid[u] && err_ready[u]) begin
          check(err[u].kind == ERR_XC_LATE_ACK, $sformatf("unit %0d logged kind %0d", u,
                                                          err[u].kind));
          errs[u]++;
        end
        if (late_ack[u]) begin
          lates[u]++;
          if (trace) $display("%0d: unit %0d late ACK", cycle, u);
        end
        if (trace && hold_valid[u]) $display("%0d: unit %0d hold slot %0d", cycle, u, hold_slot[u]);

        // Timer: one cancel per cycle, never on the slot being answered
        cancel_valid[u] <= 1'b0;
        if (timeout_cycles != 0) begin
          for (int k = 0; k < SLOTS; k++) begin
            automatic int s = (cancel_pick[u] + k) % SLOTS;
            if (!cancel_valid[u] && slot_table[u][s].live && !slot_table[u][s].resolved &&
                !slot_table[u][s].timed && cycle - slot_table[u][s].armed_at > timeout_cycles &&
                !(res_valid[u] && res_slot[u] == SLOT_W'(s)) &&
                !(take_valid[u] && take_slot[u] == SLOT_W'(s))) begin
              if (trace) $display("%0d: unit %0d cancel slot %0d seq %0h", cycle, u, s,
                                  slot_table[u][s].seq);
              cancel_valid[u] <= 1'b1;
              cancel_slot[u]  <= SLOT_W'(s);
              slot_table[u][s].timed <= 1'b1;
              slot_table[u][s].pend  <= 1'b0;
              timed_out[u]++;
              cancel_pick[u] = s + 1;
              break;
            end
          end
        end

        // Completed slots are freed once the link no longer reads them
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_table[u][s].live && (slot_table[u][s].resolved || slot_table[u][s].timed) &&
              !(hold_valid[u] && hold_slot[u] == SLOT_W'(s)) &&
              !(take_valid[u] && take_slot[u] == SLOT_W'(s)) &&
              !(act_valid[u] && act_slot[u] == SLOT_W'(s)) &&
              !(cancel_valid[u] && cancel_slot[u] == SLOT_W'(s)) && $urandom_range(0, 7) == 0) begin
            slot_table[u][s].live <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Remote-origin requests: dispatch, action reads and acks
  // ===========================================================================
  typedef enum {
    C_FREE,
    C_ARRIVED,
    C_TAKEN
  } ctx_state_e;

  typedef struct {
    ctx_state_e              state;
    bit                      dropped;     // HELLO came before the harts acked
    logic [SEQ_W-1:0]        seq;
    logic [3:0]              origin;
    int unsigned             count;
    logic [HARTS_PER_CL-1:0] harts;
    pt_action_t              action[MAX_ACTIONS];
  } context_t;

  // An acked context is free at once; its ACK leaves the link later. An ACK
  // queued before a HELLO must leave before the HELLO_ACK, and one of a
  // context that the HELLO found in dispatch may be suppressed.
  typedef struct {
    int unsigned               ctx;
    logic [SEQ_W-1:0]          seq;
    logic [2*HARTS_PER_CL-1:0] word;
    bit                        dropped;
    bit                        before_hello;
  } ack_due_t;

  context_t    ctx_table[UNITS][CONTEXTS];
  ack_due_t    acks_due [UNITS][$];
  int unsigned dispatched[UNITS];
  int unsigned seconds   [UNITS];    // copies of a REQ taken again after the first was acked
  int unsigned waits     [UNITS];    // REQ heads that found their context busy

  typedef struct {
    int unsigned ctx;
    int unsigned ready_at;
  } work_t;

  work_t       reads     [UNITS][$];
  work_t       acks      [UNITS][$];
  int unsigned read_index[UNITS];
  bit          rd_pending[UNITS];
  int unsigned rd_expect_ctx[UNITS];
  int unsigned rd_expect_ix[UNITS];

  for (genvar u = 0; u < UNITS; u++) begin : g_remote
    always @(posedge clk) begin
      if (!rst_n[u]) begin
        rmt_ready[u]  <= 1'b0;
        rd_valid[u]   <= 1'b0;
        rd_ctx[u]     <= '0;
        rd_index[u]   <= '0;
        ack_valid[u]  <= 1'b0;
        ack_ctx[u]    <= '0;
        ack_word[u]   <= '0;
        rd_pending[u] <= 1'b0;
        read_index[u] <= 0;
        reads[u].delete();
        acks[u].delete();
      end else begin
        rmt_ready[u] <= !stall_ready || ($urandom_range(0, 3) != 0);

        // Dispatch
        if (rmt_valid[u] && rmt_ready[u]) begin
          automatic int unsigned c = rmt[u].slot;
          automatic logic [TARGETS-1:0] targets = '0;
          check(c < CONTEXTS, $sformatf("unit %0d dispatch of context %0d", u, c));
          if (c < CONTEXTS) begin
            check(ctx_table[u][c].state == C_ARRIVED,
                  $sformatf("unit %0d dispatch of context %0d in state %s", u, c,
                            ctx_table[u][c].state.name()));
            targets[HARTS_PER_CL*cluster_of(u)+:HARTS_PER_CL] = ctx_table[u][c].harts;
            check(rmt[u].seq == ctx_table[u][c].seq, $sformatf("unit %0d context %0d seq %0h, sent %0h",
                                                               u, c, rmt[u].seq, ctx_table[u][c].seq));
            check(rmt[u].origin == ctx_table[u][c].origin,
                  $sformatf("unit %0d context %0d origin", u, c));
            check(int'(rmt[u].count) == ctx_table[u][c].count,
                  $sformatf("unit %0d context %0d count %0d, sent %0d", u, c, rmt[u].count,
                            ctx_table[u][c].count));
            check(rmt[u].targets == targets, $sformatf("unit %0d context %0d targets %0h, sent %0h", u,
                                                       c, rmt[u].targets, targets));
            ctx_table[u][c].state <= C_TAKEN;
            if (trace) $display("%0d: unit %0d dispatch context %0d seq %0h", cycle, u, c, rmt[u].seq);
            reads[u].push_back('{ctx: c, ready_at: cycle + $urandom_range(0, 4)});
            dispatched[u]++;
          end
        end

        // Action reads, one context at a time, data a cycle later
        if (rd_pending[u]) begin
          automatic int unsigned c = rd_expect_ctx[u];
          check(rd_data[u] == ctx_table[u][c].action[rd_expect_ix[u]],
                $sformatf("unit %0d context %0d action %0d differs from the one sent", u, c,
                          rd_expect_ix[u]));
        end
        rd_pending[u] <= 1'b0;
        if (rd_valid[u] && rd_ready[u]) begin
          rd_pending[u]    <= 1'b1;
          rd_expect_ctx[u] <= rd_ctx[u];
          rd_expect_ix[u]  <= rd_index[u];
          rd_valid[u]      <= 1'b0;
          if (int'(rd_index[u]) + 1 == ctx_table[u][rd_ctx[u]].count) begin
            acks[u].push_back('{ctx: rd_ctx[u], ready_at: cycle + $urandom_range(ack_min, ack_delay)});
            void'(reads[u].pop_front());
            read_index[u] <= 0;
          end else begin
            read_index[u] <= read_index[u] + 1;
          end
        end else if (!rd_valid[u] && reads[u].size() != 0 && reads[u][0].ready_at <= cycle) begin
          rd_valid[u] <= 1'b1;
          rd_ctx[u]   <= SLOT_W'(reads[u][0].ctx);
          rd_index[u] <= ACT_IX_W'(read_index[u]);
        end

        // Acks in arrival order at random times
        if (ack_valid[u] && ack_ready[u]) begin
          ack_valid[u] <= 1'b0;
          if (trace) $display("%0d: unit %0d acks context %0d", cycle, u, ack_ctx[u]);
          acks_due[u].push_back('{ctx: ack_ctx[u], seq: ctx_table[u][ack_ctx[u]].seq,
                                  word: ack_word[u], dropped: ctx_table[u][ack_ctx[u]].dropped,
                                  before_hello: 1'b0});
          ctx_table[u][ack_ctx[u]].state = C_FREE;
        end else if (!ack_valid[u] && acks[u].size() != 0 && acks[u][0].ready_at <= cycle) begin
          automatic int unsigned c = acks[u].pop_front().ctx;
          ack_valid[u] <= 1'b1;
          ack_ctx[u]   <= SLOT_W'(c);
          ack_word[u]  <= word_of(ctx_table[u][c].harts, ctx_table[u][c].seq, ctx_table[u][c].origin);
        end
      end
    end
  end

  // ===========================================================================
  // Fabric: one 4-flit buffer per source and virtual channel, random delay
  // ===========================================================================
  typedef struct {
    logic [XC_FLIT_W-1:0] flit;
    logic                 head;
    logic                 tail;
    int unsigned          ready_at;
    bit                   owed;       // a credit goes back to the sender
    bit                   extra;      // a copy the fabric added
    bit                   junk;       // a malformed message the fabric added
  } fabric_flit_t;

  typedef struct {
    int unsigned  vc;
    fabric_flit_t f;
  } junk_flit_t;

  fabric_flit_t fabric     [UNITS][2][$];
  int unsigned  in_use     [UNITS][2];
  int unsigned  rx_credits [UNITS][2];
  bit           dropping   [UNITS][2];    // rest of a message toward no unit
  int unsigned  dups       [UNITS];
  int unsigned  dups_taken [UNITS];
  logic [1:0]   credit_next[UNITS];
  bit           mid        [UNITS][2];    // the sender is inside a message
  junk_flit_t   junk_q     [UNITS][$];    // malformed messages to add, by source
  logic [UNITS-1:0] rx_junk;

  for (genvar u = 0; u < UNITS; u++) begin : g_fabric
    always_comb tx_credit[u] = credit_next[u];

    // Flits into the fabric
    always @(posedge clk) begin
      if (!rst_n[u]) begin
        // Flits taken before the reset stay in the fabric but owe no credit
        for (int vc = 0; vc < 2; vc++) begin
          for (int i = 0; i < fabric[u][vc].size(); i++) fabric[u][vc][i].owed = 1'b0;
          in_use[u][vc] = 0;
          mid[u][vc]    = 1'b0;
        end
      end else if (tx_valid[u]) begin
        automatic int vc = tx_vc[u];
        automatic pt_xc_head_t head = tx_flit[u];
        check(in_use[u][vc] < LINK_DEPTH, $sformatf("unit %0d sent VC %0d without a credit", u, vc));
        in_use[u][vc]++;
        mid[u][vc] = !tx_tail[u];
        fabric[u][vc].push_back('{flit: tx_flit[u], head: tx_head[u], tail: tx_tail[u],
                                  ready_at: cycle + 1 + $urandom_range(0, fabric_delay) +
                                            (vc == XC_VC_REQ ? req_delay : 0),
                                  owed: 1'b1, extra: 1'b0, junk: 1'b0});
        if (tx_head[u] && vc == XC_VC_ACK && head.msg == XC_MSG_ACK && tx_tail[u] &&
            $urandom_range(0, 99) < dup_percent) begin
          fabric[u][vc].push_back('{flit: tx_flit[u], head: 1'b1, tail: 1'b1,
                                    ready_at: cycle + 1 + $urandom_range(0, 4 * fabric_delay),
                                    owed: 1'b0, extra: 1'b1, junk: 1'b0});
          dups[u]++;
        end
      end

      // A malformed message goes in whole, between two messages of its channel
      if (junk_q[u].size() != 0 && !mid[u][junk_q[u][0].vc]) begin
        automatic int unsigned vc = junk_q[u][0].vc;
        automatic bit last;
        do begin
          automatic junk_flit_t j = junk_q[u].pop_front();
          j.f.ready_at = cycle + 1;
          fabric[u][vc].push_back(j.f);
          last = junk_q[u].size() == 0 || junk_q[u][0].f.head;
        end while (!last);
      end
    end
  end

  // Delivery toward each unit, one flit per cycle; flits toward a unit in reset
  // and messages toward a cluster that is not built are dropped
  for (genvar u = 0; u < UNITS; u++) begin : g_deliver
    localparam int unsigned S = 1 - u;
    always @(posedge clk) begin
      automatic int vc_pick = -1;
      credit_next[S] <= '0;
      rx_valid[u] <= 1'b0;
      rx_flit[u]  <= $urandom;
      rx_vc[u]    <= 1'($urandom);
      rx_head[u]  <= 1'($urandom);
      rx_tail[u]  <= 1'($urandom);
      rx_junk[u]  <= 1'b0;
      if (!rst_n[u]) begin
        rx_credits[u][0] = LINK_DEPTH;
        rx_credits[u][1] = LINK_DEPTH;
      end else begin
        for (int vc = 0; vc < 2; vc++) begin
          if (rx_credit[u][vc]) rx_credits[u][vc]++;
          check(rx_credits[u][vc] <= LINK_DEPTH, $sformatf("unit %0d returned too many credits", u));
        end
      end
      for (int k = 0; k < 2; k++) begin
        automatic int vc = (k + int'(cycle[0])) % 2;
        if (vc_pick < 0 && fabric[S][vc].size() != 0 && fabric[S][vc][0].ready_at <= cycle &&
            !(hold_rx[u] && rst_n[u])) begin
          automatic fabric_flit_t f = fabric[S][vc][0];
          automatic pt_xc_head_t head = f.flit;
          if (f.head) dropping[S][vc] = head.dst != cluster_of(u) && !f.junk;
          if (dropping[S][vc] || !rst_n[u]) begin
            void'(fabric[S][vc].pop_front());
            if (f.owed && rst_n[S]) begin
              credit_next[S][vc] <= 1'b1;
              in_use[S][vc]--;
            end
          end else if (rx_credits[u][vc] != 0) begin
            vc_pick = vc;
          end
        end
      end
      if (vc_pick >= 0) begin
        automatic fabric_flit_t f = fabric[S][vc_pick].pop_front();
        rx_credits[u][vc_pick]--;
        rx_valid[u] <= 1'b1;
        rx_flit[u]  <= f.flit;
        rx_vc[u]    <= 1'(vc_pick);
        rx_head[u]  <= f.head;
        rx_tail[u]  <= f.tail;
        rx_junk[u]  <= f.junk;
        if (f.owed && rst_n[S]) begin
          credit_next[S][vc_pick] <= 1'b1;
          in_use[S][vc_pick]--;
        end
        if (f.extra) dups_taken[u]++;
      end
    end
  end

  // ===========================================================================
  // Link monitors
  // ===========================================================================
  // Sender side: what each unit puts on its link. Receiver side: what reaches
  // it, kept in order as the REQ channel does, which sets the contexts the
  // testbench expects to be dispatched.

  typedef struct {
    bit                      open;
    pt_xc_req_head_t         head;
    int unsigned             flits;
    logic [63:0]             low;
    pt_action_t              action[MAX_ACTIONS];
  } assembly_t;

  // A whole message of the REQ channel, waiting for its turn
  typedef struct {
    bit                      hello;
    logic [3:0]              generation;
    pt_xc_req_head_t         head;
    pt_action_t              action[MAX_ACTIONS];
  } arrival_t;

  assembly_t tx_asm[UNITS];
  assembly_t rx_asm[UNITS];
  arrival_t  arrivals[UNITS][$];

  function automatic pt_action_t action_of(input logic [63:0] low, input logic [63:0] high);
    pt_sd_raw_action_t raw;
    logic              bad;
    raw = {high, low};
    return pt_decode_action(raw, bad);
  endfunction

  function automatic logic [3:0] generation_of(input logic [XC_FLIT_W-1:0] flit);
    return flit[14:11];
  endfunction

  for (genvar u = 0; u < UNITS; u++) begin : g_monitor
    // Transmit side
    always @(posedge clk) begin
      if (!rst_n[u]) begin
        tx_asm[u].open = 1'b0;
        taken[u].delete();
      end else if (tx_valid[u]) begin
        automatic pt_xc_head_t head = tx_flit[u];
        if (trace && tx_head[u]) $display("%0d: unit %0d sends %s vc %0d flit %h", cycle, u,
                                          head.msg.name(), tx_vc[u], tx_flit[u]);
        if (tx_vc[u] == XC_VC_ACK) begin
          check(tx_head[u] && tx_tail[u], $sformatf("unit %0d ACK-channel message of more than one flit",
                                                    u));
          check(head.src == cluster_of(u), $sformatf("unit %0d ACK-channel source %0d", u, head.src));
          if (head.msg == XC_MSG_ACK && head.dst == peer_of(u)) begin
            automatic pt_xc_ack_t ack = tx_flit[u];
            automatic int unsigned c = context_of(cluster_of(u), head.dst, ack.tracker);
            automatic bit found = 1'b0;
            for (int k = 0; k < acks_due[u].size(); k++) begin
              if (!found && acks_due[u][k].ctx == c) begin
                found = 1'b1;
                check(ack.seq == acks_due[u][k].seq, $sformatf(
                      "unit %0d ACK seq %0h for context %0d acked with seq %0h", u, ack.seq, c,
                      acks_due[u][k].seq));
                check(ack.status == acks_due[u][k].word, $sformatf(
                      "unit %0d ACK status %0h, acked %0h", u, ack.status, acks_due[u][k].word));
                acks_due[u].delete(k);
              end
            end
            check(found, $sformatf("unit %0d ACK for context %0d, which was not acked", u, c));
            acks_sent[u]++;
          end else if (head.msg == XC_MSG_HELLO_ACK && head.dst == peer_of(u)) begin
            check(answers[u] < hello_in[u], $sformatf("unit %0d HELLO_ACK without a HELLO", u));
            check(hello_gens[u][generation_of(tx_flit[u])], $sformatf(
                  "unit %0d HELLO_ACK of generation %0d, no HELLO of it handled (generations %b)", u,
                  generation_of(tx_flit[u]), hello_gens[u]));
            for (int c = 0; c < CONTEXTS; c++) begin
              check(!(ctx_table[u][c].dropped && ctx_table[u][c].state == C_TAKEN),
                    $sformatf("unit %0d HELLO_ACK with context %0d still in dispatch", u, c));
            end

            // ACKs queued before the HELLO have left; those of dropped contexts no longer may
            for (int k = acks_due[u].size() - 1; k >= 0; k--) begin
              check(!acks_due[u][k].before_hello, $sformatf(
                    "unit %0d HELLO_ACK ahead of the ACK of context %0d seq %0h", u, acks_due[u][k].ctx,
                    acks_due[u][k].seq));
              if (acks_due[u][k].dropped || acks_due[u][k].before_hello) acks_due[u].delete(k);
            end
            answers[u]++;
          end else begin
            check(1'b0, $sformatf("unit %0d ACK-channel message %0d to cluster %0d", u, head.msg,
                                  head.dst));
          end
        end else begin
          if (tx_head[u]) begin
            check(!tx_asm[u].open, $sformatf("unit %0d REQ-channel head inside a message", u));
            check(head.src == cluster_of(u), $sformatf("unit %0d REQ-channel source %0d", u, head.src));
            if (head.msg == XC_MSG_HELLO) begin
              check(tx_tail[u], $sformatf("unit %0d HELLO of more than one flit", u));
              check(head.dst != cluster_of(u), $sformatf("unit %0d HELLO to itself", u));
              check(generation_of(tx_flit[u]) == generation[u], $sformatf(
                    "unit %0d HELLO of generation %0d in its life of generation %0d", u,
                    generation_of(tx_flit[u]), generation[u]));
              if (head.dst == peer_of(u)) hello_sent[u]++;
            end else begin
              automatic pt_xc_req_head_t req = tx_flit[u];
              check(head.msg == XC_MSG_REQ, $sformatf("unit %0d REQ-channel message %0d", u, head.msg));
              check(head.dst == peer_of(u), $sformatf("unit %0d REQ to cluster %0d", u, head.dst));
              check(ready_for[u], $sformatf("unit %0d REQ before the peer's HELLO_ACK", u));
              check(!tx_tail[u], $sformatf("unit %0d REQ without actions", u));
              tx_asm[u].open  = 1'b1;
              tx_asm[u].head  = req;
              tx_asm[u].flits = 0;
            end
          end else begin
            check(tx_asm[u].open, $sformatf("unit %0d REQ-channel flit outside a message", u));
            if (tx_asm[u].flits % 2 == 0) begin
              tx_asm[u].low = tx_flit[u];
            end else begin
              tx_asm[u].action[tx_asm[u].flits/2] = action_of(tx_asm[u].low, tx_flit[u]);
            end
            tx_asm[u].flits++;
            if (tx_tail[u]) begin
              automatic pt_xc_req_head_t req = tx_asm[u].head;
              automatic bit found = 1'b0;
              tx_asm[u].open = 1'b0;
              check(tx_asm[u].flits == 2 * req.count, $sformatf("unit %0d REQ of %0d flits, count %0d",
                                                               u, tx_asm[u].flits, req.count));
              // The slot may be freed once its actions are read, so the REQ
              // is checked against the slot as it was taken
              for (int k = 0; k < taken[u].size(); k++) begin
                if (!found && taken[u][k].seq == req.seq) begin
                  automatic slot_t entry = taken[u][k];
                  found = 1'b1;
                  check(int'(req.count) == entry.count,
                        $sformatf("unit %0d REQ count %0d, slot %0d", u, req.count, entry.count));
                  check(req.harts == entry.harts, $sformatf("unit %0d REQ harts", u));
                  check(req.origin == entry.origin, $sformatf("unit %0d REQ origin", u));
                  for (int i = 0; i < MAX_ACTIONS; i++) begin
                    if (i < req.count) begin
                      check(tx_asm[u].action[i] == entry.action[i],
                            $sformatf("unit %0d REQ seq %0h action %0d", u, req.seq, i));
                    end
                  end
                  taken[u].delete(k);
                end
              end
              check(found, $sformatf("unit %0d REQ for seq %0h that was not taken", u, req.seq));
              reqs_sent[u]++;
            end
          end
        end
      end
    end

    // Receive side: messages in arrival order
    always @(posedge clk) begin
      if (!rst_n[u]) begin
        rx_asm[u].open = 1'b0;
        arrivals[u].delete();
        ready_for[u] = 1'b0;
      end else if (rx_valid[u] && !rx_junk[u]) begin
        automatic pt_xc_head_t head = rx_flit[u];
        if (trace && rx_head[u]) $display("%0d: unit %0d gets %s vc %0d flit %h", cycle, u,
                                          head.msg.name(), rx_vc[u], rx_flit[u]);
        if (rx_vc[u] == XC_VC_ACK) begin
          if (head.msg == XC_MSG_HELLO_ACK) begin
            if (generation_of(rx_flit[u]) == generation[u]) begin
              ready_for[u] = 1'b1;
              hello_acks[u]++;
            end else begin
              stale_acks[u]++;
            end
          end
        end else if (rx_head[u]) begin
          rx_asm[u].open = 1'b0;
          if (head.msg == XC_MSG_HELLO) begin
            automatic arrival_t hello;
            hello.hello      = 1'b1;
            hello.generation = generation_of(rx_flit[u]);
            hello.head       = '0;
            arrivals[u].push_back(hello);
          end else if (head.msg == XC_MSG_REQ) begin
            automatic pt_xc_req_head_t req = rx_flit[u];
            automatic int unsigned c = context_of(cluster_of(u), req.src, req.tracker);
            rx_asm[u].open  = 1'b1;
            rx_asm[u].head  = req;
            rx_asm[u].flits = 0;
            if (arrivals[u].size() == 0 && ctx_table[u][c].state != C_FREE &&
                !(ctx_table[u][c].dropped && ctx_table[u][c].state == C_ARRIVED)) begin
              waits[u]++;
              if (trace) $display("%0d: unit %0d REQ seq %0h meets context %0d busy", cycle, u,
                                  req.seq, c);
            end
          end
        end else if (rx_asm[u].open) begin
          if (rx_asm[u].flits % 2 == 0) begin
            rx_asm[u].low = rx_flit[u];
          end else begin
            rx_asm[u].action[rx_asm[u].flits/2] = action_of(rx_asm[u].low, rx_flit[u]);
          end
          rx_asm[u].flits++;
          if (rx_tail[u]) begin
            automatic arrival_t req;
            rx_asm[u].open = 1'b0;
            req.hello      = 1'b0;
            req.generation = '0;
            req.head       = rx_asm[u].head;
            for (int i = 0; i < MAX_ACTIONS; i++) req.action[i] = rx_asm[u].action[i];
            arrivals[u].push_back(req);
          end
        end
      end
    end

    // The REQ channel in order: a HELLO drops the contexts not yet dispatched
    // and marks the others, and a REQ waits until its context is free. A
    // context left arrived by a HELLO counts as free, because the next REQ on
    // it can follow only the HELLO_ACK.
    always @(posedge clk) begin
      if (!rst_n[u]) begin
        for (int c = 0; c < CONTEXTS; c++) begin
          ctx_table[u][c].state   = C_FREE;
          ctx_table[u][c].dropped = 1'b0;
        end
        acks_due[u].delete();
        hello_in[u]   = 0;
        hello_gens[u] = '0;
        answers[u]    = 0;
      end else begin
        while (arrivals[u].size() != 0) begin
          if (arrivals[u][0].hello) begin
            hello_in[u]++;
            hello_gens[u][arrivals[u][0].generation] = 1'b1;
            for (int c = 0; c < CONTEXTS; c++) begin
              if (ctx_table[u][c].state != C_FREE) ctx_table[u][c].dropped = 1'b1;
            end
            for (int k = 0; k < acks_due[u].size(); k++) begin
              if (!acks_due[u][k].dropped) acks_due[u][k].before_hello = 1'b1;
            end
            void'(arrivals[u].pop_front());
          end else begin
            automatic pt_xc_req_head_t req = arrivals[u][0].head;
            automatic int unsigned c = context_of(cluster_of(u), req.src, req.tracker);
            if (!(ctx_table[u][c].state == C_FREE ||
                  (ctx_table[u][c].dropped && ctx_table[u][c].state == C_ARRIVED))) begin
              break;
            end
            if (ctx_table[u][c].state == C_FREE && ctx_table[u][c].seq == req.seq &&
                !ctx_table[u][c].dropped) begin
              seconds[u]++;
            end
            ctx_table[u][c].state   = C_ARRIVED;
            ctx_table[u][c].dropped = 1'b0;
            ctx_table[u][c].seq     = req.seq;
            ctx_table[u][c].origin  = req.origin;
            ctx_table[u][c].count   = req.count;
            ctx_table[u][c].harts   = req.harts;
            for (int i = 0; i < MAX_ACTIONS; i++) ctx_table[u][c].action[i] = arrivals[u][0].action[i];
            void'(arrivals[u].pop_front());
          end
        end
      end
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic reset_unit(input int unsigned u, input int unsigned cycles);
    rst_n[u] = 1'b0;
    for (int s = 0; s < SLOTS; s++) slot_table[u][s].live = 1'b0;
    seq_next[u] = '0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    generation[u] = generation[u] + 1'b1;
    rst_n[u]      = 1'b1;
  endtask

  task automatic wait_ready(input string name);
    int unsigned start;
    start = cycle;
    while (!(ready_for[0] && ready_for[1]) && cycle - start < SETTLE) @(posedge clk);
    check(ready_for[0] && ready_for[1], $sformatf("%s: HELLO exchange not finished", name));
  endtask

  // Every request of a unit resolved or timed out, every context back to free
  task automatic drain(input string name);
    int unsigned start;
    bit          busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int u = 0; u < UNITS; u++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_table[u][s].live && !slot_table[u][s].resolved && !slot_table[u][s].timed) busy = 1'b1;
        end
        for (int c = 0; c < CONTEXTS; c++) begin
          if (ctx_table[u][c].state != C_FREE &&
              !(ctx_table[u][c].dropped && ctx_table[u][c].state == C_ARRIVED)) busy = 1'b1;
        end
        for (int k = 0; k < acks_due[u].size(); k++) begin
          if (!acks_due[u][k].dropped) busy = 1'b1;
        end
        if (arrivals[u].size() != 0) busy = 1'b1;
      end
    end while (busy && cycle - start < 40 * SETTLE);
    check(!busy, $sformatf("%s: requests or contexts still open after %0d cycles", name,
                           40 * SETTLE));
    repeat (50) @(posedge clk);
  endtask

  // Malformed messages toward unit u, none of which may take effect
  function automatic void junk_flit(input int unsigned u, input int unsigned vc,
                                    input logic [63:0] flit, input bit head, input bit tail);
    junk_q[1-u].push_back('{vc: vc, f: '{flit: flit, head: head, tail: tail, ready_at: 0,
                                         owed: 1'b0, extra: 1'b0, junk: 1'b1}});
  endfunction

  function automatic logic [63:0] junk_req(input int unsigned u, input logic [2:0] src,
                                           input logic [2:0] dst, input int unsigned count);
    pt_xc_req_head_t req;
    req         = '0;
    req.msg     = XC_MSG_REQ;
    req.src     = src;
    req.dst     = dst;
    req.tracker = 1'($urandom);
    req.seq     = 16'hdead;
    req.count   = 4'(count);
    req.harts   = 16'h0001;
    return req;
  endfunction

  function automatic void add_junk(input int unsigned u);
    logic [2:0] own = cluster_of(u);
    logic [2:0] src = peer_of(u);
    pt_xc_ack_t ack;
    pt_xc_head_t other;
    ack         = '0;
    ack.msg     = XC_MSG_ACK;
    ack.src     = src;
    ack.dst     = own;
    ack.tracker = 1'($urandom);
    ack.seq     = 16'hbeef;
    ack.status  = '1;
    other       = '0;
    other.src   = src;
    other.dst   = own;
    case ($urandom_range(0, 10))
      0: begin  // REQ for another cluster
        junk_flit(u, XC_VC_REQ, junk_req(u, src, SILENT, 1), 1'b1, 1'b0);
        junk_flit(u, XC_VC_REQ, 64'($urandom), 1'b0, 1'b0);
        junk_flit(u, XC_VC_REQ, 64'($urandom), 1'b0, 1'b1);
      end
      1: begin  // REQ from the own cluster
        junk_flit(u, XC_VC_REQ, junk_req(u, own, own, 1), 1'b1, 1'b0);
        junk_flit(u, XC_VC_REQ, 64'($urandom), 1'b0, 1'b0);
        junk_flit(u, XC_VC_REQ, 64'($urandom), 1'b0, 1'b1);
      end
      2: begin  // unknown type
        other.msg = pt_xc_msg_e'(4'd7);
        junk_flit(u, XC_VC_REQ, other, 1'b1, 1'b1);
      end
      3: junk_flit(u, XC_VC_REQ, ack, 1'b1, 1'b1);  // ACK on the REQ channel
      4: begin  // REQ head on the ACK channel
        junk_flit(u, XC_VC_ACK, junk_req(u, src, own, 1), 1'b1, 1'b1);
      end
      5: junk_flit(u, XC_VC_REQ, junk_req(u, src, own, 0), 1'b1, 1'b1);  // no action
      6: begin  // nine actions
        junk_flit(u, XC_VC_REQ, junk_req(u, src, own, 9), 1'b1, 1'b0);
        for (int i = 0; i < 18; i++) junk_flit(u, XC_VC_REQ, 64'($urandom), 1'b0, i == 17);
      end
      7: begin  // tail early
        junk_flit(u, XC_VC_REQ, junk_req(u, src, own, 2), 1'b1, 1'b0);
        junk_flit(u, XC_VC_REQ, 64'($urandom), 1'b0, 1'b0);
        junk_flit(u, XC_VC_REQ, 64'($urandom), 1'b0, 1'b1);
      end
      8: begin  // tail late
        junk_flit(u, XC_VC_REQ, junk_req(u, src, own, 1), 1'b1, 1'b0);
        for (int i = 0; i < 4; i++) junk_flit(u, XC_VC_REQ, 64'($urandom), 1'b0, i == 3);
      end
      9: begin  // HELLO without its tail mark
        other.msg = XC_MSG_HELLO;
        junk_flit(u, XC_VC_REQ, other, 1'b1, 1'b0);
      end
      default: junk_flit(u, XC_VC_ACK, ack, 1'b1, 1'b0);  // ACK without its tail mark
    endcase
  endfunction

  // ACK of a cluster that is not up, toward unit u
  function automatic void flood_ack(input int unsigned u);
    pt_xc_ack_t ack;
    ack         = '0;
    ack.msg     = XC_MSG_ACK;
    ack.src     = SILENT;
    ack.dst     = cluster_of(u);
    ack.tracker = 1'($urandom);
    ack.seq     = 16'hf10d;
    junk_flit(u, XC_VC_ACK, ack, 1'b1, 1'b1);
  endfunction

  // The timer cannot see a HELLO coming, so the cancel is raised in the
  // middle of the HELLO's cycle. Nothing in the unit feeds a cancel back
  // into hello_valid_o.
  always @(negedge clk) begin
    if (cancel_at_hello && rst_n[0] && hello_valid[0] && !cancel_valid[0]) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!cancel_valid[0] && slot_table[0][s].live && !slot_table[0][s].silent &&
            !slot_table[0][s].resolved && !slot_table[0][s].timed &&
            !(res_valid[0] && res_slot[0] == SLOT_W'(s)) &&
            !(take_valid[0] && take_slot[0] == SLOT_W'(s))) begin
          cancel_valid[0]           = 1'b1;
          cancel_slot[0]            = SLOT_W'(s);
          slot_table[0][s].timed    = 1'b1;
          slot_table[0][s].pend     = 1'b0;
          timed_out[0]++;
          hello_cancels++;
          for (int t = 0; t < XC_TRACKERS; t++) begin
            if (g_unit[0].u_xc.u_track.held_q[peer_of(0)][t] &&
                !g_unit[0].u_xc.u_track.stale_q[peer_of(0)][t] &&
                g_unit[0].u_xc.u_track.slot_q[peer_of(0)][t] == SLOT_W'(s)) begin
              hello_cancels_held++;
            end
          end
        end
      end
    end
  end

  // Longest wait of a HELLO at the head of unit 0's REQ channel
  always @(posedge clk) begin
    if (!rst_n[0] || !g_unit[0].u_xc.hello_wait) begin
      hello_wait_now = 0;
    end else begin
      hello_wait_now++;
      if (hello_wait_now > hello_wait_longest) hello_wait_longest = hello_wait_now;
      if (g_unit[0].u_xc.rx_valid[XC_VC_ACK]) hello_wait_flooded++;
    end
  end

  task automatic traffic(input int unsigned count, input int unsigned gap);
    int unsigned rung;
    rung = 0;
    while (rung < count) begin
      for (int u = 0; u < UNITS; u++) begin
        if (rst_n[u] && $urandom_range(0, gap) == 0 && ring(u, 1'b0)) rung++;
      end
      @(posedge clk);
    end
  endtask

  // Requests both ways, no timer: each is answered once with its word
  task automatic test_stream();
    int unsigned fails_before = checks_failed;
    int unsigned done_before = resolved[0] + resolved[1];
    int unsigned issued_before = issued[0] + issued[1];
    int unsigned lates_before = lates[0] + lates[1];
    traffic(60, 6);
    drain("stream");
    check(resolved[0] + resolved[1] - done_before == issued[0] + issued[1] - issued_before,
          "stream: every request answered");
    check(lates[0] + lates[1] == lates_before, "stream: no late ACK");
    finish_test("stream", fails_before);
  endtask

  // Back-to-back requests with stalls everywhere, trackers and credits full
  task automatic test_burst();
    int unsigned fails_before = checks_failed;
    int unsigned done_before = resolved[0] + resolved[1];
    int unsigned issued_before = issued[0] + issued[1];
    stall_ready  = 1'b1;
    fabric_delay = 12;
    ack_delay    = 60;
    traffic(50, 0);
    drain("burst");
    check(resolved[0] + resolved[1] - done_before == issued[0] + issued[1] - issued_before,
          "burst: every request answered");
    stall_ready  = 1'b0;
    fabric_delay = 3;
    ack_delay    = 8;
    finish_test("burst", fails_before);
  endtask

  // A cluster that never answers holds up only requests to itself
  task automatic test_silent();
    int unsigned fails_before = checks_failed;
    int unsigned done_before = resolved[0] + resolved[1];
    int unsigned issued_before = issued[0] + issued[1];
    int unsigned timed_before = timed_out[0] + timed_out[1];
    timeout_cycles = 2_000;
    for (int i = 0; i < 4; i++) begin
      void'(ring(0, 1'b1));
      void'(ring(1, 1'b1));
    end
    traffic(30, 4);
    drain("silent");
    check(timed_out[0] + timed_out[1] - timed_before == 8, "silent: only the silent requests time out");
    check(resolved[0] + resolved[1] - done_before == issued[0] + issued[1] - issued_before - 8,
          "silent: every other request answered");
    timeout_cycles = 0;
    finish_test("silent", fails_before);
  endtask

  // Timer shorter than the harts: ACKs arrive late and are dropped and logged
  task automatic test_late();
    int unsigned fails_before = checks_failed;
    int unsigned lates_before = lates[0] + lates[1];
    int unsigned errs_before = errs[0] + errs[1];
    int unsigned timed_before = timed_out[0] + timed_out[1];
    timeout_cycles = 150;
    ack_delay      = 400;
    traffic(30, 10);
    drain("late");
    timeout_cycles = 0;
    ack_delay      = 8;
    repeat (2 * SETTLE) @(posedge clk);
    check(timed_out[0] + timed_out[1] > timed_before, "late: some requests timed out");
    check(lates[0] + lates[1] > lates_before, "late: late ACKs were seen");
    check(lates[0] + lates[1] - lates_before == errs[0] + errs[1] - errs_before,
          "late: one log entry per late ACK");
    // Trackers are free again, so later requests still go through
    begin
      int unsigned done_before = resolved[0] + resolved[1];
      int unsigned issued_before = issued[0] + issued[1];
      traffic(20, 4);
      drain("late, after");
      check(resolved[0] + resolved[1] - done_before == issued[0] + issued[1] - issued_before,
            "late: requests after the timeouts answered");
    end
    finish_test("late", fails_before);
  endtask

  // The fabric doubles ACK messages; every copy is dropped and logged
  task automatic test_double();
    int unsigned fails_before = checks_failed;
    int unsigned lates_before = lates[0] + lates[1];
    int unsigned taken_before = dups_taken[0] + dups_taken[1];
    int unsigned done_before = resolved[0] + resolved[1];
    int unsigned issued_before = issued[0] + issued[1];
    dup_percent = 50;
    traffic(40, 4);
    drain("double");
    dup_percent = 0;
    repeat (SETTLE) @(posedge clk);
    check(dups_taken[0] + dups_taken[1] > taken_before, "double: copies were delivered");
    check(lates[0] + lates[1] - lates_before == dups_taken[0] + dups_taken[1] - taken_before,
          "double: every copy dropped and logged");
    check(resolved[0] + resolved[1] - done_before == issued[0] + issued[1] - issued_before,
          "double: every request answered once");
    finish_test("double", fails_before);
  endtask

  // Malformed messages between real ones: no dispatch, answer or HELLO from them
  task automatic test_junk();
    int unsigned fails_before = checks_failed;
    int unsigned hellos_before = hellos[0] + hellos[1];
    int unsigned done_before = resolved[0] + resolved[1];
    int unsigned issued_before = issued[0] + issued[1];
    fork
      traffic(40, 4);
      for (int i = 0; i < 60; i++) begin
        add_junk($urandom_range(0, 1));
        repeat ($urandom_range(2, 30)) @(posedge clk);
      end
    join
    drain("junk");
    check(hellos[0] + hellos[1] == hellos_before, "junk: a malformed message acted as HELLO");
    check(resolved[0] + resolved[1] - done_before == issued[0] + issued[1] - issued_before,
          "junk: every request answered");
    finish_test("junk", fails_before);
  endtask

  // A HELLO behind an ACK channel that never empties. The flood is ACKs from
  // a cluster that is not up, each dropped and logged, so the receive buffer
  // stays full. The HELLO's wait at the head of the REQ channel is read
  // inside unit 0.
  task automatic test_flood(input int unsigned rounds);
    int unsigned fails_before = checks_failed;
    for (int r = 0; r < rounds; r++) begin
      automatic bit          flooding = 1'b1;
      automatic int unsigned start;
      automatic int unsigned hellos_before = hellos[0];
      hello_wait_longest = 0;
      hello_wait_flooded = 0;
      fork
        traffic(10, 3);
        while (flooding) begin
          if (junk_q[1].size() == 0 && fabric[1][XC_VC_ACK].size() < LINK_DEPTH) flood_ack(0);
          @(posedge clk);
        end
        begin
          repeat ($urandom_range(20, 80)) @(posedge clk);
          reset_unit(1, $urandom_range(1, 20));
          start = cycle;
          while (!ready_for[1] && cycle - start < SETTLE) @(posedge clk);
          check(ready_for[1], "flood: HELLO not answered under a flooded ACK channel");
          repeat (20) @(posedge clk);
          flooding = 1'b0;
        end
      join
      wait_ready("flood");
      drain("flood");
      check(hellos[0] > hellos_before, "flood: unit 0 handled no HELLO");
      check(hello_wait_flooded != 0, "flood: the HELLO never waited behind ACK channel flits");
      $display("flood: HELLO waited up to %0d cycles, %0d of them behind ACK flits",
               hello_wait_longest, hello_wait_flooded);
      check(hello_wait_longest <= HELLO_BOUND, $sformatf(
            "flood: HELLO waited %0d cycles at the head of the REQ channel, limit %0d",
            hello_wait_longest, HELLO_BOUND));
    end
    finish_test("flood", fails_before);
  endtask

  // A request of unit 0 times out in the cycle in which unit 0 handles the
  // HELLO of unit 1. The request is not sent again, and its tracker is free
  // for the traffic that follows.
  task automatic test_hello_timeout(input int unsigned rounds);
    int unsigned fails_before = checks_failed;
    int unsigned met_before = hello_cancels;
    int unsigned held_before = hello_cancels_held;
    for (int r = 0; r < rounds; r++) begin
      cancel_at_hello = 1'b1;
      fork
        traffic(20, 2);
        begin
          repeat ($urandom_range(20, 120)) @(posedge clk);
          reset_unit(1, $urandom_range(1, 20));
        end
      join
      wait_ready("hello_timeout");
      cancel_at_hello = 1'b0;
      drain("hello_timeout");
      // Every request has ended and none timed out on its own, so no tracker
      // may be left waiting for a late ACK
      check(g_unit[0].u_xc.u_track.held_q[peer_of(0)] == '0,
            "hello_timeout: a tracker of a request timed out in the HELLO's cycle is still held");
    end
    traffic(20, 3);
    drain("hello_timeout");
    $display("hello_timeout: %0d timeouts in a HELLO's cycle, %0d of them on a held tracker",
             hello_cancels - met_before, hello_cancels_held - held_before);
    check(hello_cancels_held > held_before, "hello_timeout: no timeout met a HELLO on a held tracker");
    finish_test("hello_timeout", fails_before);
  endtask

  // One unit resets under traffic; the other re-sends and completes
  task automatic test_reset(input int unsigned rounds);
    int unsigned fails_before = checks_failed;
    for (int r = 0; r < rounds; r++) begin
      automatic int unsigned victim = $urandom_range(0, 1);
      automatic int unsigned other = 1 - victim;
      automatic int unsigned hellos_before = hellos[other];
      fork
        traffic(20, 3);
        begin
          repeat ($urandom_range(10, 300)) @(posedge clk);
          reset_unit(victim, $urandom_range(1, 40));
        end
      join
      wait_ready("reset");
      drain("reset");
      check(hellos[other] > hellos_before, $sformatf("reset: unit %0d saw no HELLO", other));
    end
    finish_test("reset", fails_before);
  endtask

  // Both units reset with their HELLOs crossing
  task automatic test_both_reset(input int unsigned rounds);
    int unsigned fails_before = checks_failed;
    for (int r = 0; r < rounds; r++) begin
      fork
        traffic(16, 3);
        begin
          repeat ($urandom_range(10, 200)) @(posedge clk);
          fork
            reset_unit(0, $urandom_range(1, 30));
            begin
              repeat ($urandom_range(0, 30)) @(posedge clk);
              reset_unit(1, $urandom_range(1, 30));
            end
          join
        end
      join
      wait_ready("both reset");
      drain("both reset");
    end
    finish_test("both reset", fails_before);
  endtask

  // One unit reset twice in a row. The peer's receive link is held through
  // both resets in some rounds, so it handles the HELLOs of both lives and
  // answers the first with a generation that the unit must ignore. In the
  // other rounds the first HELLO can be answered, and REQs of the first life
  // reach the peer before the second reset.
  task automatic test_reset_twice(input int unsigned rounds);
    int unsigned fails_before = checks_failed;
    for (int r = 0; r < rounds; r++) begin
      automatic int unsigned victim = $urandom_range(0, 1);
      automatic int unsigned other = 1 - victim;
      automatic bit hold = $urandom_range(0, 1);
      fork
        traffic(24, 3);
        begin
          repeat ($urandom_range(10, 300)) @(posedge clk);
          hold_rx[other] = hold;
          reset_unit(victim, $urandom_range(1, 40));
          repeat (hold ? $urandom_range(1, 200) : $urandom_range(20, 400)) @(posedge clk);
          reset_unit(victim, $urandom_range(1, 40));
          repeat ($urandom_range(0, 100)) @(posedge clk);
          hold_rx[other] = 1'b0;
        end
      join
      wait_ready("reset twice");
      drain("reset twice");
    end
    finish_test("reset twice", fails_before);
  endtask

  // The peer resets while both trackers toward it wait for slow harts, so it
  // loses both REQs. The unit takes no REQ until both requests have timed out
  // with their copies still waiting to be sent again, which must free both
  // trackers, or no later request could be sent.
  task automatic test_reset_cancel(input int unsigned rounds);
    int unsigned fails_before = checks_failed;
    for (int r = 0; r < rounds; r++) begin
      automatic int unsigned victim = $urandom_range(0, 1);
      automatic int unsigned other = 1 - victim;
      automatic int unsigned hellos_before = hellos[other];
      automatic int unsigned timed_before = timed_out[other];
      automatic int unsigned start = cycle;
      automatic int unsigned done_before;
      automatic int unsigned issued_before;
      automatic int first;
      automatic int second;
      ack_min   = 1_000;
      ack_delay = 1_200;
      first = free_slot(other);
      void'(ring(other, 1'b0));
      second = free_slot(other);
      void'(ring(other, 1'b0));
      while (!(slot_table[other][first].sends != 0 && slot_table[other][second].sends != 0 &&
               taken[other].size() == 0) && cycle - start < SETTLE) begin
        @(posedge clk);
      end
      repeat (40) @(posedge clk);
      hide_pend[other] = 1'b1;
      reset_unit(victim, $urandom_range(1, 20));
      start = cycle;
      while (hellos[other] == hellos_before && cycle - start < SETTLE) @(posedge clk);
      check(hellos[other] > hellos_before, $sformatf("reset cancel: unit %0d saw no HELLO", other));
      repeat ($urandom_range(1, 30)) @(posedge clk);
      timeout_cycles = 1;
      repeat (40) @(posedge clk);
      timeout_cycles   = 0;
      ack_min          = 1;
      ack_delay        = 8;
      hide_pend[other] = 1'b0;
      check(timed_out[other] - timed_before == 2, $sformatf(
            "reset cancel: %0d requests of unit %0d timed out, 2 expected", timed_out[other] - timed_before,
            other));
      wait_ready("reset cancel");
      done_before   = resolved[0] + resolved[1];
      issued_before = issued[0] + issued[1];
      traffic(20, 3);
      drain("reset cancel");
      check(resolved[0] + resolved[1] - done_before == issued[0] + issued[1] - issued_before,
            "reset cancel: every later request answered");
    end
    finish_test("reset cancel", fails_before);
  endtask

  // Both requests toward the peer time out while its harts are slow, so both
  // trackers wait for ACKs that the peer's reset then loses. The peer's HELLO
  // must free both, or no later request could be sent.
  task automatic test_reset_stale(input int unsigned rounds);
    int unsigned fails_before = checks_failed;
    for (int r = 0; r < rounds; r++) begin
      automatic int unsigned victim = $urandom_range(0, 1);
      automatic int unsigned other = 1 - victim;
      automatic int unsigned hellos_before = hellos[other];
      automatic int unsigned timed_before = timed_out[other];
      automatic int unsigned start = cycle;
      automatic int unsigned done_before;
      automatic int unsigned issued_before;
      automatic int first;
      automatic int second;
      ack_min   = 1_000;
      ack_delay = 1_200;
      first = free_slot(other);
      void'(ring(other, 1'b0));
      second = free_slot(other);
      void'(ring(other, 1'b0));
      while (!(slot_table[other][first].sends != 0 && slot_table[other][second].sends != 0 &&
               taken[other].size() == 0) && cycle - start < SETTLE) begin
        @(posedge clk);
      end
      repeat (40) @(posedge clk);
      timeout_cycles = 1;
      start = cycle;
      while (timed_out[other] - timed_before < 2 && cycle - start < SETTLE) @(posedge clk);
      timeout_cycles = 0;
      check(timed_out[other] - timed_before == 2, $sformatf(
            "reset stale: %0d requests of unit %0d timed out, 2 expected",
            timed_out[other] - timed_before, other));
      repeat ($urandom_range(1, 30)) @(posedge clk);
      reset_unit(victim, $urandom_range(1, 20));
      ack_min   = 1;
      ack_delay = 8;
      start = cycle;
      while (hellos[other] == hellos_before && cycle - start < SETTLE) @(posedge clk);
      check(hellos[other] > hellos_before, $sformatf("reset stale: unit %0d saw no HELLO", other));
      wait_ready("reset stale");
      done_before   = resolved[0] + resolved[1];
      issued_before = issued[0] + issued[1];
      traffic(20, 3);
      drain("reset stale");
      check(resolved[0] + resolved[1] - done_before == issued[0] + issued[1] - issued_before,
            "reset stale: every later request answered");
    end
    finish_test("reset stale", fails_before);
  endtask

  // A REQ cut short by the head of the next message is dropped, and the
  // message that cut it is taken, whichever context the two name
  task automatic test_cut_short(input int unsigned count);
    int unsigned fails_before = checks_failed;
    int unsigned done_before = resolved[0] + resolved[1];
    int unsigned issued_before = issued[0] + issued[1];
    fork
      traffic(40, 4);
      for (int i = 0; i < count; i++) begin
        automatic int unsigned u = $urandom_range(0, 1);
        automatic int unsigned actions = $urandom_range(1, MAX_ACTIONS);
        junk_flit(u, XC_VC_REQ, junk_req(u, peer_of(u), cluster_of(u), actions), 1'b1, 1'b0);
        for (int k = 0; k < $urandom_range(0, 2 * actions - 1); k++) begin
          junk_flit(u, XC_VC_REQ, 64'($urandom), 1'b0, 1'b0);
        end
        repeat ($urandom_range(2, 30)) @(posedge clk);
      end
    join
    drain("cut short");
    check(resolved[0] + resolved[1] - done_before == issued[0] + issued[1] - issued_before,
          "cut short: every request answered");
    finish_test("cut short", fails_before);
  endtask

  // Both units reset in one cycle with slow harts, REQs of 8 actions and a
  // REQ channel slower than the ACK channel. Each unit sends its REQs on the
  // first HELLO_ACK and again on the other's second HELLO, so each copy waits
  // at the head of the other's REQ channel, and the ACKs that free the
  // contexts must pass between the flits of the stalled copies.
  task automatic test_reset_copies(input int unsigned rounds);
    int unsigned fails_before = checks_failed;
    int unsigned waits_before = waits[0] + waits[1];
    action_count = MAX_ACTIONS;
    ack_min      = 150;
    ack_delay    = 300;
    req_delay    = 30;
    for (int r = 0; r < rounds; r++) begin
      automatic int unsigned length = $urandom_range(1, 20);
      repeat ($urandom_range(10, 100)) @(posedge clk);
      fork
        reset_unit(0, length);
        reset_unit(1, length);
      join
      for (int i = 0; i < 2; i++) begin
        void'(ring(0, 1'b0));
        void'(ring(1, 1'b0));
      end
      wait_ready("reset copies");
      drain("reset copies");
    end
    action_count = 0;
    ack_min      = 1;
    ack_delay    = 8;
    req_delay    = 0;
    check(waits[0] + waits[1] > waits_before, "reset copies: no REQ waited for its context");
    finish_test("reset copies", fails_before);
  endtask

  initial begin
    trace          = $test$plusargs("trace");
    rst_n          = '0;
    cold_rst_n     = '0;
    rx_valid       = '0;
    rx_flit        = '0;
    rx_vc          = '0;
    rx_head        = '0;
    rx_tail        = '0;
    take_ready     = '0;
    act_grant      = '0;
    act_data       = '0;
    res_ready      = '0;
    err_ready      = '0;
    cancel_valid   = '0;
    cancel_slot    = '0;
    rmt_ready      = '0;
    rd_valid       = '0;
    rd_ctx         = '0;
    rd_index       = '0;
    ack_valid      = '0;
    ack_ctx        = '0;
    ack_word       = '0;
    for (int u = 0; u < UNITS; u++) credit_next[u] = '0;
    stall_ready    = 1'b0;
    cancel_at_hello = 1'b0;
    fabric_delay   = 3;
    req_delay      = 0;
    ack_delay      = 8;
    ack_min        = 1;
    action_count   = 0;
    timeout_cycles = 0;
    dup_percent    = 0;
    passed         = 0;
    failed         = 0;
    checks_failed  = 0;
    for (int u = 0; u < UNITS; u++) begin
      seq_next[u]       = '0;
      issued[u]         = 0;
      resolved[u]       = 0;
      timed_out[u]      = 0;
      hellos[u]         = 0;
      lates[u]          = 0;
      errs[u]           = 0;
      dispatched[u]     = 0;
      seconds[u]        = 0;
      waits[u]          = 0;
      dups[u]           = 0;
      dups_taken[u]     = 0;
      hello_sent[u]     = 0;
      hello_acks[u]     = 0;
      reqs_sent[u]      = 0;
      acks_sent[u]      = 0;
      cancel_pick[u]    = 0;
      take_q_slot[u]    = '0;
      take_q_cluster[u] = '0;
      ready_for[u]      = 1'b0;
      hello_in[u]       = 0;
      hello_gens[u]     = '0;
      stale_acks[u]     = 0;
      answers[u]        = 0;
      hold_rx[u]        = 1'b0;
      hide_pend[u]      = 1'b0;
      generation[u]     = '0;
      tx_asm[u].open    = 1'b0;
      rx_asm[u].open    = 1'b0;
      for (int vc = 0; vc < 2; vc++) begin
        mid[u][vc]        = 1'b0;
        in_use[u][vc]     = 0;
        rx_credits[u][vc] = LINK_DEPTH;
        dropping[u][vc]   = 1'b0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        slot_table[u][s].live = 1'b0;
        slot_table[u][s].pend = 1'b0;
        slot_table[u][s].seq  = '0;
        slot_table[u][s].count = 1;
        slot_table[u][s].harts = '0;
        slot_table[u][s].origin = '0;
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        ctx_table[u][c].state   = C_FREE;
        ctx_table[u][c].dropped = 1'b0;
      end
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    for (int u = 0; u < UNITS; u++) generation[u] = 4'd1;
    rst_n      = '1;
    cold_rst_n = '1;
    wait_ready("power-on");

    // A HELLO that finds its receiver waiting is sent again, and makes the
    // receiver send its waiting REQs again, so the exchange ends first
    repeat (200) @(posedge clk);

    test_stream();
    test_burst();
    test_silent();
    test_late();
    test_double();
    test_junk();
    test_reset(8);
    test_both_reset(4);
    test_reset_twice(6);
    test_reset_cancel(3);
    test_reset_copies(4);
    test_reset_stale(3);
    test_cut_short(40);
    test_flood(4);
    test_hello_timeout(8);

    $display("requests %0d/%0d, answered %0d/%0d, timed out %0d/%0d, dispatched %0d/%0d",
             issued[0], issued[1], resolved[0], resolved[1], timed_out[0], timed_out[1],
             dispatched[0], dispatched[1]);
    $display("REQs %0d/%0d, ACKs %0d/%0d, HELLOs %0d/%0d, late %0d/%0d, copies taken again %0d/%0d",
             reqs_sent[0], reqs_sent[1], acks_sent[0], acks_sent[1], hellos[0], hellos[1],
             lates[0], lates[1], seconds[0], seconds[1]);
    $display("REQs that waited for their context %0d/%0d", waits[0], waits[1]);
    $display("HELLOs sent %0d/%0d, HELLO_ACKs of the current generation %0d/%0d, of another %0d/%0d",
             hello_sent[0], hello_sent[1], hello_acks[0], hello_acks[1], stale_acks[0],
             stale_acks[1]);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $error("watchdog: %0d cycles", MAX_CYCLES);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
