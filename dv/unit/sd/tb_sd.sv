// =============================================================================
// tb_sd.sv : unit testbench of the shootdown initiator and distributor
// =============================================================================

module tb_sd
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter int unsigned NUM_HARTS = 16
);

  // verilog_format: off
  localparam logic [2:0]  CLUSTER    = 3'd2;
  localparam int unsigned RD_LATENCY = 12;
  localparam int unsigned WR_LATENCY = 10;
  localparam int unsigned MAX_CYCLES = 200_000;
  localparam int unsigned WAIT_LIMIT = 5_000;

  // Command page words
  localparam int unsigned WORD_PAYLOAD_LO = 0;
  localparam int unsigned WORD_PAYLOAD_HI = 1;
  localparam int unsigned WORD_TARGET0    = 2;
  localparam int unsigned WORD_DOORBELL   = 6;
  localparam int unsigned WORD_STATUS     = 7;
  localparam int unsigned WORD_WERR       = 8;
  // verilog_format: on

  typedef logic [PA_W-1:0] addr_t;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                                                 cmd_valid;
  pt_cmd_req_t                                          cmd;
  logic                                                 cmd_ready;
  logic          [              31:0]                   cmd_rdata;
  logic                                                 cmd_err;
  logic                                                 pl_valid;
  logic                                                 pl_ready;
  pt_pl_req_t                                           pl_req;
  logic                                                 pl_rsp_valid;
  logic                                                 pl_rsp_ready;
  pt_pl_rsp_t                                           pl_rsp;
  logic                                                 rq_valid;
  logic                                                 rq_ready;
  pt_sd_req_t                                           rq;
  logic                                                 act_rd_valid;
  logic          [        SLOT_W-1:0]                   act_rd_slot;
  logic          [      ACT_IX_W-1:0]                   act_rd_index;
  pt_action_t                                           act_rd;
  logic                                                 done_valid;
  logic          [        SLOT_W-1:0]                   done_slot;
  logic                                                 done_wr_err;
  logic                                                 disp_valid;
  pt_sd_disp_t                                          disp;
  logic          [     NUM_HARTS-1:0]                   disp_targets;
  logic          [     NUM_HARTS-1:0]                   agent_credit;
  logic                                                 walker_credit;
  logic          [        DSEQ_W-1:0]                   last_dseq;
  logic          [        DSEQ_W-1:0]                   walker_done_dseq;
  logic          [     NUM_HARTS-1:0]                   ack_valid;
  pt_sd_ack_t    [     NUM_HARTS-1:0]                   ack;
  logic          [     NUM_HARTS-1:0]                   offline;
  logic          [              31:0]                   timeout;
  logic                                                 wr_valid;
  logic                                                 wr_ready;
  pt_sd_wr_t                                            wr_req;
  logic                                                 wr_rsp_valid;
  pt_sd_wr_rsp_t                                        wr_rsp;
  logic          [               1:0]                   err_valid;
  logic          [               1:0]                   err_ready;
  pt_err_t       [               1:0]                   err;
  logic                                                 rmt_valid;
  pt_sd_req_t                                           rmt_req;
  pt_action_t    [   MAX_ACTIONS-1:0]                   rmt_actions;
  logic                                                 rmt_ack_valid;
  logic                                                 rmt_ack_ready;
  logic          [        SLOT_W-1:0]                   rmt_ack_ctx;
  logic          [2*HARTS_PER_CL-1:0]                   rmt_ack_word;
  logic                                                 rmt_ready;
  logic                                                 rmt_res_valid;
  logic                                                 rmt_res_ready;
  logic [SLOT_W-1:0]                                    rmt_res_slot;
  logic [SEQ_W-1:0]                                     rmt_res_seq;
  logic [2:0]                                           rmt_res_cluster;
  logic [2*HARTS_PER_CL-1:0]                            rmt_res_word;
  logic          [         SLOTS-1:0][MAX_CLUSTERS-1:0] rmt_pend;
  logic                                                 rmt_rd_valid;
  logic                                                 rmt_rd_ready;
  logic          [        SLOT_W-1:0]                   rmt_rd_ctx;
  logic          [      ACT_IX_W-1:0]                   rmt_rd_index;
  pt_action_t                                           rmt_rd;
  logic                                                 rmt_take_ready;
  logic          [         SEQ_W-1:0]                   rmt_take_seq;
  logic          [               3:0]                   rmt_take_origin;
  logic          [        ACT_IX_W:0]                   rmt_take_count;
  logic          [  HARTS_PER_CL-1:0]                   rmt_take_harts;
  logic                                                 rmt_cancel_valid;
  logic          [        SLOT_W-1:0]                   rmt_cancel_slot;
  logic                                                 rmt_act_rd_grant;
  logic                                                 rmt_take_valid;
  logic          [        SLOT_W-1:0]                   rmt_take_slot;
  logic          [               2:0]                   rmt_take_cluster;
  logic                                                 rmt_hold_valid;
  logic          [        SLOT_W-1:0]                   rmt_hold_slot;
  logic                                                 rmt_act_rd_valid;
  logic          [        SLOT_W-1:0]                   rmt_act_rd_slot;
  logic          [      ACT_IX_W-1:0]                   rmt_act_rd_index;
  logic          [  MAX_CLUSTERS-1:0]                   link_up;
  logic                                                 req_valid;
  logic                                                 req_ready;
  logic          [     XC_FLIT_W-1:0]                   req_flit;
  logic                                                 req_head;
  logic                                                 req_tail;
  logic                                                 xc_tx_valid;
  logic          [     XC_FLIT_W-1:0]                   xc_tx_flit;
  logic                                                 xc_tx_vc;
  logic                                                 xc_tx_head;
  logic                                                 xc_tx_tail;
  logic          [               1:0]                   xc_tx_credit;

  pt_sd_init #(
      .NUM_HARTS(NUM_HARTS)
  ) u_init (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cluster_id_i  (CLUSTER),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .cmd_ready_o   (cmd_ready),
      .cmd_rdata_o   (cmd_rdata),
      .cmd_err_o     (cmd_err),
      .pl_valid_o    (pl_valid),
      .pl_ready_i    (pl_ready),
      .pl_o          (pl_req),
      .pl_rsp_valid_i(pl_rsp_valid),
      .pl_rsp_ready_o(pl_rsp_ready),
      .pl_rsp_i      (pl_rsp),
      .rq_valid_o    (rq_valid),
      .rq_ready_i    (rq_ready),
      .rq_o          (rq),
      .act_rd_valid_i(act_rd_valid),
      .act_rd_slot_i (act_rd_slot),
      .act_rd_index_i(act_rd_index),
      .act_rd_o      (act_rd),
      .done_valid_i  (done_valid),
      .done_slot_i   (done_slot),
      .done_wr_err_i (done_wr_err),
      .hold_valid_i  (rmt_hold_valid),
      .hold_slot_i   (rmt_hold_slot),
      .err_valid_o   (err_valid[0]),
      .err_ready_i   (err_ready[0]),
      .err_o         (err[0])
  );

  pt_sd_dist #(
      .NUM_HARTS(NUM_HARTS)
  ) u_dist (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cluster_id_i      (CLUSTER),
      .rq_valid_i        (rq_valid),
      .rq_ready_o        (rq_ready),
      .rq_i              (rq),
      .act_rd_valid_o    (act_rd_valid),
      .act_rd_slot_o     (act_rd_slot),
      .act_rd_index_o    (act_rd_index),
      .act_rd_i          (act_rd),
      .done_valid_o      (done_valid),
      .done_slot_o       (done_slot),
      .done_wr_err_o     (done_wr_err),
      .rmt_valid_i       (rmt_valid),
      .rmt_ready_o       (rmt_ready),
      .rmt_i             (rmt_req),
      .rmt_rd_valid_o    (rmt_rd_valid),
      .rmt_rd_ready_i    (rmt_rd_ready),
      .rmt_rd_ctx_o      (rmt_rd_ctx),
      .rmt_rd_index_o    (rmt_rd_index),
      .rmt_rd_i          (rmt_rd),
      .rmt_ack_valid_o   (rmt_ack_valid),
      .rmt_ack_ready_i   (rmt_ack_ready),
      .rmt_ack_ctx_o     (rmt_ack_ctx),
      .rmt_ack_word_o    (rmt_ack_word),
      .rmt_pend_o        (rmt_pend),
      .rmt_take_valid_i  (rmt_take_valid),
      .rmt_take_ready_o  (rmt_take_ready),
      .rmt_take_slot_i   (rmt_take_slot),
      .rmt_take_cluster_i(rmt_take_cluster),
      .rmt_take_seq_o    (rmt_take_seq),
      .rmt_take_origin_o (rmt_take_origin),
      .rmt_take_count_o  (rmt_take_count),
      .rmt_take_harts_o  (rmt_take_harts),
      .rmt_cancel_valid_o(rmt_cancel_valid),
      .rmt_cancel_slot_o (rmt_cancel_slot),
      .rmt_act_rd_valid_i(rmt_act_rd_valid),
      .rmt_act_rd_grant_o(rmt_act_rd_grant),
      .rmt_act_rd_slot_i (rmt_act_rd_slot),
      .rmt_act_rd_index_i(rmt_act_rd_index),
      .rmt_res_valid_i   (rmt_res_valid),
      .rmt_res_ready_o   (rmt_res_ready),
      .rmt_res_slot_i    (rmt_res_slot),
      .rmt_res_seq_i     (rmt_res_seq),
      .rmt_res_cluster_i (rmt_res_cluster),
      .rmt_res_word_i    (rmt_res_word),
      .rmt_hello_valid_i (1'b0),
      .rmt_hello_cluster_i('0),
      .disp_valid_o      (disp_valid),
      .disp_o            (disp),
      .disp_targets_o    (disp_targets),
      .agent_credit_i    (agent_credit),
      .walker_credit_i   (walker_credit),
      .last_dseq_o       (last_dseq),
      .walker_done_dseq_i(walker_done_dseq),
      .ack_valid_i       (ack_valid),
      .ack_i             (ack),
      .offline_i         (offline),
      .timeout_i         (timeout),
      .wr_valid_o        (wr_valid),
      .wr_ready_i        (wr_ready),
      .wr_o              (wr_req),
      .wr_rsp_valid_i    (wr_rsp_valid),
      .wr_rsp_i          (wr_rsp),
      .err_valid_o       (err_valid[1]),
      .err_ready_i       (err_ready[1]),
      .err_o             (err[1])
  );

  // REQ sender and transmit link of the link unit. Only the clusters in
  // link_up take REQs, each with a free tracker, so the other tests, which
  // leave it clear, see no take.
  pt_xc_send u_send (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cluster_id_i     (CLUSTER),
      .gen_valid_i      (1'b1),
      .gen_i            (XC_GEN_W'(1)),
      .up_i             (link_up),
      .free_i           ('1),
      .resend_i         ('0),
      .tracker_slot_i   ('0),
      .again_valid_i    (1'b0),
      .again_cluster_i  ('0),
      .alloc_valid_o    (),
      .alloc_cluster_o  (),
      .alloc_slot_o     (),
      .alloc_tracker_i  (1'b0),
      .alloc_seq_valid_o(),
      .alloc_seq_o      (),
      .answer_wait_i    (1'b0),
      .pend_i           (rmt_pend),
      .take_valid_o     (rmt_take_valid),
      .take_ready_i     (rmt_take_ready),
      .take_slot_o      (rmt_take_slot),
      .take_cluster_o   (rmt_take_cluster),
      .seq_i            (rmt_take_seq),
      .origin_i         (rmt_take_origin),
      .count_i          (rmt_take_count),
      .harts_i          (rmt_take_harts),
      .hold_valid_o     (rmt_hold_valid),
      .hold_slot_o      (rmt_hold_slot),
      .act_rd_valid_o   (rmt_act_rd_valid),
      .act_rd_grant_i   (rmt_act_rd_grant),
      .act_rd_slot_o    (rmt_act_rd_slot),
      .act_rd_index_o   (rmt_act_rd_index),
      .act_rd_i         (act_rd),
      .flit_valid_o     (req_valid),
      .flit_ready_i     (req_ready),
      .flit_o           (req_flit),
      .flit_head_o      (req_head),
      .flit_tail_o      (req_tail)
  );

  pt_xc_tx u_tx (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .xc_tx_valid_o (xc_tx_valid),
      .xc_tx_flit_o  (xc_tx_flit),
      .xc_tx_vc_o    (xc_tx_vc),
      .xc_tx_head_o  (xc_tx_head),
      .xc_tx_tail_o  (xc_tx_tail),
      .xc_tx_credit_i(xc_tx_credit),
      .ack_valid_i   (1'b0),
      .ack_ready_o   (),
      .ack_flit_i    ('0),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_flit_i    (req_flit),
      .req_head_i    (req_head),
      .req_tail_i    (req_tail)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int unsigned passed;
  int unsigned failed;
  int unsigned checks_failed;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      checks_failed++;
      $error("check failed at cycle %0d: %s", cycle, what);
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
  // Memory: payload reads, status and completion writes
  // ===========================================================================
  logic        [127:0] mem            [addr_t];
  bit                  read_err       [addr_t];
  bit                  write_err      [addr_t];
  int unsigned         record_issue   [addr_t];
  int unsigned         last_beat_cycle[logic    [SLOT_W-1:0]];
  bit                  random_ready;

  typedef struct {
    addr_t             addr;
    int unsigned       beats;
    logic [SLOT_W-1:0] tag;
    int unsigned       due;
    int unsigned       beat;
  } read_t;

  typedef struct {
    logic [SD_WR_TAG_W-1:0] tag;
    logic                   err;
    int unsigned            due;
  } write_rsp_t;

  read_t      reads      [$];
  int         serve;
  bit         serve_held;
  write_rsp_t write_rsps [$];

  function automatic logic [127:0] mem_read(input addr_t addr);
    return mem.exists(addr) ? mem[addr] : '0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (pl_rsp_valid && pl_rsp_ready) begin
        serve_held = 1'b0;
        if (pl_rsp.last) begin
          last_beat_cycle[pl_rsp.tag] = cycle;
          reads.delete(serve);
        end else begin
          reads[serve].beat++;
        end
      end else begin
        serve_held = pl_rsp_valid;
      end
      if (pl_valid && pl_ready) begin
        reads.push_back('{pl_req.addr, int'(pl_req.beats_m1) + 1, pl_req.tag,
                        cycle + RD_LATENCY + (random_ready ? $urandom_range(60) : 0), 0});
      end
      if (wr_valid && wr_ready) begin
        mem[wr_req.addr] = wr_req.data[127:0];
        if (wr_req.beats_m1) begin
          mem[wr_req.addr+16] = wr_req.data[255:128];
        end
        if (wr_req.addr[7:0] == 8'(SD_COMPL_OFS)) begin
          record_issue[wr_req.addr] = cycle;
        end
        write_rsps.push_back('{wr_req.tag, write_err.exists(wr_req.addr), cycle + WR_LATENCY});
      end
    end
  end

  always @(negedge clk) begin
    pl_ready     = random_ready ? ($urandom_range(3) != 0) : 1'b1;
    wr_ready     = random_ready ? ($urandom_range(3) != 0) : 1'b1;
    pl_rsp_valid = 1'b0;
    pl_rsp       = '0;
    // Beats of the two oldest bursts may interleave, as their IDs differ. A beat
    // that was not taken is offered again.
    if (!serve_held) begin
      serve = -1;
      if (reads.size() != 0 && cycle >= reads[0].due) begin
        serve = 0;
      end
      if (random_ready && reads.size() > 1 && cycle >= reads[1].due && $urandom_range(1) == 1) begin
        serve = 1;
      end
    end
    if (serve >= 0) begin
      pl_rsp_valid = 1'b1;
      pl_rsp.tag   = reads[serve].tag;
      pl_rsp.data  = mem_read(reads[serve].addr + addr_t'(16 * reads[serve].beat));
      pl_rsp.err   = read_err.exists(reads[serve].addr);
      pl_rsp.last  = reads[serve].beat + 1 == reads[serve].beats;
    end
    wr_rsp_valid = 1'b0;
    wr_rsp       = '0;
    if (write_rsps.size() != 0 && cycle >= write_rsps[0].due) begin
      wr_rsp_valid = 1'b1;
      wr_rsp.tag   = write_rsps[0].tag;
      wr_rsp.err   = write_rsps[0].err;
      void'(write_rsps.pop_front());
    end
  end

  // ===========================================================================
  // Agents and walker
  // ===========================================================================
  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic [DSEQ_W-1:0] dseq;
    int unsigned       due;
  } ack_t;

  ack_t                     acks          [NUM_HARTS] [$];
  int unsigned              ack_delay_max;
  int unsigned              walker_extra;
  bit                       stuck         [NUM_HARTS];
  bit                       skip_ack      [NUM_HARTS];
  logic        [DSEQ_W-1:0] walker_queue  [        $];
  int unsigned              walker_due    [        $];

  // Action FIFOs of the agents and the walker's purge queue, behind one
  // register stage as in the top level. A held FIFO pops nothing.
  logic                     stage_valid;
  pt_sd_disp_t              stage_disp;
  logic [NUM_HARTS-1:0]     stage_targets;
  pt_sd_disp_t              agent_fifo    [NUM_HARTS] [$];
  pt_sd_disp_t              walker_fifo   [        $];
  bit                       fifo_held     [NUM_HARTS];
  bit                       walker_held;
  int unsigned              agent_credit_at [NUM_HARTS] [$];
  int unsigned              walker_credit_at [$];
  int unsigned              taken         [NUM_HARTS];
  int unsigned              applied       [NUM_HARTS];
  int unsigned              walker_applied;
  int unsigned              overruns;

  // Expected requests on the bus, in doorbell order
  typedef struct {
    bit                   remote;
    logic [SLOT_W-1:0]    ctx;
    logic [SEQ_W-1:0]     seq;
    logic [NUM_HARTS-1:0] local_targets;
    pt_action_t           actions[$];
  } bus_req_t;

  bus_req_t    expected_bus[$];
  pt_action_t  seen_actions[$];
  logic [DSEQ_W-1:0] bus_dseq;
  logic [NUM_HARTS-1:0] bus_targets;
  logic [NUM_HARTS-1:0] bus_offline;
  logic [NUM_HARTS-1:0] sent_targets[logic [SEQ_W-1:0]];

  logic disp_xfer;
  assign disp_xfer = disp_valid;

  always @(posedge clk) begin
    if (rst_n && disp_xfer) begin
      if (disp.first) begin
        check(disp.dseq == DSEQ_W'(bus_dseq + 1'b1), "dispatch sequence in order");
        bus_dseq    = disp.dseq;
        bus_targets = disp_targets;
        bus_offline = offline;
        seen_actions.delete();
      end
      check(disp.dseq == bus_dseq, "dseq held over the request");
      check(disp_targets == bus_targets, "targets held over the request");
      seen_actions.push_back(disp.action);
      if (disp.last) begin
        int found;
        found = -1;
        foreach (expected_bus[i]) begin
          if (found < 0 && expected_bus[i].remote && expected_bus[i].ctx == disp.slot &&
              expected_bus[i].actions == seen_actions) begin
            found = i;
          end
        end
        foreach (expected_bus[i]) begin
          if (found < 0 && !expected_bus[i].remote) begin
            found = i;
          end
        end
        if (found < 0) begin
          check(1'b0, "bus request without a doorbell");
        end else begin
          check(seen_actions.size() == expected_bus[found].actions.size(),
                "action count on the bus");
          foreach (seen_actions[i]) begin
            if (i < expected_bus[found].actions.size()) begin
              check(seen_actions[i] == expected_bus[found].actions[i], $sformatf(
                    "action %0d of seq %0d", i, expected_bus[found].seq));
            end
          end
          check(disp_targets == (expected_bus[found].local_targets & ~bus_offline),
                "bus targets are the online local targets");
          if (!expected_bus[found].remote) begin
            sent_targets[expected_bus[found].seq] = disp_targets;
          end
          expected_bus.delete(found);
        end
      end
    end
  end

  // Credits as the distributor must count them. An action needs a credit of
  // each target, and the first action of a request needs credits for all of
  // its actions, so that the rest of the request never waits on an agent.
  int unsigned credit_shadow   [NUM_HARTS];
  int unsigned credit_at_first [NUM_HARTS];
  int unsigned request_actions;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int hart = 0; hart < NUM_HARTS; hart++) begin
        credit_shadow[hart] = AGENT_FIFO;
      end
      request_actions = 0;
    end else begin
      if (disp_valid) begin
        if (disp.first) begin
          credit_at_first = credit_shadow;
          request_actions = 0;
        end
        request_actions++;
        for (int hart = 0; hart < NUM_HARTS; hart++) begin
          if (disp_targets[hart]) begin
            check(credit_shadow[hart] != 0, $sformatf("action to agent %0d without a credit", hart));
            if (disp.last) begin
              check(credit_at_first[hart] >= request_actions, $sformatf(
                    "request of %0d actions started with %0d credits of agent %0d",
                    request_actions, credit_at_first[hart], hart));
            end
          end
        end
      end
      for (int hart = 0; hart < NUM_HARTS; hart++) begin
        credit_shadow[hart] = credit_shadow[hart] + int'(agent_credit[hart]) -
                              int'(disp_valid && disp_targets[hart]);
        check(credit_shadow[hart] <= AGENT_FIFO, $sformatf("agent %0d returned a credit twice", hart));
      end
    end
  end

  // Dispatch stage into the FIFOs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      if (stage_valid) begin
        for (int hart = 0; hart < NUM_HARTS; hart++) begin
          if (stage_targets[hart]) begin
            if (agent_fifo[hart].size() >= AGENT_FIFO) begin
              overruns++;
              check(1'b0, $sformatf("action reaches the full FIFO of agent %0d", hart));
            end else begin
              agent_fifo[hart].push_back(stage_disp);
              taken[hart]++;
            end
          end
        end
        if (walker_fifo.size() >= WALK_PURGE_Q) begin
          overruns++;
          check(1'b0, "action reaches the full walker purge queue");
        end else begin
          walker_fifo.push_back(stage_disp);
        end
      end
      stage_valid   <= disp_valid;
      stage_disp    <= disp;
      stage_targets <= disp_targets;
    end
  end

  // Pops and credits. A pop in cycle c returns its agent credit in cycle c+2,
  // from the agent's flop and the top level's register, and the walker's in
  // cycle c+1. A popped last action is acked, or finished by the walker.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int hart = 0; hart < NUM_HARTS; hart++) begin
        if (!fifo_held[hart] && agent_fifo[hart].size() != 0 &&
            (!random_ready || $urandom_range(2) != 0)) begin
          pt_sd_disp_t entry;
          entry = agent_fifo[hart].pop_front();
          applied[hart]++;
          agent_credit_at[hart].push_back(cycle + 2);
          if (entry.last) begin
            int unsigned due;
            due = cycle + 2 + $urandom_range(ack_delay_max);
            if (acks[hart].size() != 0 && acks[hart][$].due >= due) begin
              due = acks[hart][$].due + 1;
            end
            acks[hart].push_back('{entry.slot, entry.dseq, due});
          end
        end
      end
      if (!walker_held && walker_fifo.size() != 0 && (!random_ready || $urandom_range(3) != 0)) begin
        pt_sd_disp_t entry;
        entry = walker_fifo.pop_front();
        walker_applied++;
        walker_credit_at.push_back(cycle + 1);
        if (entry.last) begin
          walker_queue.push_back(entry.dseq);
          walker_due.push_back(cycle + 2 + walker_extra + $urandom_range(ack_delay_max));
        end
      end
    end
  end

  // Cycle marks for the latency report
  int unsigned first_disp_cycle;
  int unsigned last_ack_cycle;

  always @(posedge clk) begin
    if (rst_n && disp_xfer && disp.first) begin
      first_disp_cycle = cycle;
    end
    if (rst_n && ack_valid != '0) begin
      last_ack_cycle = cycle;
    end
  end

  // An answer to a remote-origin request also waits for the walker
  logic [DSEQ_W-1:0] ctx_dseq[logic [SLOT_W-1:0]];

  always @(posedge clk) begin
    if (rst_n) begin
      if (disp_xfer && disp.first && u_dist.head.remote) begin
        ctx_dseq[disp.slot] = disp.dseq;
      end
      if (rmt_ack_valid && rmt_ack_ready && ctx_dseq.exists(rmt_ack_ctx)) begin
        check(pt_dseq_le(ctx_dseq[rmt_ack_ctx], walker_done_dseq),
              "answer after the walker applied the request");
        ctx_dseq.delete(rmt_ack_ctx);
      end
    end
  end

  // A completion record is written only after the walker has applied the
  // request
  logic [DSEQ_W-1:0] slot_dseq[logic [SLOT_W-1:0]];

  always @(posedge clk) begin
    if (rst_n) begin
      if (disp_xfer && disp.first && !u_dist.head.remote) begin
        slot_dseq[disp.slot] = disp.dseq;
      end
      if (wr_valid && wr_ready && wr_req.addr[7:0] == 8'(SD_COMPL_OFS)) begin
        if (slot_dseq.exists(wr_req.tag[SLOT_W-1:0])) begin
          check(pt_dseq_le(slot_dseq[wr_req.tag[SLOT_W-1:0]], walker_done_dseq),
                "completion after the walker applied the request");
          slot_dseq.delete(wr_req.tag[SLOT_W-1:0]);
        end
      end
    end
  end

  // The completion record is 16 bytes, one beat, so nothing past it is written
  always @(posedge clk) begin
    if (rst_n && wr_valid && wr_ready && wr_req.addr[7:0] == 8'(SD_COMPL_OFS)) begin
      check(!wr_req.beats_m1, $sformatf("completion record at %h written as 32 bytes",
                                        wr_req.addr));
    end
  end

  always @(negedge clk) begin
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      agent_credit[hart] = 1'b0;
      if (agent_credit_at[hart].size() != 0 && agent_credit_at[hart][0] <= cycle) begin
        agent_credit[hart] = 1'b1;
        void'(agent_credit_at[hart].pop_front());
      end
      ack_valid[hart]   = 1'b0;
      ack[hart]         = '0;
      if (!stuck[hart] && acks[hart].size() != 0 && cycle >= acks[hart][0].due) begin
        ack_valid[hart]   = 1'b1;
        ack[hart].slot    = acks[hart][0].slot;
        ack[hart].dseq    = acks[hart][0].dseq;
        ack[hart].skipped = skip_ack[hart];
        void'(acks[hart].pop_front());
      end
    end
    walker_credit = 1'b0;
    if (walker_credit_at.size() != 0 && walker_credit_at[0] <= cycle) begin
      walker_credit = 1'b1;
      void'(walker_credit_at.pop_front());
    end
    if (walker_queue.size() != 0 && cycle >= walker_due[0]) begin
      walker_done_dseq = walker_queue.pop_front();
      void'(walker_due.pop_front());
    end
  end

  // ===========================================================================
  // Error log sink
  // ===========================================================================
  pt_err_t err_seen[$];

  always @(negedge clk) begin
    err_ready = random_ready ? 2'($urandom_range(3)) : 2'b11;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int source = 0; source < 2; source++) begin
        if (err_valid[source] && err_ready[source]) begin
          err_seen.push_back(err[source]);
        end
      end
    end
  end

  // Answers to remote-origin requests
  typedef struct {
    logic [SLOT_W-1:0]         ctx;
    logic [2*HARTS_PER_CL-1:0] word;
  } rmt_ack_t;

  rmt_ack_t rmt_acks[$];

  always @(negedge clk) begin
    rmt_ack_ready = random_ready ? ($urandom_range(2) != 0) : 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && rmt_ack_valid && rmt_ack_ready) begin
      rmt_acks.push_back('{rmt_ack_ctx, rmt_ack_word});
    end
  end

  // ===========================================================================
  // Link model: actions of remote-origin requests
  // ===========================================================================
  // Reads are answered the next cycle from the request being offered, and
  // refused at random like a RAM busy with a write.
  always @(posedge clk) begin
    if (rmt_rd_valid && rmt_rd_ready) begin
      rmt_rd <= rmt_actions[rmt_rd_index];
    end
  end

  always @(negedge clk) begin
    rmt_rd_ready = random_ready ? ($urandom_range(3) != 0) : 1'b1;
  end

  // ===========================================================================
  // Link model: ACKs from remote clusters
  // ===========================================================================
  // Every pending remote cluster of a request answers once, all its targeted
  // harts done, xc_delay cycles after the request was handed off.
  typedef struct {
    logic [SLOT_W-1:0]         slot;
    logic [SEQ_W-1:0]          seq;
    logic [2:0]                cluster;
    logic [2*HARTS_PER_CL-1:0] word;
    int unsigned               due;
  } resolve_t;

  bit          xc_on;
  int unsigned xc_delay;
  resolve_t    resolves[$];
  bit          resolve_seen[logic [SLOT_W+SEQ_W+2:0]];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rmt_res_valid && rmt_res_ready) begin
        void'(resolves.pop_front());
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
          if (xc_on && rmt_pend[slot][cluster] &&
              !resolve_seen.exists({SLOT_W'(slot), u_dist.seq_q[slot], 3'(cluster)})) begin
            logic [2*HARTS_PER_CL-1:0] word;
            word = '0;
            for (int hart = 0; hart < HARTS_PER_CL; hart++) begin
              if (u_init.req_targets_q[slot][cluster*HARTS_PER_CL+hart]) begin
                word[2*hart+:2] = ST_DONE;
              end
            end
            resolve_seen[{SLOT_W'(slot), u_dist.seq_q[slot], 3'(cluster)}] = 1'b1;
            resolves.push_back('{SLOT_W'(slot), u_dist.seq_q[slot], 3'(cluster), word,
                                 cycle + xc_delay});
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    rmt_res_valid   = 1'b0;
    rmt_res_slot    = '0;
    rmt_res_seq     = '0;
    rmt_res_cluster = '0;
    rmt_res_word    = '0;
    if (resolves.size() != 0 && cycle >= resolves[0].due) begin
      rmt_res_valid   = 1'b1;
      rmt_res_slot    = resolves[0].slot;
      rmt_res_seq     = resolves[0].seq;
      rmt_res_cluster = resolves[0].cluster;
      rmt_res_word    = resolves[0].word;
    end
  end

  // ===========================================================================
  // Link model: fabric credits and the REQs on the transmit link
  // ===========================================================================
  // Every flit's credit comes back FABRIC_DELAY cycles after it leaves, one a
  // cycle per channel. While credit_hold is set the fabric keeps the REQ
  // channel's credits, as a backed-up fabric may.
  localparam int unsigned FABRIC_DELAY = 3;

  typedef logic [XC_FLIT_W-1:0] flits_t[$];

  int unsigned credit_due[2][$];
  bit          credit_hold;
  flits_t      link_open;
  bit          link_in_msg;
  flits_t      link_reqs[$];

  always @(posedge clk) begin
    if (rst_n && xc_tx_valid) begin
      credit_due[xc_tx_vc].push_back(cycle + FABRIC_DELAY);
      if (xc_tx_vc == XC_VC_REQ) begin
        if (xc_tx_head) begin
          link_open   = {};
          link_in_msg = 1'b1;
        end
        check(link_in_msg, "REQ channel flit inside a message");
        link_open.push_back(xc_tx_flit);
        if (xc_tx_tail) begin
          link_in_msg = 1'b0;
          if (link_open[0][3:0] == XC_MSG_REQ) begin
            link_reqs.push_back(link_open);
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    xc_tx_credit = '0;
    for (int vc = 0; vc < 2; vc++) begin
      if (!(vc == XC_VC_REQ && credit_hold) && credit_due[vc].size() != 0 &&
          credit_due[vc][0] <= cycle) begin
        xc_tx_credit[vc] = 1'b1;
        void'(credit_due[vc].pop_front());
      end
    end
  end

  // Dispatch cycle and slot of each request. A request without local
  // targets is dispatched at hand-off.
  int unsigned      handoff_cycle[logic [SEQ_W-1:0]];
  logic [SLOT_W-1:0] handoff_slot [logic [SEQ_W-1:0]];

  always @(posedge clk) begin
    if (rst_n && rq_valid && rq_ready) begin
      handoff_cycle[rq.seq] = cycle;
      handoff_slot[rq.seq]  = rq.slot;
    end
  end

  function automatic bit err_logged(input pt_err_kind_e kind, input logic [SEQ_W-1:0] seq);
    foreach (err_seen[i]) begin
      if (err_seen[i].kind == kind && err_seen[i].info[15:0] == seq) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned count_kind(input pt_err_kind_e kind);
    int unsigned total;
    total = 0;
    foreach (err_seen[i]) begin
      total += int'(err_seen[i].kind == kind);
    end
    return total;
  endfunction

  // ===========================================================================
  // Command page access
  // ===========================================================================
  // Random fields while the valid is low, which the initiator must ignore
  function automatic pt_cmd_req_t cmd_noise();
    pt_cmd_req_t noise;
    noise.write = 1'($urandom);
    noise.hart  = 4'($urandom);
    noise.word  = 4'($urandom);
    noise.wdata = $urandom;
    noise.strb  = 4'($urandom);
    return noise;
  endfunction

  task automatic cmd_strobed(input bit write, input int unsigned hart, input int unsigned word,
                             input logic [31:0] wdata, input logic [3:0] strb,
                             output logic [31:0] rdata, output logic error);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd.write = write;
    cmd.hart  = 4'(hart);
    cmd.word  = 4'(word);
    cmd.wdata = wdata;
    cmd.strb  = strb;
    do begin
      @(posedge clk);
    end while (!cmd_ready);
    rdata = cmd_rdata;
    error = cmd_err;
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd       = cmd_noise();
  endtask

  task automatic cmd_access(input bit write, input int unsigned hart, input int unsigned word,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic error);
    cmd_strobed(write, hart, word, wdata, write ? 4'hf : 4'h0, rdata, error);
  endtask

  task automatic cmd_write(input int unsigned hart, input int unsigned word,
                           input logic [31:0] wdata, output logic error);
    logic [31:0] rdata;
    cmd_access(1'b1, hart, word, wdata, rdata, error);
  endtask

  task automatic cmd_read(input int unsigned hart, input int unsigned word,
                          output logic [31:0] rdata);
    logic error;
    cmd_access(1'b0, hart, word, '0, rdata, error);
    check(!error, "command read answered without error");
  endtask

  // ===========================================================================
  // Requests
  // ===========================================================================
  logic [SEQ_W-1:0] seq_next;

  function automatic pt_sd_raw_action_t raw_action(input pt_sd_kind_e kind, input logic [63:0] addr,
                                                   input int unsigned pages,
                                                   input logic [15:0] asid);
    pt_sd_raw_action_t raw;
    raw          = '0;
    raw.kind     = kind;
    raw.addr     = addr;
    raw.pages    = 10'(pages);
    raw.asid     = asid;
    raw.use_asid = kind == SD_ADDR;
    return raw;
  endfunction

  function automatic pt_action_t decoded(input pt_sd_raw_action_t raw);
    logic substituted;
    return pt_decode_action(raw, substituted);
  endfunction

  function automatic logic [NUM_HARTS-1:0] local_of(input logic [TARGETS-1:0] targets);
    return targets[CLUSTER*HARTS_PER_CL+:NUM_HARTS];
  endfunction

  // Write the page and ring; returns the command error and the sequence number
  task automatic ring(input int unsigned hart, input addr_t base, input logic [TARGETS-1:0] targets,
                      input int unsigned count, input pt_sd_raw_action_t raws[$],
                      input bit payload_fails, output logic error, output logic [SEQ_W-1:0] seq);
    logic            unused;
    logic     [31:0] status;
    bus_req_t        expect_req;

    hart = hart % NUM_HARTS;
    foreach (raws[i]) begin
      mem[base+addr_t'(16*i)] = raws[i];
    end
    mem.delete(base + addr_t'(SD_COMPL_OFS));
    if (payload_fails) begin
      read_err[base] = 1'b1;
    end

    cmd_write(hart, WORD_PAYLOAD_LO, base[31:0], unused);
    cmd_write(hart, WORD_PAYLOAD_HI, 32'(base[PA_W-1:32]), unused);
    for (int word = 0; word < 4; word++) begin
      cmd_write(hart, WORD_TARGET0 + word, targets[32*word+:32], unused);
    end

    // The expected bus request must be queued before the doorbell can reach the bus
    expect_req.remote        = 1'b0;
    expect_req.ctx           = '0;
    expect_req.seq           = seq_next;
    expect_req.local_targets = local_of(targets);
    expect_req.actions       = {};
    if (payload_fails) begin
      pt_action_t all;
      all       = '0;
      all.kind  = SD_ALL;
      all.every = 1'b1;
      expect_req.actions.push_back(all);
    end else begin
      for (int i = 0; i < count && i < raws.size(); i++) begin
        expect_req.actions.push_back(decoded(raws[i]));
      end
    end
    if (count >= 1 && count <= MAX_ACTIONS && expect_req.local_targets != '0) begin
      expected_bus.push_back(expect_req);
    end

    cmd_write(hart, WORD_DOORBELL, count, error);
    if (error) begin
      if (count >= 1 && count <= MAX_ACTIONS && expect_req.local_targets != '0) begin
        void'(expected_bus.pop_back());
      end
      seq = '0;
    end else begin
      seq      = seq_next;
      seq_next = seq_next == '1 ? SEQ_W'(1) : seq_next + 1'b1;
      cmd_read(hart, WORD_STATUS, status);
      check(status[15:0] == seq, "STATUS holds the sequence number of the doorbell");
    end
  endtask

  task automatic wait_record(input addr_t base, output logic [127:0] record);
    int unsigned waited;
    waited = 0;
    while (!(mem.exists(
        base + addr_t'(SD_COMPL_OFS)
    ) && mem[base+addr_t'(SD_COMPL_OFS)][16]) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < WAIT_LIMIT, $sformatf("completion record at %h written", base));
    record = mem_read(base + addr_t'(SD_COMPL_OFS));
  endtask

  // Status vector and record checks; expected holds 2 bits per target
  task automatic check_completion(input addr_t base, input logic [SEQ_W-1:0] seq,
                                  input logic [2*TARGETS-1:0] expected, input bit substituted,
                                  input bit payload_err);
    logic [127:0] record;
    logic [255:0] vector;
    int unsigned tally[4];

    wait_record(base, record);
    vector = {mem_read(base + 144), mem_read(base + 128)};
    tally  = '{0, 0, 0, 0};
    for (int target = 0; target < TARGETS; target++) begin
      tally[expected[2*target+:2]]++;
    end
    check(vector == expected, $sformatf("status vector of seq %0d: %h", seq, vector));
    check(record[15:0] == seq, "record sequence number");
    check(record[17] == substituted, "record substituted flag");
    check(record[18] == payload_err, "record payload error flag");
    check(record[39:32] == 8'(tally[1]), "record done count");
    check(record[47:40] == 8'(tally[2]), "record skipped count");
    check(record[55:48] == 8'(tally[3]), "record timed-out count");
    check(record[31:19] == '0 && record[127:56] == '0, "record reserved bits zero");
  endtask

  function automatic logic [2*TARGETS-1:0] expand(input logic [TARGETS-1:0] targets,
                                                  input logic [1:0] status);
    logic [2*TARGETS-1:0] vector;
    vector = '0;
    for (int target = 0; target < TARGETS; target++) begin
      if (targets[target]) begin
        vector[2*target+:2] = status;
      end
    end
    return vector;
  endfunction

  function automatic logic [TARGETS-1:0] local_bits(input logic [NUM_HARTS-1:0] harts);
    logic [TARGETS-1:0] targets;
    targets = '0;
    targets[CLUSTER*HARTS_PER_CL+:NUM_HARTS] = harts;
    return targets;
  endfunction

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Wait until every slot is free again
  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (u_init.slot_free_q != '1 && waited < 4 * WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(u_init.slot_free_q == '1, "every slot freed");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  pt_sd_raw_action_t one_page[$];

  task automatic test_single();
    int unsigned               start_errors;
    logic                      error;
    logic        [  SEQ_W-1:0] seq;
    addr_t                     base;
    logic        [TARGETS-1:0] targets;
    int unsigned               latency;

    start_errors = checks_failed;
    base         = 56'h12_3456_7800;
    targets      = local_bits('1);
    one_page     = {raw_action(SD_ADDR, 64'h0000_7fff_1234_5000, 1, 16'h0042)};
    ring(3, base, targets, 1, one_page, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    check(seq == 1, "first doorbell after reset gets sequence number 1");
    check_completion(base, seq, expand(targets, ST_DONE), 1'b0, 1'b0);
    latency = record_issue[base+addr_t'(SD_COMPL_OFS)] - last_beat_cycle[0];
    $display("single-page request: completion write issued %0d cycles after the last payload beat",
             latency);
    $display("  last beat to first action on the bus %0d, last ack to completion write %0d",
             first_disp_cycle - last_beat_cycle[0],
             record_issue[base+addr_t'(SD_COMPL_OFS)] - last_ack_cycle);
    check(latency <= 40, "completion write within 40 cycles of the last payload beat");
    drain();
    finish_test("single", start_errors);
  endtask

  task automatic test_rejects();
    int unsigned             start_errors;
    logic                    error;
    logic        [SEQ_W-1:0] seq;
    logic        [     31:0] status;
    logic        [     31:0] word;

    start_errors = checks_failed;
    one_page = {raw_action(SD_ASID, '0, 0, 16'h7)};
    ring(5, 56'h20_0000, local_bits(NUM_HARTS'(1)), 0, one_page, 1'b0, error, seq);
    check(error, "count 0 refused");
    cmd_read(5 % NUM_HARTS, WORD_STATUS, status);
    check(status[18:16] == 3'd2, "reject reason 2 for count 0");
    ring(5, 56'h20_0000, local_bits(NUM_HARTS'(1)), 9, one_page, 1'b0, error, seq);
    check(error, "count 9 refused");
    cmd_read(5 % NUM_HARTS, WORD_STATUS, status);
    check(status[18:16] == 3'd2, "reject reason 2 for count 9");

    // Unknown word, read-back of the page and ignored low base bits
    cmd_access(1'b0, 0, 9, '0, word, error);
    check(error, "word 9 answers an error");
    cmd_write(0, WORD_PAYLOAD_LO, 32'hdead_beef, error);
    cmd_read(0, WORD_PAYLOAD_LO, word);
    check(word == 32'hdead_be00, "PAYLOAD_LO bits 7:0 read zero");
    cmd_write(0, WORD_TARGET0 + 1, 32'h8000_0001, error);
    cmd_read(0, WORD_TARGET0 + 1, word);
    check(word == 32'h8000_0001, "TARGET1 reads back");

    // Harts of the cluster that the build leaves out
    if (NUM_HARTS < HARTS_PER_CL) begin
      logic [TARGETS-1:0] absent;
      absent = '0;
      absent[CLUSTER*HARTS_PER_CL+NUM_HARTS] = 1'b1;
      ring(0, 56'h20_0000, absent, 1, one_page, 1'b0, error, seq);
      check(error, "absent local hart refused");
      cmd_read(0, WORD_STATUS, status);
      check(status[18:16] == 3'd3, "reject reason 3 for an absent local hart");
      cmd_access(1'b0, NUM_HARTS, WORD_STATUS, '0, word, error);
      check(error, "page of an absent hart answers an error");
    end
    finish_test("rejects", start_errors);
  endtask

  task automatic test_offline();
    int unsigned                 start_errors;
    logic                        error;
    logic        [    SEQ_W-1:0] seq;
    addr_t                       base;
    logic        [2*TARGETS-1:0] expected;

    start_errors = checks_failed;
    base         = 56'h30_0000;
    @(negedge clk);
    offline     = NUM_HARTS'(4'b1000);
    skip_ack[0] = 1'b1;
    one_page    = {raw_action(SD_ADDR, 64'h1000, 4, 16'h0)};
    ring(1, base, local_bits(NUM_HARTS'(4'b1101)), 1, one_page, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    expected = expand(local_bits(NUM_HARTS'(4'b0100)), ST_DONE) |
        expand(local_bits(NUM_HARTS'(4'b1001)), ST_SKIPPED);
    check_completion(base, seq, expected, 1'b0, 1'b0);
    @(negedge clk);
    offline     = '0;
    skip_ack[0] = 1'b0;
    drain();
    finish_test("offline", start_errors);
  endtask

  task automatic test_payload_error();
    int unsigned                   start_errors;
    logic                          error;
    logic              [SEQ_W-1:0] seq;
    addr_t                         base;
    pt_sd_raw_action_t             raws         [$];

    start_errors = checks_failed;
    base = 56'h40_0000;
    raws = {
      raw_action(SD_ADDR, 64'h2000, 1, 16'h1),
      raw_action(SD_ASID, '0, 0, 16'h2),
      raw_action(SD_ADDR, 64'h9000, 2, 16'h3)
    };
    ring(2, base, local_bits(16'h000f), 3, raws, 1'b1, error, seq);
    check(!error, "doorbell accepted");
    check_completion(base, seq, expand(local_bits(16'h000f), ST_DONE), 1'b0, 1'b1);
    check(err_logged(ERR_SD_PAYLOAD, seq), "payload error logged");
    read_err.delete(base);
    drain();
    finish_test("payload_error", start_errors);
  endtask

  task automatic test_malformed();
    int unsigned                   start_errors;
    logic                          error;
    logic              [SEQ_W-1:0] seq;
    addr_t                         base;
    pt_sd_raw_action_t             raws         [$];
    pt_sd_raw_action_t             bad;

    start_errors = checks_failed;
    base         = 56'h50_0000;
    bad          = raw_action(SD_ADDR, 64'h3000, 1, 16'h1);
    bad.kind     = 3'd7;
    raws         = {raw_action(SD_ADDR, 64'h2000, 1, 16'h1), bad};
    ring(4, base, local_bits(NUM_HARTS'(4'b1010)), 2, raws, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    check_completion(base, seq, expand(local_bits(NUM_HARTS'(4'b1010)), ST_DONE), 1'b1, 1'b0);
    check(err_logged(ERR_SD_MALFORM, seq), "malformed action logged");
    drain();
    finish_test("malformed", start_errors);
  endtask

  task automatic test_write_error();
    int unsigned             start_errors;
    logic                    error;
    logic        [SEQ_W-1:0] seq;
    addr_t                   base;
    logic        [     31:0] status;
    logic        [     31:0] werr;

    start_errors                          = checks_failed;
    base                                  = 56'h60_0000;
    write_err[base+addr_t'(SD_COMPL_OFS)] = 1'b1;
    one_page                              = {raw_action(SD_ADDR, 64'h4000, 1, 16'h1)};
    ring(2, base, local_bits(NUM_HARTS'(4'b0011)), 1, one_page, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    check_completion(base, seq, expand(local_bits(NUM_HARTS'(4'b0011)), ST_DONE), 1'b0, 1'b0);
    drain();
    cmd_read(2, WORD_STATUS, status);
    check(status[19], "STATUS shows the write error");
    cmd_read(2, WORD_WERR, werr);
    check(werr == {15'h0, 1'b1, seq}, "WERR holds the sequence number");
    cmd_read(2, WORD_WERR, werr);
    check(werr[16] == 1'b0, "reading WERR clears it");
    cmd_read(2, WORD_STATUS, status);
    check(!status[19], "STATUS write error cleared");
    check(err_logged(ERR_SD_WRITE, seq), "write error logged");
    write_err.delete(base + addr_t'(SD_COMPL_OFS));
    finish_test("write_error", start_errors);
  endtask

  task automatic test_timeout_local();
    int unsigned                 start_errors;
    logic                        error;
    logic        [    SEQ_W-1:0] seq;
    addr_t                       base;
    logic        [2*TARGETS-1:0] expected;
    logic        [  TARGETS-1:0] remote;

    start_errors = checks_failed;
    base         = 56'h70_0000;
    @(negedge clk);
    timeout                  = 200;
    stuck[1]                 = 1'b1;
    remote                   = '0;
    remote[0*HARTS_PER_CL+1] = 1'b1;
    one_page                 = {raw_action(SD_ASID, '0, 0, 16'h9)};
    ring(0, base, local_bits(NUM_HARTS'(4'b0111)) | remote, 1, one_page, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    expected = expand(local_bits(NUM_HARTS'(4'b0101)), ST_DONE) |
        expand(local_bits(NUM_HARTS'(4'b0010)), ST_TIMEOUT) | expand(remote, ST_TIMEOUT);
    check_completion(base, seq, expected, 1'b0, 1'b0);
    check(err_logged(ERR_SD_TIMEOUT, seq), "timeout logged");
    foreach (err_seen[i]) begin
      if (err_seen[i].kind == ERR_SD_TIMEOUT && err_seen[i].info[15:0] == seq) begin
        check(err_seen[i].info[31:24] == 8'b0000_0101, "timed-out cluster mask");
        check(err_seen[i].hart == 4'd0, "timeout names the origin hart");
      end
    end

    // The late ack is dropped, also once the slot serves a new request to the
    // same hart
    drain();
    @(negedge clk);
    timeout  = 0;
    one_page = {raw_action(SD_ADDR, 64'h8000, 1, 16'h3)};
    ring(0, base + 256, local_bits(NUM_HARTS'(4'b0010)), 1, one_page, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    idle(40);
    stuck[1] = 1'b0;
    check_completion(base + 256, seq, expand(local_bits(NUM_HARTS'(4'b0010)), ST_DONE), 1'b0, 1'b0);
    drain();
    finish_test("timeout_local", start_errors);
  endtask

  task automatic test_table_full();
    int unsigned               start_errors;
    logic                      error;
    logic        [  SEQ_W-1:0] seqs         [SLOTS];
    logic        [  SEQ_W-1:0] seq;
    logic        [       31:0] status;
    logic        [TARGETS-1:0] remote;

    start_errors = checks_failed;
    @(negedge clk);
    timeout = 3000;
    remote = '0;
    remote[5*HARTS_PER_CL+:4] = 4'hf;
    one_page = {raw_action(SD_ADDR, 64'h5000, 1, 16'h1)};
    for (int slot = 0; slot < SLOTS; slot++) begin
      ring(slot % NUM_HARTS, 56'h100_0000 + addr_t'(slot) * 256, remote, 1, one_page, 1'b0, error,
           seqs[slot]);
      check(!error, "doorbell accepted while the table has room");
    end
    ring(9, 56'h200_0000, remote, 1, one_page, 1'b0, error, seq);
    check(error, "doorbell refused with the table full");
    cmd_read(9 % NUM_HARTS, WORD_STATUS, status);
    check(status[18:16] == 3'd1, "reject reason 1 for a full table");
    check(rmt_pend[0][5], "remote destination pending");
    for (int slot = 0; slot < SLOTS; slot++) begin
      check_completion(56'h100_0000 + addr_t'(slot) * 256, seqs[slot], expand(remote, ST_TIMEOUT),
                       1'b0, 1'b0);
    end
    drain();
    @(negedge clk);
    timeout = 0;
    finish_test("table_full", start_errors);
  endtask

  // Remote-origin request, held valid until taken
  task automatic rmt_send(input int unsigned ctx, input logic [NUM_HARTS-1:0] harts,
                          input pt_action_t actions[$]);
    bus_req_t expect_req;

    expect_req.remote        = 1'b1;
    expect_req.ctx           = SLOT_W'(ctx);
    expect_req.seq           = '0;
    expect_req.local_targets = harts;
    expect_req.actions       = actions;
    if (harts != '0) begin
      expected_bus.push_back(expect_req);
    end

    @(negedge clk);
    rmt_valid       = 1'b1;
    rmt_req         = '0;
    rmt_req.slot    = SLOT_W'(ctx);
    rmt_req.count   = (ACT_IX_W + 1)'(actions.size());
    rmt_req.targets = local_bits(harts);
    rmt_actions     = '0;
    foreach (actions[i]) begin
      rmt_actions[i] = actions[i];
    end
    do begin
      @(posedge clk);
    end while (!rmt_ready);
    @(negedge clk);
    rmt_valid = 1'b0;
  endtask

  task automatic wait_rmt_ack(input int unsigned ctx, output logic [2*HARTS_PER_CL-1:0] word);
    int unsigned waited;
    int          found;
    waited = 0;
    found  = -1;
    while (found < 0 && waited < WAIT_LIMIT) begin
      foreach (rmt_acks[i]) begin
        if (found < 0 && rmt_acks[i].ctx == SLOT_W'(ctx)) begin
          found = i;
        end
      end
      if (found < 0) begin
        @(posedge clk);
        waited++;
      end
    end
    check(found >= 0, $sformatf("answer for context %0d", ctx));
    word = found >= 0 ? rmt_acks[found].word : '0;
    if (found >= 0) begin
      rmt_acks.delete(found);
    end
  endtask

  task automatic test_remote();
    int unsigned                      start_errors;
    pt_action_t                       actions      [$];
    logic        [2*HARTS_PER_CL-1:0] word;
    logic        [2*HARTS_PER_CL-1:0] expected;
    logic                             error;
    logic        [         SEQ_W-1:0] seq;

    start_errors = checks_failed;
    actions = {
      decoded(raw_action(SD_ADDR, 64'h6000, 3, 16'h5)), decoded(raw_action(SD_ASID, '0, 0, 16'h6))
    };

    // Two harts done, one offline
    @(negedge clk);
    offline = NUM_HARTS'(4'b0100);
    rmt_send(3, NUM_HARTS'(4'b0111), actions);
    wait_rmt_ack(3, word);
    expected = '0;
    expected[1:0] = ST_DONE;
    expected[3:2] = ST_DONE;
    expected[5:4] = ST_SKIPPED;
    check(word == expected, $sformatf("answer word %h", word));
    @(negedge clk);
    offline = '0;

    // No local target
    rmt_send(13, '0, actions);
    wait_rmt_ack(13, word);
    check(word == '0, "empty answer without local targets");

    // Local and remote-origin requests at once
    one_page = {raw_action(SD_ADDR, 64'h7000, 1, 16'h2)};
    fork
      ring(1, 56'h90_0000, local_bits(NUM_HARTS'(4'b0011)), 1, one_page, 1'b0, error, seq);
      rmt_send(5, NUM_HARTS'(4'b1001), actions);
    join
    check(!error, "doorbell accepted");
    wait_rmt_ack(5, word);
    expected = '0;
    expected[1:0] = ST_DONE;
    expected[7:6] = ST_DONE;
    check(word == expected, $sformatf("answer word %h", word));
    check_completion(56'h90_0000, seq, expand(local_bits(NUM_HARTS'(4'b0011)), ST_DONE), 1'b0,
                     1'b0);
    drain();
    finish_test("remote", start_errors);
  endtask

  // Walker slower than every agent, local and remote-origin, and byte strobes
  task automatic test_walker_late();
    int unsigned                      start_errors;
    logic                             error;
    logic        [         SEQ_W-1:0] seq;
    logic        [2*HARTS_PER_CL-1:0] word;
    logic        [              31:0] rdata;

    start_errors = checks_failed;
    @(negedge clk);
    walker_extra = 150;
    one_page     = {raw_action(SD_ASID, '0, 0, 16'h11)};
    ring(3, 56'ha0_0000, local_bits(NUM_HARTS'(4'b0110)), 1, one_page, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    check_completion(56'ha0_0000, seq, expand(local_bits(NUM_HARTS'(4'b0110)), ST_DONE), 1'b0,
                     1'b0);

    // Every target offline: only the walker is waited for
    @(negedge clk);
    offline = '1;
    ring(3, 56'ha0_0100, local_bits(NUM_HARTS'(4'b0001)), 1, one_page, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    check_completion(56'ha0_0100, seq, expand(local_bits(NUM_HARTS'(4'b0001)), ST_SKIPPED), 1'b0,
                     1'b0);
    @(negedge clk);
    offline = '0;

    rmt_send(2, NUM_HARTS'(4'b0001), {decoded(raw_action(SD_ALL, '0, 0, 16'h0))});
    wait_rmt_ack(2, word);
    check(word[1:0] == ST_DONE, "remote-origin answer");
    @(negedge clk);
    walker_extra = 0;
    drain();

    // Lanes without a strobe keep their byte
    cmd_strobed(1'b1, 0, WORD_TARGET0, 32'h1122_3344, 4'b0101, rdata, error);
    cmd_write(0, WORD_TARGET0, 32'h0000_0000, error);
    cmd_read(0, WORD_TARGET0, rdata);
    check(rdata == 32'h0, "full write of TARGET0");
    cmd_strobed(1'b1, 0, WORD_TARGET0, 32'haabb_ccdd, 4'b1010, rdata, error);
    cmd_read(0, WORD_TARGET0, rdata);
    check(rdata == 32'haa00_cc00, $sformatf("strobed write of TARGET0 reads %h", rdata));
    finish_test("walker_late", start_errors);
  endtask

  // Sequence numbers wrap to 1, skipping 0. The counter is forced near the end
  // to avoid 65,535 doorbells.
  task automatic test_seq_wrap();
    int unsigned             start_errors;
    logic                    error;
    logic        [SEQ_W-1:0] seq;

    start_errors = checks_failed;
    @(negedge clk);
    force u_init.seq_next_q = 16'hfffe;
    @(negedge clk);
    release u_init.seq_next_q;
    seq_next = 16'hfffe;
    one_page = {raw_action(SD_ALL, '0, 0, 16'h0)};
    for (int request = 0; request < 3; request++) begin
      ring(2, 56'hb0_0000 + addr_t'(request) * 256, local_bits(NUM_HARTS'(1)), 1, one_page, 1'b0,
           error, seq);
      check(!error, "doorbell accepted");
      check(seq == (request == 0 ? 16'hfffe : request == 1 ? 16'hffff : 16'h0001), $sformatf(
            "sequence number %h after the wrap", seq));
      check_completion(56'hb0_0000 + addr_t'(request) * 256, seq, expand(
                       local_bits(NUM_HARTS'(1)), ST_DONE), 1'b0, 1'b0);
    end
    drain();
    finish_test("seq_wrap", start_errors);
  endtask

  // Page registers under strobed writes, reads and idle command fields. Every
  // word is checked against the bench's own copy of the page.
  localparam int unsigned PAGE_WORDS = 6;

  function automatic logic [31:0] page_mask(input int unsigned word);
    unique case (word)
      WORD_PAYLOAD_LO: return 32'hffff_ff00;
      WORD_PAYLOAD_HI: return (32'(1) << (PA_W - 32)) - 1;
      default:         return '1;
    endcase
  endfunction

  task automatic test_page_noise(input int unsigned steps);
    int unsigned              start_errors;
    logic                     error;
    logic        [      31:0] rdata;
    logic        [      31:0] wdata;
    logic        [       3:0] strb;
    logic        [      31:0] page_copy[NUM_HARTS][PAGE_WORDS];
    int unsigned              hart;
    int unsigned              word;

    start_errors = checks_failed;
    for (hart = 0; hart < NUM_HARTS; hart++) begin
      for (word = 0; word < PAGE_WORDS; word++) begin
        wdata = $urandom;
        cmd_write(hart, word, wdata, error);
        check(!error, "page write answered without error");
        page_copy[hart][word] = wdata & page_mask(word);
      end
    end

    repeat (steps) begin
      hart = $urandom_range(NUM_HARTS - 1);
      word = $urandom_range(PAGE_WORDS - 1);
      unique case ($urandom_range(2))
        0: begin
          wdata = $urandom;
          strb  = 4'($urandom);
          cmd_strobed(1'b1, hart, word, wdata, strb, rdata, error);
          check(!error, "strobed page write answered without error");
          for (int lane = 0; lane < 4; lane++) begin
            if (strb[lane]) begin
              page_copy[hart][word][8*lane+:8] = wdata[8*lane+:8];
            end
          end
          page_copy[hart][word] &= page_mask(word);
        end
        1: begin
          cmd_read(hart, word, rdata);
          check(rdata == page_copy[hart][word], $sformatf(
                "hart %0d word %0d reads %h, expected %h", hart, word, rdata,
                page_copy[hart][word]));
        end
        default: begin
          repeat ($urandom_range(8, 1)) begin
            @(negedge clk);
            cmd = cmd_noise();
            @(posedge clk);
            check(!cmd_ready, "no answer without a command");
          end
        end
      endcase
    end

    for (hart = 0; hart < NUM_HARTS; hart++) begin
      for (word = 0; word < PAGE_WORDS; word++) begin
        cmd_read(hart, word, rdata);
        check(rdata == page_copy[hart][word], $sformatf(
              "hart %0d word %0d reads %h at the end, expected %h", hart, word, rdata,
              page_copy[hart][word]));
      end
    end
    finish_test("page_noise", start_errors);
  endtask

  // Random requests while harts go offline and agents stall past the timeout.
  // Each status must agree with what the bus sent: an online target is done or
  // timed out, an offline one skipped, a remote one timed out.
  bit chaos_on;

  task automatic test_chaos(input int unsigned requests);
    int unsigned               start_errors;
    logic                      error;
    logic        [  SEQ_W-1:0] seqs         [$];
    addr_t                     bases        [$];
    logic        [TARGETS-1:0] targets_of   [$];
    logic        [  SEQ_W-1:0] seq;

    start_errors = checks_failed;
    @(negedge clk);
    random_ready  = 1'b1;
    ack_delay_max = 20;
    timeout       = 300;
    chaos_on      = 1'b1;
    fork
      while (chaos_on) begin
        idle($urandom_range(80, 10));
        @(negedge clk);
        offline = NUM_HARTS'($urandom) & NUM_HARTS'($urandom);
        for (int hart = 0; hart < NUM_HARTS; hart++) begin
          stuck[hart] = $urandom_range(7) == 0;
        end
      end
    join_none

    for (int request = 0; request < requests; request++) begin
      pt_sd_raw_action_t               raws    [$];
      int unsigned                     count;
      addr_t                           base;
      logic              [TARGETS-1:0] targets;

      count = $urandom_range(MAX_ACTIONS, 1);
      raws  = {};
      for (int i = 0; i < count; i++) begin
        raws.push_back(raw_action(
                       pt_sd_kind_e'($urandom_range(
                           1
                       )),
                       {
                         $urandom, $urandom
                       },
                       $urandom_range(
                           512, 1
                       ),
                       16'($urandom)
                       ));
      end
      base    = 56'h2000_0000 + addr_t'(request) * 256;
      targets = local_bits(NUM_HARTS'($urandom));
      if ($urandom_range(3) == 0) begin
        targets[HARTS_PER_CL*((CLUSTER+1+$urandom_range(6))%MAX_CLUSTERS)+$urandom_range(15)] =
            1'b1;
      end
      ring($urandom_range(NUM_HARTS - 1), base, targets, count, raws, 1'b0, error, seq);
      if (!error) begin
        seqs.push_back(seq);
        bases.push_back(base);
        targets_of.push_back(targets);
      end
      idle($urandom_range(20));
    end
    chaos_on = 1'b0;
    idle(100);
    @(negedge clk);
    offline = '0;
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      stuck[hart] = 1'b0;
    end

    foreach (seqs[i]) begin
      logic        [        127:0] record;
      logic        [        255:0] vector;
      logic        [NUM_HARTS-1:0] sent;
      logic        [NUM_HARTS-1:0] harts;
      int unsigned                 tally  [4];

      wait_record(bases[i], record);
      vector = {mem_read(bases[i] + 144), mem_read(bases[i] + 128)};
      harts  = local_of(targets_of[i]);
      sent   = sent_targets.exists(seqs[i]) ? sent_targets[seqs[i]] : '0;
      tally  = '{0, 0, 0, 0};
      for (int target = 0; target < TARGETS; target++) begin
        logic [1:0] status;
        status = vector[2*target+:2];
        tally[status]++;
        if (!targets_of[i][target]) begin
          check(status == ST_NONE, $sformatf("seq %0d target %0d not targeted", seqs[i], target));
        end else if (target / HARTS_PER_CL != CLUSTER) begin
          check(status == ST_TIMEOUT, $sformatf("seq %0d remote target %0d", seqs[i], target));
        end else if (sent[target%HARTS_PER_CL]) begin
          check(status == ST_DONE || status == ST_TIMEOUT, $sformatf(
                "seq %0d online target %0d: %0d", seqs[i], target, status));
        end else begin
          check(status == ST_SKIPPED, $sformatf(
                "seq %0d offline target %0d: %0d", seqs[i], target, status));
        end
      end
      check(record[15:0] == seqs[i], "record sequence number");
      check(
          record[39:32] == 8'(tally[1]) && record[47:40] == 8'(tally[2]) &&
            record[55:48] == 8'(tally[3]),
          "record counts agree with the vector");
      check(harts == '0 || sent_targets.exists(seqs[i]), "local request seen on the bus");
    end
    drain();
    @(negedge clk);
    timeout       = 0;
    random_ready  = 1'b0;
    ack_delay_max = 3;
    $display("chaos: %0d requests, %0d timeouts logged", seqs.size(), count_kind(ERR_SD_TIMEOUT));
    finish_test("chaos", start_errors);
  endtask

  // Remote clusters answered by the link before the timer, then after it
  task automatic test_remote_resolve();
    int unsigned          start_errors;
    logic                 error;
    logic [SEQ_W-1:0]     seq;
    logic [TARGETS-1:0]   remote;
    logic [2*TARGETS-1:0] expected;

    start_errors = checks_failed;
    remote = '0;
    remote[0*HARTS_PER_CL+1] = 1'b1;
    remote[0*HARTS_PER_CL+2] = 1'b1;
    remote[5*HARTS_PER_CL+7] = 1'b1;
    one_page = {raw_action(SD_ADDR, 64'ha000, 2, 16'h4)};
    @(negedge clk);
    xc_on    = 1'b1;
    xc_delay = 30;
    ring(1, 56'hc0_0000, local_bits(NUM_HARTS'(4'b0011)) | remote, 1, one_page, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    expected = expand(local_bits(NUM_HARTS'(4'b0011)) | remote, ST_DONE);
    check_completion(56'hc0_0000, seq, expected, 1'b0, 1'b0);
    drain();

    // Answers after the timer are dropped, also once the slot is reused
    @(negedge clk);
    timeout  = 100;
    xc_delay = 400;
    ring(1, 56'hc0_0100, remote, 1, one_page, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    check_completion(56'hc0_0100, seq, expand(remote, ST_TIMEOUT), 1'b0, 1'b0);
    drain();
    @(negedge clk);
    timeout = 0;
    xc_on   = 1'b0;
    ring(1, 56'hc0_0200, local_bits(NUM_HARTS'(4'b0001)) | remote, 1, one_page, 1'b0, error, seq);
    idle(500);
    @(negedge clk);
    timeout = 1;
    check_completion(56'hc0_0200, seq, expand(local_bits(NUM_HARTS'(4'b0001)), ST_DONE) |
                     expand(remote, ST_TIMEOUT), 1'b0, 1'b0);
    drain();
    @(negedge clk);
    timeout = 0;
    check(resolves.size() == 0, "every answer presented");
    finish_test("remote_resolve", start_errors);
  endtask

  task automatic test_no_target();
    int unsigned             start_errors;
    logic                    error;
    logic        [SEQ_W-1:0] seq;

    start_errors = checks_failed;
    one_page = {raw_action(SD_ALL, '0, 0, 16'h0)};
    ring(7, 56'h80_0000, '0, 1, one_page, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    check_completion(56'h80_0000, seq, '0, 1'b0, 1'b0);
    drain();
    finish_test("no_target", start_errors);
  endtask

  // Requests from several harts back to back, random actions and readiness
  task automatic test_stream(input int unsigned requests);
    int unsigned               start_errors;
    logic                      error;
    logic        [  SEQ_W-1:0] seqs         [$];
    addr_t                     bases        [$];
    logic        [TARGETS-1:0] targets_of   [$];
    logic        [  SEQ_W-1:0] seq;

    start_errors = checks_failed;
    @(negedge clk);
    random_ready  = 1'b1;
    ack_delay_max = 12;
    for (int request = 0; request < requests; request++) begin
      pt_sd_raw_action_t               raws    [$];
      int unsigned                     count;
      addr_t                           base;
      logic              [TARGETS-1:0] targets;

      count = $urandom_range(MAX_ACTIONS, 1);
      raws  = {};
      for (int i = 0; i < count; i++) begin
        raws.push_back(raw_action(
                       pt_sd_kind_e'($urandom_range(
                           1
                       )),
                       {$urandom, $urandom} & 64'h7fff_ffff_f000,
                       $urandom_range(
                           64, 1
                       ),
                       16'($urandom)
                       ));
      end
      base    = 56'h1000_0000 + addr_t'(request) * 256;
      targets = local_bits(NUM_HARTS'($urandom));
      ring($urandom_range(NUM_HARTS - 1), base, targets, count, raws, 1'b0, error, seq);
      check(!error, "doorbell accepted");
      seqs.push_back(seq);
      bases.push_back(base);
      targets_of.push_back(targets);
    end
    foreach (seqs[i]) begin
      check_completion(bases[i], seqs[i], expand(targets_of[i], ST_DONE), 1'b0, 1'b0);
    end
    drain();
    @(negedge clk);
    random_ready  = 1'b0;
    ack_delay_max = 3;
    finish_test("stream", start_errors);
  endtask

  // A REQ stopped by the fabric's credits past the timeout. The first request
  // sends its head and three flits on the four credits and stops with actions
  // still to read, and the second waits behind it. Both must complete on time.
  // The first one's slot must stay taken, so that the table fills one slot
  // short, until the link has read its last action, and its REQ must go on
  // unchanged once the credits flow again.
  task automatic test_held_req();
    localparam logic [2:0]  PEER         = 3'd4;
    localparam logic [2:0]  SILENT       = 3'd6;
    localparam int unsigned HART         = 3;
    localparam int unsigned ORIGIN       = 2;
    localparam int unsigned LIMIT        = 200;
    localparam int unsigned TIMEOUT_SPAN = 35;
    localparam int unsigned HOLD         = 1_500;
    int unsigned                    start_errors;
    logic                           error;
    logic              [ SEQ_W-1:0] seq_long;
    logic              [ SEQ_W-1:0] seq_short;
    logic              [ SEQ_W-1:0] seq;
    logic              [ SEQ_W-1:0] fillers      [$];
    logic              [SLOT_W-1:0] slot_long;
    logic              [      31:0] status;
    logic         [TARGETS-1:0]     peer_hart;
    logic         [TARGETS-1:0]     silent_hart;
    addr_t                          bases        [2];
    logic              [ SEQ_W-1:0] seqs         [2];
    pt_sd_raw_action_t              eight        [$];
    pt_sd_raw_action_t              others       [$];
    pt_xc_req_head_t                head;
    int unsigned                    stall_cycle;
    int unsigned                    waited;
    int unsigned                    latency;

    start_errors = checks_failed;
    peer_hart = '0;
    peer_hart[PEER*HARTS_PER_CL+HART] = 1'b1;
    silent_hart = '0;
    silent_hart[SILENT*HARTS_PER_CL+HART] = 1'b1;
    eight = {};
    for (int i = 0; i < MAX_ACTIONS; i++) begin
      eight.push_back(raw_action(SD_ADDR, 64'h0000_5a00_0000 + 64'(i) * 64'h10_0000, i + 1,
                                 16'(16'h30 + i)));
    end
    // Later doorbells bring other actions, which would show in the REQ if
    // one of them took its slot
    others = {};
    for (int i = 0; i < MAX_ACTIONS; i++) begin
      others.push_back(raw_action(SD_ASID, '0, 0, 16'(16'h50 + i)));
    end
    one_page = {raw_action(SD_ADDR, 64'h0000_5b00_0000, 1, 16'h3f)};
    bases    = '{56'hd0_0000, 56'hd0_0100};
    link_reqs.delete();

    // Eight actions to one hart of the peer, then stop the REQ channel
    @(negedge clk);
    timeout       = LIMIT;
    link_up       = '0;
    link_up[PEER] = 1'b1;
    credit_hold   = 1'b1;
    ring(ORIGIN, bases[0], peer_hart, MAX_ACTIONS, eight, 1'b0, error, seq_long);
    check(!error, "doorbell accepted");
    waited = 0;
    while (!(link_in_msg && link_open.size() == XC_RX_DEPTH) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < WAIT_LIMIT, "REQ head and three flits sent on the credits held");
    stall_cycle = cycle;
    slot_long   = handoff_slot[seq_long];

    // One action to the same hart, behind the stopped REQ
    ring(ORIGIN, bases[1], peer_hart, 1, one_page, 1'b0, error, seq_short);
    check(!error, "doorbell accepted");
    seqs = '{seq_long, seq_short};

    idle(20);
    check(rmt_hold_valid && rmt_hold_slot == slot_long, "link holds the slot of the stopped REQ");

    // Both time out on time while the fabric keeps the credits
    foreach (seqs[i]) begin
      check_completion(bases[i], seqs[i], expand(peer_hart, ST_TIMEOUT), 1'b0, 1'b0);
      check(err_logged(ERR_SD_TIMEOUT, seqs[i]), "timeout logged");
      if (record_issue.exists(bases[i] + addr_t'(SD_COMPL_OFS))) begin
        latency = record_issue[bases[i]+addr_t'(SD_COMPL_OFS)] - handoff_cycle[seqs[i]];
        $display("held REQ: seq %0d completion record issued %0d cycles after dispatch", seqs[i],
                 latency);
        check(latency <= LIMIT + TIMEOUT_SPAN, $sformatf(
              "seq %0d completes within SD_TIMEOUT + %0d cycles of dispatch", seqs[i],
              TIMEOUT_SPAN));
      end
    end
    check(link_in_msg && link_open.size() == XC_RX_DEPTH, "REQ still stopped");
    check(!u_init.slot_free_q[slot_long], "slot of the stopped REQ still taken");

    // Without a timer, requests to a cluster that never answered HELLO wait,
    // so the doorbells fill every other slot and the next one is refused
    @(negedge clk);
    timeout = 0;
    for (int n = 0; n < SLOTS; n++) begin
      ring(n % NUM_HARTS, 56'he0_0000 + addr_t'(n) * 256, silent_hart, MAX_ACTIONS, others, 1'b0,
           error, seq);
      if (error) break;
      fillers.push_back(seq);
    end
    check(fillers.size() == SLOTS - 1, $sformatf("%0d doorbells accepted beside the held slot",
                                                 fillers.size()));
    check(error, "doorbell refused while the held slot is taken");
    cmd_read((SLOTS - 1) % NUM_HARTS, WORD_STATUS, status);
    check(status[18:16] == 3'd1, "reject reason 1 with the held slot taken");
    idle(40);
    foreach (fillers[i]) begin
      check(handoff_slot.exists(fillers[i]) && handoff_slot[fillers[i]] != slot_long,
            $sformatf("seq %0d took another slot than the held one", fillers[i]));
    end

    // The fabric gives the credits back after the hold
    while (cycle < stall_cycle + HOLD) begin
      @(posedge clk);
    end
    check(link_in_msg && link_open.size() == XC_RX_DEPTH, "REQ stopped for the whole hold");
    check(!u_init.slot_free_q[slot_long], "slot taken for the whole hold");
    @(negedge clk);
    credit_hold = 1'b0;
    waited = 0;
    while (link_reqs.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(link_reqs.size() == 1, "stopped REQ finished");
    if (link_reqs.size() != 0) begin
      check(link_reqs[0].size() == 1 + 2 * MAX_ACTIONS, "REQ of 17 flits");
      head = link_reqs[0][0];
      check(head.msg == XC_MSG_REQ && head.src == CLUSTER && head.dst == PEER &&
            head.seq == seq_long && head.count == 4'(MAX_ACTIONS) && head.origin == 4'(ORIGIN) &&
            head.harts == HARTS_PER_CL'(1 << HART), "REQ head fields");
      for (int i = 0; i < MAX_ACTIONS && 2 * i + 2 < link_reqs[0].size(); i++) begin
        check({link_reqs[0][2*i+2], link_reqs[0][2*i+1]} == eight[i], $sformatf(
              "action %0d of the REQ unchanged", i));
      end
    end
    check(u_init.slot_free_q[slot_long], "slot freed once the link has read the last action");

    // The freed slot is the only one, so the next doorbell takes it
    ring(1, 56'he0_2000, silent_hart, MAX_ACTIONS, others, 1'b0, error, seq);
    check(!error, "doorbell accepted once the slot is free");
    fillers.push_back(seq);
    idle(40);
    check(handoff_slot.exists(seq) && handoff_slot[seq] == slot_long, "freed slot taken again");

    @(negedge clk);
    timeout = 1;
    foreach (fillers[i]) begin
      check_completion(i + 1 == fillers.size() ? 56'he0_2000 : 56'he0_0000 + addr_t'(i) * 256,
                       fillers[i], expand(silent_hart, ST_TIMEOUT), 1'b0, 1'b0);
    end
    drain();
    @(negedge clk);
    timeout = 0;
    link_up = '0;
    idle(20);
    check(link_reqs.size() == 1 && !link_in_msg, "no other REQ sent");
    finish_test("held_req", start_errors);
  endtask

  // One agent's FIFO is held full while the others are idle. The distributor
  // must stop on that agent's credits without losing an action, and every
  // agent, the held one included, must take every action once.
  task automatic test_held_fifo();
    localparam int unsigned REQUESTS = 3;
    localparam int unsigned HELD     = 5 % NUM_HARTS;
    int unsigned             start_errors;
    logic                    error;
    logic        [SEQ_W-1:0] seqs     [REQUESTS];
    addr_t                   bases    [REQUESTS];
    int unsigned             taken_before [NUM_HARTS];
    int unsigned             walker_before;
    pt_sd_raw_action_t       sweep[$];

    start_errors = checks_failed;
    @(negedge clk);
    fifo_held[HELD] = 1'b1;
    overruns        = 0;
    taken_before    = taken;
    walker_before   = walker_applied;
    sweep.delete();
    for (int i = 0; i < MAX_ACTIONS; i++) begin
      sweep.push_back(raw_action(SD_ASID, '0, 0, 16'(16'h100 + i)));
    end
    for (int r = 0; r < REQUESTS; r++) begin
      bases[r] = addr_t'(56'hb0_0000 + 56'h1000 * r);
      ring(r, bases[r], local_bits('1), MAX_ACTIONS, sweep, 1'b0, error, seqs[r]);
      check(!error, "doorbell accepted");
    end

    idle(300);
    check(agent_fifo[HELD].size() == AGENT_FIFO, "held FIFO is full");
    check(taken[HELD] - taken_before[HELD] == AGENT_FIFO,
          "distributor stops at the held agent's credits");
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      check(taken[hart] - taken_before[hart] == AGENT_FIFO,
            $sformatf("agent %0d took the same actions as the held one", hart));
      if (hart != HELD) begin
        check(agent_fifo[hart].size() == 0, $sformatf("agent %0d is idle", hart));
      end
    end
    check(u_dist.head_valid && !u_dist.disp_ready, "distributor waits for a credit");
    check(u_dist.agent_credit_q[HELD] == '0, "held agent has no credit left");

    @(negedge clk);
    fifo_held[HELD] = 1'b0;
    for (int r = 0; r < REQUESTS; r++) begin
      check_completion(bases[r], seqs[r], expand(local_bits('1), ST_DONE), 1'b0, 1'b0);
    end
    drain();
    idle(8);
    check(overruns == 0, "no action reached a full FIFO");
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      check(taken[hart] - taken_before[hart] == REQUESTS * MAX_ACTIONS,
            $sformatf("agent %0d took every action once", hart));
      check(agent_fifo[hart].size() == 0 && applied[hart] == taken[hart],
            $sformatf("agent %0d applied every action", hart));
      check(u_dist.agent_credit_q[hart] == AGENT_FIFO,
            $sformatf("every credit of agent %0d is back", hart));
    end
    check(walker_applied - walker_before == REQUESTS * MAX_ACTIONS,
          "walker took every action once");
    check(u_dist.walker_credit_q == WALK_PURGE_Q, "every walker credit is back");
    finish_test("held_fifo", start_errors);
  endtask

  // The walker's purge queue is held while requests arrive, so the distributor
  // runs out of walker credits first.
  task automatic test_held_walker();
    int unsigned             start_errors;
    logic                    error;
    logic        [SEQ_W-1:0] seq;
    int unsigned             walker_before;
    pt_sd_raw_action_t       sweep[$];

    start_errors = checks_failed;
    @(negedge clk);
    walker_held   = 1'b1;
    overruns      = 0;
    walker_before = walker_applied;
    sweep.delete();
    for (int i = 0; i < MAX_ACTIONS; i++) begin
      sweep.push_back(raw_action(SD_ASID, '0, 0, 16'(16'h200 + i)));
    end
    ring(2, 56'hc0_0000, local_bits(NUM_HARTS'(3)), MAX_ACTIONS, sweep, 1'b0, error, seq);
    check(!error, "doorbell accepted");
    idle(200);
    check(walker_fifo.size() == WALK_PURGE_Q, "walker purge queue is full");
    check(u_dist.walker_credit_q == '0, "no walker credit left");
    @(negedge clk);
    walker_held = 1'b0;
    check_completion(56'hc0_0000, seq, expand(local_bits(NUM_HARTS'(3)), ST_DONE), 1'b0, 1'b0);
    drain();
    idle(8);
    check(overruns == 0, "no action reached a full queue");
    check(walker_applied - walker_before == MAX_ACTIONS, "walker took every action once");
    check(u_dist.walker_credit_q == WALK_PURGE_Q, "every walker credit is back");
    finish_test("held_walker", start_errors);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    rst_n            = 1'b0;
    cycle            = 0;
    cmd_valid        = 1'b0;
    cmd              = '0;
    rmt_valid        = 1'b0;
    rmt_req          = '0;
    rmt_actions      = '0;
    offline          = '0;
    timeout          = '0;
    random_ready     = 1'b0;
    ack_delay_max    = 3;
    walker_extra     = 0;
    walker_held      = 1'b0;
    overruns         = 0;
    walker_applied   = 0;
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      fifo_held[hart] = 1'b0;
      taken[hart]     = 0;
      applied[hart]   = 0;
    end
    chaos_on         = 1'b0;
    xc_on            = 1'b0;
    xc_delay         = 0;
    link_up          = '0;
    credit_hold      = 1'b0;
    link_in_msg      = 1'b0;
    seq_next         = SEQ_W'(1);
    bus_dseq         = '0;
    walker_done_dseq = '0;
    serve            = -1;
    serve_held       = 1'b0;
    passed           = 0;
    failed           = 0;
    checks_failed    = 0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    test_single();
    test_rejects();
    test_offline();
    test_payload_error();
    test_malformed();
    test_write_error();
    test_timeout_local();
    test_table_full();
    test_no_target();
    test_remote();
    test_walker_late();
    test_seq_wrap();
    test_remote_resolve();
    test_held_req();
    test_held_fifo();
    test_held_walker();
    test_stream(24);
    test_chaos(80);
    test_page_noise(400);

    check(expected_bus.size() == 0, "every expected request reached the bus");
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
