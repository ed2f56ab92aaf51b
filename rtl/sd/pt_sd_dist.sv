// =============================================================================
// pt_sd_dist.sv : dispatch, ack collection, status and completion
// =============================================================================

`include "pt_assert.svh"

module pt_sd_dist
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter int unsigned NUM_HARTS = 16
) (
  input logic       clk_i,
  // The reset also disables the assertions, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input logic       rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic [2:0] cluster_id_i,

  // Requests from pt_sd_init
  input  logic                      rq_valid_i,
  output logic                      rq_ready_o,
  input  pt_sd_req_t                rq_i,
  output logic                      act_rd_valid_o,
  output logic       [  SLOT_W-1:0] act_rd_slot_o,
  output logic       [ACT_IX_W-1:0] act_rd_index_o,
  input  pt_action_t                act_rd_i,
  output logic                      done_valid_o,
  output logic       [  SLOT_W-1:0] done_slot_o,
  output logic                      done_wr_err_o,

  // Remote-origin requests, their actions and their answers
  input  logic                                      rmt_valid_i,
  output logic                                      rmt_ready_o,
  input  pt_sd_req_t                                rmt_i,
  output logic                                      rmt_rd_valid_o,
  input  logic                                      rmt_rd_ready_i,
  output logic       [      SLOT_W-1:0]             rmt_rd_ctx_o,
  output logic       [    ACT_IX_W-1:0]             rmt_rd_index_o,
  input  pt_action_t                                rmt_rd_i,
  output logic                                      rmt_ack_valid_o,
  input  logic                                      rmt_ack_ready_i,
  output logic       [      SLOT_W-1:0]             rmt_ack_ctx_o,
  output logic       [2*HARTS_PER_CL-1:0]             rmt_ack_word_o,

  // REQs of this cluster's requests to other clusters
  output logic [       SLOTS-1:0][MAX_CLUSTERS-1:0] rmt_pend_o,
  input  logic                                      rmt_take_valid_i,
  output logic                                      rmt_take_ready_o,
  input  logic [      SLOT_W-1:0]                   rmt_take_slot_i,
  input  logic [             2:0]                   rmt_take_cluster_i,
  output logic [       SEQ_W-1:0]                   rmt_take_seq_o,
  output logic [             3:0]                   rmt_take_origin_o,
  output logic [      ACT_IX_W:0]                   rmt_take_count_o,
  output logic [HARTS_PER_CL-1:0]                   rmt_take_harts_o,
  output logic                                      rmt_cancel_valid_o,
  output logic [      SLOT_W-1:0]                   rmt_cancel_slot_o,
  input  logic                                      rmt_act_rd_valid_i,
  output logic                                      rmt_act_rd_grant_o,
  input  logic [      SLOT_W-1:0]                   rmt_act_rd_slot_i,
  input  logic [    ACT_IX_W-1:0]                   rmt_act_rd_index_i,

  // ACKs and HELLOs from other clusters
  input  logic                      rmt_res_valid_i,
  output logic                      rmt_res_ready_o,
  input  logic [        SLOT_W-1:0] rmt_res_slot_i,
  input  logic [         SEQ_W-1:0] rmt_res_seq_i,
  input  logic [               2:0] rmt_res_cluster_i,
  input  logic [2*HARTS_PER_CL-1:0] rmt_res_word_i,
  input  logic                      rmt_hello_valid_i,
  input  logic [               2:0] rmt_hello_cluster_i,

  // Dispatch bus to the agents and the walker, with their credits
  output logic                        disp_valid_o,
  output pt_sd_disp_t                 disp_o,
  output logic        [NUM_HARTS-1:0] disp_targets_o,
  input  logic        [NUM_HARTS-1:0] agent_credit_i,
  input  logic                        walker_credit_i,
  output logic        [   DSEQ_W-1:0] last_dseq_o,
  input  logic        [   DSEQ_W-1:0] walker_done_dseq_i,

  // Acks and hart state from the agents
  input logic       [NUM_HARTS-1:0] ack_valid_i,
  input pt_sd_ack_t [NUM_HARTS-1:0] ack_i,
  input logic       [NUM_HARTS-1:0] offline_i,

  // Configuration
  input logic [31:0] timeout_i,

  // Status and completion writes
  output logic          wr_valid_o,
  input  logic          wr_ready_i,
  output pt_sd_wr_t     wr_o,
  input  logic          wr_rsp_valid_i,
  input  pt_sd_wr_rsp_t wr_rsp_i,

  // Error log
  output logic    err_valid_o,
  input  logic    err_ready_i,
  output pt_err_t err_o
);

  // verilog_format: off
  localparam int unsigned CLUSTER_W  = $clog2(MAX_CLUSTERS);
  localparam int unsigned COUNT_W    = ACT_IX_W + 1;
  localparam int unsigned TIME_W     = 32;
  localparam int unsigned DISP_DEPTH = 4;
  localparam int unsigned ERR_DEPTH  = 4;
  localparam int unsigned ERR_CNT_W  = $clog2(ERR_DEPTH + 1);
  localparam int unsigned AGENT_CR_W = $clog2(AGENT_FIFO + 1);
  localparam int unsigned WALK_CR_W  = $clog2(WALK_PURGE_Q + 1);

  // Remote-origin contexts: two for each peer cluster
  localparam int unsigned CONTEXTS = 2 * (MAX_CLUSTERS - 1);
  localparam int unsigned CTX_W    = $clog2(CONTEXTS);
  // verilog_format: on

  typedef struct packed {
    pt_sd_disp_t          disp;
    logic                 remote;
    logic [COUNT_W-1:0]   count;
    logic [NUM_HARTS-1:0] targets;
  } disp_entry_t;

  // verilog_format: off
  // Per-slot request state
  logic [SLOTS-1:0]                   live_q;
  logic [SLOTS-1:0]                   dispatched_q;
  logic [SLOTS-1:0]                   walker_pend_q;
  logic [SLOTS-1:0]                   timed_out_q;
  logic [SLOTS-1:0]                   completing_q;
  logic [SLOTS-1:0][NUM_HARTS-1:0]    local_q;
  logic [SLOTS-1:0][NUM_HARTS-1:0]    pend_q;
  logic [SLOTS-1:0][NUM_HARTS-1:0]    skip_q;
  logic [SLOTS-1:0][MAX_CLUSTERS-1:0] clusters_q;
  logic [SLOTS-1:0][MAX_CLUSTERS-1:0] rpend_q;
  logic [SLOTS-1:0][MAX_CLUSTERS-1:0] unsent_q;
  logic [SLOTS-1:0][COUNT_W-1:0]      count_q;
  logic [SLOTS-1:0][DSEQ_W-1:0]       dseq_q;
  logic [SLOTS-1:0][TIME_W-1:0]       stamp_q;
  logic [SLOTS-1:0][SEQ_W-1:0]        seq_q;
  logic [SLOTS-1:0][3:0]              origin_q;
  logic [TIME_W-1:0]                  now_q;

  // Hand-off
  logic                    reader_free;
  logic                    remote_turn_q;
  logic                    remote_busy;
  logic                    take_remote;
  logic                    handoff;
  logic                    rmt_start;
  logic [NUM_HARTS-1:0]    rq_local;
  logic [NUM_HARTS-1:0]    rmt_local;
  logic [MAX_CLUSTERS-1:0] rq_clusters;
  logic                    rq_has_local;
  logic                    rmt_has_local;

  // Action reads
  logic                 cur_busy_q;
  logic                 cur_remote_q;
  logic [SLOT_W-1:0]    cur_slot_q;
  logic [COUNT_W-1:0]   cur_count_q;
  logic [ACT_IX_W-1:0]  cur_index_q;
  logic [DSEQ_W-1:0]    cur_dseq_q;
  logic [NUM_HARTS-1:0] cur_targets_q;
  logic [DSEQ_W-1:0]    dseq_next_q;
  logic                 read_credit;
  logic                 read_cur;
  logic                 read_start;
  logic                 read_push;
  logic                 start_busy;
  disp_entry_t          read_source;
  logic                 read_last;
  logic                 read_valid_q;
  disp_entry_t          read_entry_q;
  logic                 own_read;
  logic                 link_turn;
  logic                 link_read_q;
  disp_entry_t          read_entry;

  // Dispatch bus
  logic                            disp_push_ready;
  disp_entry_t                     head;
  logic [$clog2(DISP_DEPTH+1)-1:0] disp_count;
  logic [NUM_HARTS-1:0]            held_targets_q;
  logic [DSEQ_W-1:0]               last_dseq_q;
  logic                            head_valid;
  logic                            disp_ready;
  logic                            disp_xfer;
  logic [NUM_HARTS-1:0]            agent_has_credit;
  logic [NUM_HARTS-1:0][AGENT_CR_W-1:0] agent_credit_q;
  logic [WALK_CR_W-1:0]            walker_credit_q;
  logic                            disp_start;
  logic                            local_start;
  logic                            rmt_first;

  // Ack collection
  logic [NUM_HARTS-1:0]       ack_valid_q;
  pt_sd_ack_t [NUM_HARTS-1:0] ack_q;
  logic [NUM_HARTS-1:0]       ack_match;
  logic [NUM_HARTS-1:0]       ctx_match;
  logic [NUM_HARTS-1:0]       ack_drop;
  logic [DSEQ_W-1:0]          walker_done_q;
  logic [CONTEXTS-1:0]        ctx_live;
  logic [CTX_W-1:0]           rmt_ack_ctx;

  // REQs to other clusters
  logic                    take;
  logic [SEQ_W-1:0]        take_seq_q;
  logic [3:0]              take_origin_q;
  logic [COUNT_W-1:0]      take_count_q;
  logic [2*HARTS_PER_CL-1:0] take_word;

  // Timeout scan
  logic [SLOT_W-1:0]       scan_q;
  logic [SLOTS-1:0]        scan_hot_q;
  logic [TIME_W-1:0]       timeout_q;
  logic                    scan1_armed_q;
  logic [SLOT_W-1:0]       scan1_slot_q;
  logic [TIME_W-1:0]       now_ahead_q;
  logic                    now_carry_q;
  logic [TIME_W/2:0]       scan1_low_q;
  logic [TIME_W/2-1:0]     scan1_now_high_q;
  logic [TIME_W/2-1:0]     scan1_stamp_high_q;
  logic [TIME_W-1:0]       scan1_stamp;
  logic                    scan2_armed_q;
  logic [SLOT_W-1:0]       scan2_slot_q;
  logic [TIME_W-1:0]       scan2_age_q;
  logic                    scan_armed;
  logic                    expire;
  logic [MAX_CLUSTERS-1:0] expire_clusters;

  // Completion
  logic [SLOTS-1:0]  ready_to_complete;
  logic              resolve;
  logic              words_busy;
  logic [SLOT_W-1:0] words_slot;
  logic              pick;
  logic [SLOTS-1:0]  pick_grant;
  logic              done_valid;
  logic [SLOT_W-1:0] done_slot;
  logic              done_err;

  // Error log
  logic [ERR_CNT_W-1:0] err_count;
  logic [ERR_CNT_W-1:0] err_reserved_q;
  logic [ERR_CNT_W:0]   err_used;
  logic                 err_room;
  logic                 err_push;
  logic                 err_push_ready;
  pt_err_t              err_entry;
  // verilog_format: on

  // ===========================================================================
  // Hand-off
  // ===========================================================================
  always_comb begin
    rq_local  = rq_i.targets[{cluster_id_i, 4'b0000}+:NUM_HARTS];
    rmt_local = rmt_i.targets[{cluster_id_i, 4'b0000}+:NUM_HARTS];
    for (int unsigned cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      rq_clusters[cluster] = rq_i.targets[cluster*HARTS_PER_CL+:HARTS_PER_CL] != '0 &&
                             CLUSTER_W'(cluster) != cluster_id_i;
    end
  end

  assign rq_has_local  = rq_local != '0;
  assign rmt_has_local = rmt_local != '0;

  // Local and remote-origin requests take turns. A remote-origin request stays
  // valid, with its actions, until its last action is read.
  assign remote_busy   = cur_busy_q && cur_remote_q;
  assign reader_free   = (!cur_busy_q || read_last) && !words_busy;
  assign take_remote   = rmt_valid_i && !remote_busy && (!rq_valid_i || remote_turn_q);
  assign rq_ready_o    = reader_free && !take_remote;
  assign handoff       = rq_valid_i && rq_ready_o;
  assign rmt_start     = reader_free && take_remote;
  assign rmt_ready_o   = (remote_busy && read_last) || (rmt_start && !rmt_has_local);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remote_turn_q <= 1'b0;
    end else if (handoff) begin
      remote_turn_q <= 1'b1;
    end else if (rmt_start) begin
      remote_turn_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Action reads, one per cycle
  // ===========================================================================
  // Reads are issued only into free dispatch queue places, counting the read
  // in flight, so the queue never pushes back on the payload RAM. The first
  // read of a local-origin request is issued in its hand-off cycle when the
  // reader is idle; for a request without local targets that read is wasted.
  // verilog_format: off
  assign read_credit = 32'(disp_count) + 32'(read_valid_q) < DISP_DEPTH;
  assign read_cur    = cur_busy_q && read_credit &&
                       (cur_remote_q ? rmt_rd_ready_i : !link_turn);
  assign read_last   = read_cur && COUNT_W'(cur_index_q) + 1'b1 == cur_count_q;
  assign read_start  = handoff && !cur_busy_q && read_credit && !link_turn;
  assign read_push   = read_cur || (read_start && rq_has_local);

  assign own_read       = cur_busy_q ? read_cur && !cur_remote_q : read_start;
  assign act_rd_valid_o = own_read || rmt_act_rd_valid_i;
  assign act_rd_slot_o  = !own_read ? rmt_act_rd_slot_i : cur_busy_q ? cur_slot_q : rq_i.slot;
  assign act_rd_index_o = !own_read ? rmt_act_rd_index_i : cur_busy_q ? cur_index_q : '0;

  // The REQ sender takes the payload RAM in every cycle that dispatch leaves
  // it, and in every other cycle when both read. One action every other
  // cycle keeps its link busy, since an action is two flits.
  assign link_turn          = rmt_act_rd_valid_i && !link_read_q;
  assign rmt_act_rd_grant_o = !own_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_read_q <= 1'b0;
    end else begin
      link_read_q <= rmt_act_rd_valid_i && rmt_act_rd_grant_o;
    end
  end

  assign rmt_rd_valid_o = read_cur && cur_remote_q;
  assign rmt_rd_ctx_o   = cur_slot_q;
  assign rmt_rd_index_o = cur_index_q;
  // verilog_format: on

  // Reads left after the start, none when a one-action request was read at hand-off
  assign start_busy = rmt_start ? rmt_has_local :
                                  rq_has_local && !(read_start && rq_i.count == COUNT_W'(1));

  always_comb begin
    read_source            = '0;
    read_source.disp.slot  = cur_slot_q;
    read_source.disp.dseq  = cur_dseq_q;
    read_source.disp.first = cur_index_q == '0;
    read_source.disp.last  = COUNT_W'(cur_index_q) + 1'b1 == cur_count_q;
    read_source.remote     = cur_remote_q;
    read_source.count      = cur_count_q;
    read_source.targets    = cur_targets_q;
    if (!cur_busy_q) begin
      read_source.disp.slot  = rq_i.slot;
      read_source.disp.dseq  = dseq_next_q;
      read_source.disp.first = 1'b1;
      read_source.disp.last  = rq_i.count == COUNT_W'(1);
      read_source.remote     = 1'b0;
      read_source.count      = rq_i.count;
      read_source.targets    = rq_local;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_busy_q    <= 1'b0;
      cur_remote_q  <= 1'b0;
      cur_slot_q    <= '0;
      cur_count_q   <= '0;
      cur_index_q   <= '0;
      cur_dseq_q    <= '0;
      cur_targets_q <= '0;
      dseq_next_q   <= DSEQ_W'(1);
      read_valid_q  <= 1'b0;
    end else begin
      if (handoff || rmt_start) begin
        cur_busy_q    <= start_busy;
        cur_remote_q  <= rmt_start;
        cur_slot_q    <= rmt_start ? rmt_i.slot : rq_i.slot;
        cur_count_q   <= rmt_start ? rmt_i.count : rq_i.count;
        cur_index_q   <= ACT_IX_W'(read_start);
        cur_dseq_q    <= dseq_next_q;
        cur_targets_q <= rmt_start ? rmt_local : rq_local;
        if (rmt_start ? rmt_has_local : rq_has_local) begin
          dseq_next_q <= dseq_next_q + 1'b1;
        end
      end else if (read_last) begin
        cur_busy_q <= 1'b0;
      end else if (read_cur) begin
        cur_index_q <= cur_index_q + 1'b1;
      end
      read_valid_q <= read_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_push) begin
      read_entry_q <= read_source;
    end
  end

  always_comb begin
    read_entry             = read_entry_q;
    read_entry.disp.action = read_entry_q.remote ? rmt_rd_i : act_rd_i;
  end

  // ===========================================================================
  // Dispatch bus
  // ===========================================================================
  pt_fifo #(
      .DEPTH(DISP_DEPTH),
      .T    (disp_entry_t)
  ) u_disp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(read_valid_q),
      .push_ready_o(disp_push_ready),
      .push_i      (read_entry),
      .pop_valid_o (head_valid),
      .pop_ready_i (disp_xfer),
      .pop_o       (head),
      .count_o     (disp_count)
  );

  // The online state is sampled in the cycle the first action is sent. A hart
  // that comes online while the first action waits then either takes the
  // request or sees last_dseq_o already include it.
  assign disp_o         = head.disp;
  assign disp_targets_o = head.disp.first ? head.targets & ~offline_i : held_targets_q;
  assign disp_ready     = walker_credit_q != '0 && (agent_has_credit | ~disp_targets_o) == '1;
  assign disp_xfer      = head_valid && disp_ready;
  assign disp_valid_o   = disp_xfer;
  assign disp_start     = disp_xfer && head.disp.first;
  assign local_start    = disp_start && !head.remote;
  assign rmt_first      = disp_start && head.remote;
  assign last_dseq_o    = last_dseq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_targets_q <= '0;
      last_dseq_q    <= '0;
    end else if (disp_start) begin
      held_targets_q <= disp_targets_o;
      last_dseq_q    <= head.disp.dseq;
    end
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // One credit per place in each agent's action FIFO and in the walker's purge
  // queue. An action is sent only when every target and the walker hold one,
  // so the stage in front of them never meets a full queue.
  //
  // The first action of a request waits until each target holds credits for
  // the whole request. An agent that starts going offline keeps an open
  // window until the walker has applied the window's requests, and its
  // skipped entries until the flush, so it cannot free a place for the rest
  // of a request already started. With the credits set aside, the rest of a
  // request never waits on an agent.
  `PT_STATIC_ASSERT(credits_cover_request, MAX_ACTIONS <= AGENT_FIFO)

  always_comb begin
    for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
      agent_has_credit[hart] = head.disp.first ?
          32'(agent_credit_q[hart]) >= 32'(head.count) : agent_credit_q[hart] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_credit_q  <= {NUM_HARTS{AGENT_CR_W'(AGENT_FIFO)}};
      walker_credit_q <= WALK_CR_W'(WALK_PURGE_Q);
    end else begin
      for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
        agent_credit_q[hart] <= agent_credit_q[hart] + AGENT_CR_W'(agent_credit_i[hart]) -
                                AGENT_CR_W'(disp_xfer && disp_targets_o[hart]);
      end
      walker_credit_q <= walker_credit_q + WALK_CR_W'(walker_credit_i) - WALK_CR_W'(disp_xfer);
    end
  end

  // ===========================================================================
  // Ack collection
  // ===========================================================================
  // Acks and the walker count are registered first, then matched against the
  // slot table in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q   <= '0;
      walker_done_q <= '0;
    end else begin
      ack_valid_q   <= ack_valid_i;
      walker_done_q <= walker_done_dseq_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ack_q <= ack_i;
  end

  // An ack that names no waiting (slot, dseq, hart) is dropped. This covers
  // acks that arrive after the request timed out.
  always_comb begin
    for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
      ack_match[hart] = ack_valid_q[hart] && live_q[ack_q[hart].slot] &&
                        dispatched_q[ack_q[hart].slot] && !timed_out_q[ack_q[hart].slot] &&
                        dseq_q[ack_q[hart].slot] == ack_q[hart].dseq &&
                        pend_q[ack_q[hart].slot][hart];
    end
  end

  assign ack_drop = ack_valid_q & ~ack_match & ~ctx_match;

  // ---------------------------------------------------------------------------
  // Remote-origin requests
  // ---------------------------------------------------------------------------
  pt_sd_dist_ctx #(
      .NUM_HARTS(NUM_HARTS),
      .CONTEXTS (CONTEXTS)
  ) u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (rmt_start),
      .start_ctx_i    (CTX_W'(rmt_i.slot)),
      .start_dseq_i   (dseq_next_q),
      .start_local_i  (rmt_local),
      .first_i        (rmt_first),
      .first_ctx_i    (CTX_W'(head.disp.slot)),
      .first_targets_i(disp_targets_o),
      .first_skipped_i(head.targets & offline_i),
      .ack_valid_i    (ack_valid_q),
      .ack_i          (ack_q),
      .ack_match_o    (ctx_match),
      .walker_done_i  (walker_done_q),
      .live_o         (ctx_live),
      .done_valid_o   (rmt_ack_valid_o),
      .done_ready_i   (rmt_ack_ready_i),
      .done_ctx_o     (rmt_ack_ctx),
      .done_word_o    (rmt_ack_word_o)
  );

  assign rmt_ack_ctx_o = SLOT_W'(rmt_ack_ctx);

  // ===========================================================================
  // Timeout scan
  // ===========================================================================
  // One slot is examined per cycle over a three-stage pipeline, so a request
  // times out between timeout_i and timeout_i + SLOTS + 3 cycles after dispatch.
  // The walker term never times out. The age subtraction is split over two
  // stages, low half first, and uses the time one cycle ahead, so the age is
  // that of the second stage. The stamp is read through a one-hot copy of the
  // scan position, which keeps the select of the binary count off the
  // subtraction.
  always_comb begin
    scan1_stamp = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      scan1_stamp |= scan_hot_q[slot] ? stamp_q[slot] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q        <= '0;
      scan_hot_q    <= SLOTS'(1);
      timeout_q     <= '0;
      scan1_armed_q <= 1'b0;
      scan1_slot_q  <= '0;
      now_ahead_q        <= TIME_W'(1);
      now_carry_q        <= 1'b0;
      scan1_low_q        <= '0;
      scan1_now_high_q   <= '0;
      scan1_stamp_high_q <= '0;
      scan2_armed_q <= 1'b0;
      scan2_slot_q  <= '0;
      scan2_age_q   <= '0;
    end else begin
      scan_q        <= scan_q + 1'b1;
      scan_hot_q    <= {scan_hot_q[SLOTS-2:0], scan_hot_q[SLOTS-1]};
      timeout_q     <= timeout_i;
      scan1_armed_q <= live_q[scan_q] && dispatched_q[scan_q] && !timed_out_q[scan_q];
      scan1_slot_q  <= scan_q;
      // The high half takes the carry of the low half from a register
      now_ahead_q[TIME_W/2-1:0]      <= now_ahead_q[TIME_W/2-1:0] + 1'b1;
      now_ahead_q[TIME_W-1:TIME_W/2] <= now_ahead_q[TIME_W-1:TIME_W/2] +
                                        (TIME_W/2)'(now_carry_q);
      now_carry_q        <= now_ahead_q[TIME_W/2-1:0] == {{(TIME_W/2-1){1'b1}}, 1'b0};
      scan1_low_q        <= {1'b0, now_ahead_q[TIME_W/2-1:0]} -
                            {1'b0, scan1_stamp[TIME_W/2-1:0]};
      scan1_now_high_q   <= now_ahead_q[TIME_W-1:TIME_W/2];
      scan1_stamp_high_q <= scan1_stamp[TIME_W-1:TIME_W/2];
      scan2_armed_q <= scan1_armed_q;
      scan2_slot_q  <= scan1_slot_q;
      scan2_age_q   <= {scan1_now_high_q - scan1_stamp_high_q -
                         (TIME_W/2)'(scan1_low_q[TIME_W/2]),
                        scan1_low_q[TIME_W/2-1:0]};
    end
  end

  // The stamp read two cycles ago belongs to the request still in the slot
  // only if the slot was already dispatched then.
  assign scan_armed = scan2_armed_q && live_q[scan2_slot_q] && !timed_out_q[scan2_slot_q] &&
                      !completing_q[scan2_slot_q] &&
                      (pend_q[scan2_slot_q] != '0 || rpend_q[scan2_slot_q] != '0);

  assign expire = scan_armed && timeout_q != '0 && scan2_age_q >= timeout_q && err_room &&
                  !(done_valid && done_err);

  always_comb begin
    expire_clusters = rpend_q[scan2_slot_q];
    if (pend_q[scan2_slot_q] != '0) begin
      expire_clusters[cluster_id_i] = 1'b1;
    end
  end

  // ===========================================================================
  // Per-slot state
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q         <= '0;
      live_q        <= '0;
      dispatched_q  <= '0;
      walker_pend_q <= '0;
      timed_out_q   <= '0;
      completing_q  <= '0;
      local_q       <= '0;
      pend_q        <= '0;
      skip_q        <= '0;
      clusters_q    <= '0;
      rpend_q       <= '0;
      unsent_q      <= '0;
      dseq_q        <= '0;
    end else begin
      now_q <= now_q + 1'b1;

      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        // Hand-off: a request without local targets is dispatched at once
        if (handoff && rq_i.slot == SLOT_W'(slot)) begin
          live_q[slot]        <= 1'b1;
          dispatched_q[slot]  <= !rq_has_local;
          walker_pend_q[slot] <= 1'b0;
          timed_out_q[slot]   <= 1'b0;
          completing_q[slot]  <= 1'b0;
          local_q[slot]       <= rq_local;
          pend_q[slot]        <= '0;
          skip_q[slot]        <= '0;
          clusters_q[slot]    <= rq_clusters;
          rpend_q[slot]       <= rq_clusters;
          unsent_q[slot]      <= rq_clusters;
          dseq_q[slot]        <= dseq_next_q;
        end

        // REQ taken by the link
        if (take && rmt_take_slot_i == SLOT_W'(slot)) begin
          unsent_q[slot][rmt_take_cluster_i] <= 1'b0;
        end

        // A cluster that sends HELLO may have lost every REQ it had, so
        // each one still waiting for its ACK is sent again.
        if (rmt_hello_valid_i && rpend_q[slot][rmt_hello_cluster_i] && !timed_out_q[slot]) begin
          unsent_q[slot][rmt_hello_cluster_i] <= 1'b1;
        end

        // First action sent
        if (local_start && head.disp.slot == SLOT_W'(slot)) begin
          dispatched_q[slot]  <= 1'b1;
          walker_pend_q[slot] <= 1'b1;
          pend_q[slot]        <= disp_targets_o;
          skip_q[slot]        <= head.targets & offline_i;
        end

        // Walker finished the request
        if (walker_pend_q[slot] && pt_dseq_le(dseq_q[slot], walker_done_q)) begin
          walker_pend_q[slot] <= 1'b0;
        end

        // Matched acks
        for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
          if (ack_match[hart] && ack_q[hart].slot == SLOT_W'(slot)) begin
            pend_q[slot][hart] <= 1'b0;
            skip_q[slot][hart] <= ack_q[hart].skipped;
          end
        end

        // Timer fired: missing targets keep their pending bits and read as
        // timed out in the status vector.
        // REQs not yet sent are cancelled.
        if (expire && scan2_slot_q == SLOT_W'(slot)) begin
          timed_out_q[slot] <= 1'b1;
          rpend_q[slot]     <= '0;
          unsent_q[slot]    <= '0;
        end

        if (resolve && rmt_res_slot_i == SLOT_W'(slot)) begin
          rpend_q[slot][rmt_res_cluster_i]  <= 1'b0;
          unsent_q[slot][rmt_res_cluster_i] <= 1'b0;
        end

        if (pick && pick_grant[slot]) begin
          completing_q[slot] <= 1'b1;
        end

        if (done_valid && done_slot == SLOT_W'(slot)) begin
          live_q[slot]       <= 1'b0;
          completing_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Request data and dispatch stamps
  always_ff @(posedge clk_i) begin
    if (handoff) begin
      seq_q[rq_i.slot]    <= rq_i.seq;
      origin_q[rq_i.slot] <= rq_i.origin;
      count_q[rq_i.slot]  <= rq_i.count;
      if (!rq_has_local) begin
        stamp_q[rq_i.slot] <= now_q;
      end
    end
    if (local_start) begin
      stamp_q[head.disp.slot] <= now_q;
    end
  end

  // ---------------------------------------------------------------------------
  // REQs to other clusters
  // ---------------------------------------------------------------------------
  // A REQ is offered once the status words of its request are in the RAM,
  // because the targeted harts are read back from there. The take reads the
  // word, so it waits for the writes of the hand-off and of an ACK.
  always_comb begin
    rmt_pend_o = unsent_q;
    if (words_busy) begin
      rmt_pend_o[words_slot] = '0;
    end
  end

  assign rmt_take_ready_o = !words_busy && !rmt_res_valid_i && !expire;
  assign take             = rmt_take_valid_i && rmt_take_ready_o;

  always_ff @(posedge clk_i) begin
    if (take) begin
      take_seq_q    <= seq_q[rmt_take_slot_i];
      take_origin_q <= origin_q[rmt_take_slot_i];
      take_count_q  <= count_q[rmt_take_slot_i];
    end
  end

  always_comb begin
    for (int unsigned hart = 0; hart < HARTS_PER_CL; hart++) begin
      rmt_take_harts_o[hart] = take_word[2*hart+:2] != ST_NONE;
    end
  end

  assign rmt_take_seq_o     = take_seq_q;
  assign rmt_take_origin_o  = take_origin_q;
  assign rmt_take_count_o   = take_count_q;
  assign rmt_cancel_valid_o = expire;
  assign rmt_cancel_slot_o  = scan2_slot_q;

  // ---------------------------------------------------------------------------
  // ACKs
  // ---------------------------------------------------------------------------
  // An ACK resolves one remote cluster of a request still waiting on it. The
  // link drops ACKs of timed-out requests itself, so an ACK that is taken
  // always resolves.
  // verilog_format: off
  assign rmt_res_ready_o = !words_busy && !expire;
  // verilog_format: on

  assign resolve = rmt_res_valid_i && rmt_res_ready_o && live_q[rmt_res_slot_i] &&
                   !timed_out_q[rmt_res_slot_i] && !completing_q[rmt_res_slot_i] &&
                   seq_q[rmt_res_slot_i] == rmt_res_seq_i &&
                   rpend_q[rmt_res_slot_i][rmt_res_cluster_i];

  // ===========================================================================
  // Completion
  // ===========================================================================
  // A request completes when every local target has acked or the timer fired,
  // every remote cluster is resolved and the walker has applied it. Its remote
  // status words must be written before they are read back.
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      ready_to_complete[slot] = live_q[slot] && dispatched_q[slot] && !completing_q[slot] &&
                                !walker_pend_q[slot] &&
                                (timed_out_q[slot] || (pend_q[slot] == '0 &&
                                                       rpend_q[slot] == '0)) &&
                                !(words_busy && words_slot == SLOT_W'(slot));
    end
  end

  pt_sd_dist_cpl #(
      .NUM_HARTS(NUM_HARTS)
  ) u_cpl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cluster_id_i      (cluster_id_i),
      .handoff_i         (handoff),
      .handoff_req_i     (rq_i),
      .handoff_clusters_i(rq_clusters),
      .words_busy_o      (words_busy),
      .words_slot_o      (words_slot),
      .resolve_i         (resolve),
      .resolve_slot_i    (rmt_res_slot_i),
      .resolve_cluster_i (rmt_res_cluster_i),
      .resolve_word_i    (rmt_res_word_i),
      .peek_i            (take),
      .peek_slot_i       (rmt_take_slot_i),
      .peek_cluster_i    (rmt_take_cluster_i),
      .peek_word_o       (take_word),
      .ready_i           (ready_to_complete),
      .room_i            (err_room),
      .pick_o            (pick),
      .pick_grant_o      (pick_grant),
      .local_i           (local_q),
      .pend_i            (pend_q),
      .skip_i            (skip_q),
      .clusters_i        (clusters_q),
      .seq_i             (seq_q),
      .wr_valid_o        (wr_valid_o),
      .wr_ready_i        (wr_ready_i),
      .wr_o              (wr_o),
      .wr_rsp_valid_i    (wr_rsp_valid_i),
      .wr_rsp_i          (wr_rsp_i),
      .done_valid_o      (done_valid),
      .done_slot_o       (done_slot),
      .done_wr_err_o     (done_err)
  );

  assign done_valid_o  = done_valid;
  assign done_slot_o   = done_slot;
  assign done_wr_err_o = done_err;

  // ===========================================================================
  // Error log
  // ===========================================================================
  // Places are counted as queued entries plus requests picked and not freed,
  // so a write error can always be logged. Two must be free for a pick or an
  // expiry, because both can happen in one cycle.
  assign err_used      = (ERR_CNT_W + 1)'(err_count) + (ERR_CNT_W + 1)'(err_reserved_q);
  assign err_room      = err_used + (ERR_CNT_W + 1)'(2) <= (ERR_CNT_W + 1)'(ERR_DEPTH);
  assign err_push      = expire || (done_valid && done_err);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_reserved_q <= '0;
    end else begin
      err_reserved_q <= err_reserved_q + ERR_CNT_W'(pick) - ERR_CNT_W'(done_valid);
    end
  end

  always_comb begin
    err_entry = '0;
    if (done_valid && done_err) begin
      err_entry.kind = ERR_SD_WRITE;
      err_entry.hart = origin_q[done_slot];
      err_entry.info = 56'({done_slot, seq_q[done_slot]});
    end else begin
      err_entry.kind = ERR_SD_TIMEOUT;
      err_entry.hart = origin_q[scan2_slot_q];
      err_entry.info = 56'({expire_clusters, 3'b000, scan2_slot_q, seq_q[scan2_slot_q]});
    end
  end

  pt_fifo #(
      .DEPTH(ERR_DEPTH),
      .T    (pt_err_t)
  ) u_err_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(err_push),
      .push_ready_o(err_push_ready),
      .push_i      (err_entry),
      .pop_valid_o (err_valid_o),
      .pop_ready_i (err_ready_i),
      .pop_o       (err_o),
      .count_o     (err_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(dist_valid_known, {rq_ready_o, rmt_ready_o, act_rd_valid_o, disp_valid_o,
                                      wr_valid_o, done_valid_o, err_valid_o})
  `PT_ASSERT_STABLE(dist_err_stable, err_valid_o, err_ready_i, err_o)
  `PT_ASSERT_STABLE(dist_rmt_stable, rmt_valid_i, rmt_ready_o, rmt_i)
  `PT_ASSERT(dist_targets_held, disp_valid_o && !disp_o.first |-> disp_targets_o == held_targets_q)

  // Credits never exceed the places they stand for
  for (genvar hart = 0; hart < NUM_HARTS; hart++) begin : g_credit_check
    `PT_ASSERT(dist_agent_credit_bound, agent_credit_q[hart] <= AGENT_CR_W'(AGENT_FIFO))
    `PT_ASSERT(dist_agent_credit_spent,
               disp_valid_o && disp_targets_o[hart] |-> agent_credit_q[hart] != '0)
  end
  `PT_ASSERT(dist_rest_has_credit,
             head_valid && !head.disp.first |-> (agent_has_credit | ~held_targets_q) == '1)
  `PT_ASSERT(dist_walker_credit_bound, walker_credit_q <= WALK_CR_W'(WALK_PURGE_Q))
  `PT_ASSERT(dist_walker_credit_spent, disp_valid_o |-> walker_credit_q != '0)

  // Slot bookkeeping
  `PT_ASSERT(dist_handoff_free, handoff |-> !live_q[rq_i.slot])
  `PT_ASSERT(dist_handoff_count,
             handoff |-> rq_i.count != '0 && rq_i.count <= COUNT_W'(MAX_ACTIONS))
  `PT_ASSERT(dist_rmt_count,
             rmt_start |-> rmt_i.count != '0 && rmt_i.count <= COUNT_W'(MAX_ACTIONS))
  `PT_ASSERT(dist_rmt_ctx,
             rmt_start |-> 32'(rmt_i.slot) < CONTEXTS && !ctx_live[CTX_W'(rmt_i.slot)])
  `PT_ASSERT(dist_one_start, !(handoff && rmt_start))
  `PT_ASSERT(dist_disp_room, read_valid_q |-> disp_push_ready)
  `PT_ASSERT(dist_done_once, done_valid |-> live_q[done_slot] && completing_q[done_slot])
  `PT_ASSERT(
      dist_rsp_owner,
      wr_rsp_valid_i |-> live_q[wr_rsp_i.tag[SLOT_W-1:0]] && completing_q[wr_rsp_i.tag[SLOT_W-1:0]])
  `PT_ASSERT(dist_pick_once, pick |-> (pick_grant & completing_q) == '0)
  `PT_ASSERT(dist_err_room, err_push |-> err_push_ready)
  `PT_ASSERT(dist_err_bound, err_used <= (ERR_CNT_W + 1)'(ERR_DEPTH))
  `PT_ASSERT(dist_scan_hot, scan_hot_q == SLOTS'(1) << scan_q)
  `PT_ASSERT(dist_now_ahead, now_ahead_q == now_q + 1'b1)

  // An agent acks each request once, and an ack names one request only
  for (genvar hart = 0; hart < NUM_HARTS; hart++) begin : g_ack_check
    `PT_ASSERT(dist_ack_once,
               ack_valid_q[hart] && !ctx_match[hart] && live_q[ack_q[hart].slot] &&
               dispatched_q[ack_q[hart].slot] && !timed_out_q[ack_q[hart].slot] &&
               local_q[ack_q[hart].slot][hart] && dseq_q[ack_q[hart].slot] == ack_q[hart].dseq
               |-> pend_q[ack_q[hart].slot][hart])
  end
  `PT_ASSERT(dist_ack_one_owner, (ack_match & ctx_match) == '0)

  // Remote clusters
  `PT_ASSERT(dist_take_unsent, take |-> unsent_q[rmt_take_slot_i][rmt_take_cluster_i] &&
                               live_q[rmt_take_slot_i])
  `PT_ASSERT(dist_unsent_pend, (unsent_q & ~rpend_q) == '0)
  `PT_ASSERT(dist_hello_alone, rmt_hello_valid_i |-> !rmt_res_valid_i && !take)
  `PT_ASSERT(dist_act_rd_one, !(own_read && rmt_act_rd_valid_i && rmt_act_rd_grant_o))

  `PT_COVER(dist_credit_wait, head_valid && !disp_ready)
  `PT_COVER(dist_ack_dropped, ack_drop != '0)
  `PT_COVER(dist_timeout, expire)
  `PT_COVER(dist_remote_start, rmt_start)
  `PT_COVER(dist_resolve, resolve)
  `PT_COVER(dist_take, take)
  `PT_COVER(dist_hello_resend, rmt_hello_valid_i && rpend_q[scan_q][rmt_hello_cluster_i] &&
                               !unsent_q[scan_q][rmt_hello_cluster_i])

endmodule
