// =============================================================================
// fv_sd_dist.sv : distributor completion, status and ack matching
// =============================================================================

`include "pt_assert.svh"

module fv_sd_dist
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter int unsigned TIMEOUT = 6
) (
  input logic       clk_i,
  input logic       rst_ni,

  // Requests in slots 0 and 1, targets among harts 0 and 1 of this cluster
  // (0) and of cluster 1
  input logic       rq_offer_i,
  input logic       rq_slot_i,
  input logic [1:0] rq_seq_i,
  input logic       rq_two_i,
  input logic [1:0] rq_local_i,
  input logic [1:0] rq_remote_i,

  // Agents, walker and link
  input logic [1:0] agent_pop_i,
  input logic       walker_pop_i,
  input logic       walker_step_i,
  input logic [1:0] offline_i,
  input logic [1:0] ack_pick_i,
  input logic [1:0] ack_skip_i,
  input logic       take_pick_i,
  input logic       take_slot_i,
  input logic       res_pick_i,
  input logic       res_slot_i,
  input logic [1:0] res_skip_i,

  // Memory writes and the error log
  input logic       wr_ready_i,
  input logic       rsp_pick_i,
  input logic       rsp_err_i,
  input logic       err_ready_i
);
  localparam int unsigned NUM_HARTS = 2;
  localparam int unsigned REMOTE    = 1;
  localparam int unsigned QUEUE     = 4;
  localparam int unsigned AGE_W     = 7;

  function automatic logic [PA_W-1:0] slot_base(input logic slot);
    return PA_W'({1'b1, slot, 8'h00});
  endfunction

  // ---------------------------------------------------------------------------
  // Request offer, held until taken
  // ---------------------------------------------------------------------------
  logic       rq_valid_q;
  pt_sd_req_t rq_q;
  logic       rq_ready;
  logic [1:0] active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_valid_q <= 1'b0;
      rq_q       <= '0;
    end else if (!rq_valid_q || rq_ready) begin
      rq_valid_q <= rq_offer_i && !active_q[rq_slot_i]
                    && !(rq_valid_q && rq_ready && rq_q.slot[0] == rq_slot_i);
      rq_q                      <= '0;
      rq_q.slot                 <= SLOT_W'(rq_slot_i);
      rq_q.seq                  <= SEQ_W'(rq_seq_i);
      rq_q.count                <= rq_two_i ? 4'd2 : 4'd1;
      rq_q.targets[1:0]         <= rq_local_i;
      rq_q.targets[17:16]       <= rq_remote_i;
      rq_q.base                 <= slot_base(rq_slot_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  localparam int unsigned AGENT_CR_W = $clog2(AGENT_FIFO + 1);
  localparam int unsigned WALK_CR_W  = $clog2(WALK_PURGE_Q + 1);

  logic [NUM_HARTS-1:0]                         agent_credit_q;
  logic [NUM_HARTS-1:0]                         agent_credit_back_q;
  logic [NUM_HARTS-1:0][AGENT_CR_W-1:0]         agent_held_q;
  logic [NUM_HARTS-1:0]                         agent_pop;
  logic                                         stage_valid_q;
  pt_sd_disp_t                                  stage_q;
  logic [NUM_HARTS-1:0]                         stage_targets_q;
  logic [WALK_PURGE_Q-1:0][DSEQ_W-1:0]          walk_dseq_q;
  logic [WALK_PURGE_Q-1:0]                      walk_last_q;
  logic [$clog2(WALK_PURGE_Q)-1:0]              walk_head_q;
  logic [WALK_CR_W-1:0]                         walk_held_q;
  logic                                         walk_pop;
  logic                                         walker_credit_q;
  logic                                         no_overrun;
  logic                                         credits_kept;
  logic [NUM_HARTS-1:0][QUEUE-1:0]              agent_slot_q;
  logic [NUM_HARTS-1:0][QUEUE-1:0][DSEQ_W-1:0]  agent_dseq_q;
  logic [NUM_HARTS-1:0][1:0]                    agent_head_q;
  logic [NUM_HARTS-1:0][2:0]                    agent_count_q;
  logic [DSEQ_W-1:0]                            whole_dseq_q;
  logic                                         disp_taken;
  logic                                         disp_first;
  logic [1:0][1:0]          model_seq_q;
  logic [1:0][1:0]          model_local_q;
  logic [1:0][1:0]          model_remote_q;
  logic [1:0]               model_sent_q;
  logic [1:0][DSEQ_W-1:0]   model_dseq_q;
  logic [1:0][1:0][1:0]     model_status_q;
  logic [1:0][1:0]          model_offline_q;
  logic [1:0][1:0][1:0]     model_rstatus_q;
  logic [1:0][AGE_W-1:0]    model_age_q;
  logic [1:0]               status_written_q;
  logic [1:0]               record_written_q;
  logic [1:0][1:0]          model_rsp_q;
  logic [1:0]               model_wr_err_q;
  logic [1:0]       held_q;
  logic [1:0][1:0]  held_seq_q;
  logic [1:0][2:0]          written_done_q;
  logic [1:0][2:0]          written_skipped_q;
  logic [1:0][2:0]          written_timeout_q;
  logic [SD_WR_TAG_W-1:0]   rsp_tag;
  logic                     wr_ready;
  logic       handoff;
  logic       rsp_slot;
  logic [2:0] count_done;
  logic [2:0] count_skipped;
  logic [2:0] count_timeout;
  logic       wr_taken;
  logic       wr_slot;
  logic       wr_status;
  logic       wr_record;
  logic                      act_rd_valid;
  logic [SLOT_W-1:0]         act_rd_slot;
  logic [ACT_IX_W-1:0]       act_rd_index;
  logic                      done_valid;
  logic [SLOT_W-1:0]         done_slot;
  logic                      done_wr_err;
  logic [SLOTS-1:0][MAX_CLUSTERS-1:0] rmt_pend;
  logic                      take_ready;
  logic [SEQ_W-1:0]          take_seq;
  logic [3:0]                take_origin;
  logic [ACT_IX_W:0]         take_count;
  logic [HARTS_PER_CL-1:0]   take_harts;
  logic                      cancel_valid;
  logic [SLOT_W-1:0]         cancel_slot;
  logic                      res_ready;
  logic                      disp_valid;
  pt_sd_disp_t               disp;
  logic [NUM_HARTS-1:0]      disp_targets;
  logic [DSEQ_W-1:0]         last_dseq;
  logic [DSEQ_W-1:0]         walker_done_q;
  logic [NUM_HARTS-1:0]      ack_valid;
  pt_sd_ack_t [NUM_HARTS-1:0] ack;
  logic                      wr_valid;
  pt_sd_wr_t                 wr;
  logic                      rsp_valid;
  logic                      err_valid;
  pt_err_t                   err;
  logic                      take_valid;
  logic                      res_valid;
  logic [SEQ_W-1:0]          res_seq;
  logic [2*HARTS_PER_CL-1:0] res_word;

  pt_sd_dist #(
    .NUM_HARTS (NUM_HARTS)
  ) u_dist (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cluster_id_i        (3'd0),
    .rq_valid_i          (rq_valid_q),
    .rq_ready_o          (rq_ready),
    .rq_i                (rq_q),
    .act_rd_valid_o      (act_rd_valid),
    .act_rd_slot_o       (act_rd_slot),
    .act_rd_index_o      (act_rd_index),
    .act_rd_i            ('0),
    .done_valid_o        (done_valid),
    .done_slot_o         (done_slot),
    .done_wr_err_o       (done_wr_err),
    .rmt_valid_i         (1'b0),
    .rmt_ready_o         (),
    .rmt_i               ('0),
    .rmt_rd_valid_o      (),
    .rmt_rd_ready_i      (1'b1),
    .rmt_rd_ctx_o        (),
    .rmt_rd_index_o      (),
    .rmt_rd_i            ('0),
    .rmt_ack_valid_o     (),
    .rmt_ack_ready_i     (1'b1),
    .rmt_ack_ctx_o       (),
    .rmt_ack_word_o      (),
    .rmt_pend_o          (rmt_pend),
    .rmt_take_valid_i    (take_valid),
    .rmt_take_ready_o    (take_ready),
    .rmt_take_slot_i     (SLOT_W'(take_slot_i)),
    .rmt_take_cluster_i  (3'(REMOTE)),
    .rmt_take_seq_o      (take_seq),
    .rmt_take_origin_o   (take_origin),
    .rmt_take_count_o    (take_count),
    .rmt_take_harts_o    (take_harts),
    .rmt_cancel_valid_o  (cancel_valid),
    .rmt_cancel_slot_o   (cancel_slot),
    .rmt_act_rd_valid_i  (1'b0),
    .rmt_act_rd_grant_o  (),
    .rmt_act_rd_slot_i   ('0),
    .rmt_act_rd_index_i  ('0),
    .rmt_res_valid_i     (res_valid),
    .rmt_res_ready_o     (res_ready),
    .rmt_res_slot_i      (SLOT_W'(res_slot_i)),
    .rmt_res_seq_i       (res_seq),
    .rmt_res_cluster_i   (3'(REMOTE)),
    .rmt_res_word_i      (res_word),
    .rmt_hello_valid_i   (1'b0),
    .rmt_hello_cluster_i ('0),
    .disp_valid_o        (disp_valid),
    .disp_o              (disp),
    .disp_targets_o      (disp_targets),
    .agent_credit_i      (agent_credit_q),
    .walker_credit_i     (walker_credit_q),
    .last_dseq_o         (last_dseq),
    .walker_done_dseq_i  (walker_done_q),
    .ack_valid_i         (ack_valid),
    .ack_i               (ack),
    .offline_i           (offline_i),
    .timeout_i           (32'(TIMEOUT)),
    .wr_valid_o          (wr_valid),
    .wr_ready_i          (wr_ready),
    .wr_o                (wr),
    .wr_rsp_valid_i      (rsp_valid),
    .wr_rsp_i            ('{tag: rsp_tag, err: rsp_err_i}),
    .err_valid_o         (err_valid),
    .err_ready_i         (err_ready_i),
    .err_o               (err)
  );

  // ---------------------------------------------------------------------------
  // Dispatch stage, action FIFOs and the walker's purge queue, with credits
  // ---------------------------------------------------------------------------
  // Each agent holds a count of actions, popped at will, and returns a credit
  // two cycles after each pop: one from the agent's flop, one from the stage
  // in the top level. The walker's queue returns its credit one cycle after
  // the pop and passes a request once its last action is popped.
  assign disp_taken = disp_valid;
  assign disp_first = disp_taken && disp.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= 1'b0;
      stage_q         <= '0;
      stage_targets_q <= '0;
    end else begin
      stage_valid_q   <= disp_valid;
      stage_q         <= disp;
      stage_targets_q <= disp_targets;
    end
  end

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_fifo
    assign agent_pop[h] = agent_pop_i[h] && agent_held_q[h] != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        agent_held_q[h]        <= '0;
        agent_credit_back_q[h] <= 1'b0;
        agent_credit_q[h]      <= 1'b0;
      end else begin
        agent_held_q[h] <= agent_held_q[h] + AGENT_CR_W'(stage_valid_q && stage_targets_q[h])
                           - AGENT_CR_W'(agent_pop[h]);
        agent_credit_back_q[h] <= agent_pop[h];
        agent_credit_q[h]      <= agent_credit_back_q[h];
      end
    end
  end

  assign walk_pop = walker_pop_i && walk_held_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_dseq_q     <= '0;
      walk_last_q     <= '0;
      walk_head_q     <= '0;
      walk_held_q     <= '0;
      walker_credit_q <= 1'b0;
    end else begin
      if (stage_valid_q && walk_held_q != WALK_CR_W'(WALK_PURGE_Q)) begin
        walk_dseq_q[walk_head_q + $bits(walk_head_q)'(walk_held_q)] <= stage_q.dseq;
        walk_last_q[walk_head_q + $bits(walk_head_q)'(walk_held_q)] <= stage_q.last;
      end
      if (walk_pop) begin
        walk_head_q <= walk_head_q + 1'b1;
      end
      walk_held_q     <= walk_held_q + WALK_CR_W'(stage_valid_q) - WALK_CR_W'(walk_pop);
      walker_credit_q <= walk_pop;
    end
  end

  // The stage never meets a full queue, and every credit is in exactly one
  // place: the distributor, the stage, a FIFO or on its way back.
  always_comb begin
    no_overrun = !(stage_valid_q && walk_held_q == WALK_CR_W'(WALK_PURGE_Q));
    credits_kept = 32'(u_dist.walker_credit_q) + 32'(stage_valid_q) + 32'(walk_held_q) +
                   32'(walker_credit_q) == WALK_PURGE_Q;
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (stage_valid_q && stage_targets_q[h] && agent_held_q[h] == AGENT_CR_W'(AGENT_FIFO)) begin
        no_overrun = 1'b0;
      end
      if (32'(u_dist.agent_credit_q[h]) + 32'(stage_valid_q && stage_targets_q[h]) +
          32'(agent_held_q[h]) + 32'(agent_credit_back_q[h]) + 32'(agent_credit_q[h]) !=
          AGENT_FIFO) begin
        credits_kept = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Agents ack their requests in dispatch order, after the walker
  // ---------------------------------------------------------------------------

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_agent
    assign ack_valid[h]   = ack_pick_i[h] && agent_count_q[h] != '0
                            && pt_dseq_le(agent_dseq_q[h][agent_head_q[h]], walker_done_q);
    assign ack[h]         = '{slot: SLOT_W'(agent_slot_q[h][agent_head_q[h]]),
                              dseq: agent_dseq_q[h][agent_head_q[h]], skipped: ack_skip_i[h]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        agent_slot_q[h]  <= '0;
        agent_dseq_q[h]  <= '0;
        agent_head_q[h]  <= '0;
        agent_count_q[h] <= '0;
      end else begin
        if (disp_first && disp_targets[h] && agent_count_q[h] < 3'(QUEUE)) begin
          agent_slot_q[h][2'(agent_head_q[h] + agent_count_q[h])] <= disp.slot[0];
          agent_dseq_q[h][2'(agent_head_q[h] + agent_count_q[h])] <= disp.dseq;
        end
        if (ack_valid[h]) begin
          agent_head_q[h] <= agent_head_q[h] + 1'b1;
        end
        agent_count_q[h] <= agent_count_q[h] +
                            3'(disp_first && disp_targets[h] && agent_count_q[h] < 3'(QUEUE)) -
                            3'(ack_valid[h]);
      end
    end
  end

  // Walker passes requests in order, never one whose last action is still
  // to come
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_dseq_q  <= '0;
      walker_done_q <= '0;
    end else begin
      if (walk_pop && walk_last_q[walk_head_q]) begin
        whole_dseq_q <= walk_dseq_q[walk_head_q];
      end
      if (walker_step_i && walker_done_q != whole_dseq_q) begin
        walker_done_q <= walker_done_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One tracker per slot toward cluster 1, answered only while held
  // ---------------------------------------------------------------------------

  assign take_valid = take_pick_i && rmt_pend[take_slot_i][REMOTE] && !held_q[take_slot_i];
  assign res_valid  = res_pick_i && held_q[res_slot_i];
  assign res_seq    = SEQ_W'(held_seq_q[res_slot_i]);

  always_comb begin
    res_word = '0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (model_remote_q[res_slot_i][h]) begin
        res_word[2*h+:2] = res_skip_i[h] ? 2'd2 : 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write responses, in issue order because every write uses one AXI ID
  // ---------------------------------------------------------------------------
  logic [SD_WR_BUDGET-1:0][SD_WR_TAG_W-1:0] wr_tag_q;
  logic [SD_WR_BUDGET-1:0]                  wr_slot_q;
  logic [1:0]                               wr_head_q;
  logic [2:0]                               wr_count_q;

  assign wr_ready  = wr_ready_i && wr_count_q < 3'(SD_WR_BUDGET);
  assign rsp_valid = rsp_pick_i && wr_count_q != '0;
  assign rsp_tag   = wr_tag_q[wr_head_q];
  assign rsp_slot  = wr_slot_q[wr_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_tag_q   <= '0;
      wr_slot_q  <= '0;
      wr_head_q  <= '0;
      wr_count_q <= '0;
    end else begin
      if (wr_taken) begin
        wr_tag_q[2'(wr_head_q + wr_count_q)]  <= wr.tag;
        wr_slot_q[2'(wr_head_q + wr_count_q)] <= wr_slot;
      end
      if (rsp_valid) begin
        wr_head_q <= wr_head_q + 1'b1;
      end
      wr_count_q <= wr_count_q + 3'(wr_taken) - 3'(rsp_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of the two slots
  // ---------------------------------------------------------------------------


  assign handoff   = rq_valid_q && rq_ready;
  assign wr_taken  = wr_valid && wr_ready;
  assign wr_slot   = wr.addr[8];
  assign wr_status = wr.addr[7:0] == 8'(SD_STATUS_OFS);
  assign wr_record = wr.addr[7:0] == 8'(SD_COMPL_OFS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q         <= '0;
      model_seq_q      <= '0;
      model_local_q    <= '0;
      model_remote_q   <= '0;
      model_sent_q     <= '0;
      model_dseq_q     <= '0;
      model_status_q   <= '0;
      model_offline_q  <= '0;
      model_rstatus_q  <= '0;
      model_age_q      <= '0;
      status_written_q <= '0;
      record_written_q <= '0;
      model_rsp_q      <= '0;
      model_wr_err_q   <= '0;
      held_q           <= '0;
      held_seq_q       <= '0;
      written_done_q    <= '0;
      written_skipped_q <= '0;
      written_timeout_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (active_q[s] && model_age_q[s] != '1) begin
          model_age_q[s] <= model_age_q[s] + 1'b1;
        end
      end

      if (handoff) begin
        active_q[rq_q.slot[0]]         <= 1'b1;
        model_seq_q[rq_q.slot[0]]      <= rq_q.seq[1:0];
        model_local_q[rq_q.slot[0]]    <= rq_q.targets[1:0];
        model_remote_q[rq_q.slot[0]]   <= rq_q.targets[17:16];
        model_sent_q[rq_q.slot[0]]     <= 1'b0;
        model_status_q[rq_q.slot[0]]   <= '0;
        model_offline_q[rq_q.slot[0]]  <= '0;
        model_rstatus_q[rq_q.slot[0]]  <= '0;
        model_age_q[rq_q.slot[0]]      <= '0;
        status_written_q[rq_q.slot[0]] <= 1'b0;
        record_written_q[rq_q.slot[0]] <= 1'b0;
        model_rsp_q[rq_q.slot[0]]      <= '0;
        model_wr_err_q[rq_q.slot[0]]   <= 1'b0;
      end

      // Offline targets are skipped when the first action goes out
      if (disp_first) begin
        model_sent_q[disp.slot[0]] <= 1'b1;
        model_dseq_q[disp.slot[0]] <= disp.dseq;
        for (int h = 0; h < NUM_HARTS; h++) begin
          if (model_local_q[disp.slot[0]][h] && !disp_targets[h]) begin
            model_status_q[disp.slot[0]][h]  <= ST_SKIPPED;
            model_offline_q[disp.slot[0]][h] <= 1'b1;
          end
        end
      end

      // The first ack of a hart for the live request counts
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (ack_valid[h] && active_q[ack[h].slot[0]] && model_sent_q[ack[h].slot[0]]
            && model_dseq_q[ack[h].slot[0]] == ack[h].dseq
            && model_status_q[ack[h].slot[0]][h] == ST_NONE) begin
          model_status_q[ack[h].slot[0]][h] <= ack[h].skipped ? ST_SKIPPED : ST_DONE;
        end
      end

      if (take_valid && take_ready) begin
        held_q[take_slot_i]     <= 1'b1;
        held_seq_q[take_slot_i] <= model_seq_q[take_slot_i];
      end
      if (res_valid && res_ready) begin
        held_q[res_slot_i] <= 1'b0;
        if (active_q[res_slot_i] && held_seq_q[res_slot_i] == model_seq_q[res_slot_i]
            && model_rstatus_q[res_slot_i] == '0) begin
          for (int h = 0; h < NUM_HARTS; h++) begin
            model_rstatus_q[res_slot_i][h] <= res_word[2*h+:2];
          end
        end
      end
      if (cancel_valid) begin
        held_q[cancel_slot[0]] <= 1'b0;
      end

      if (wr_taken && wr_status) begin
        status_written_q[wr_slot]  <= 1'b1;
        written_done_q[wr_slot]    <= count_done;
        written_skipped_q[wr_slot] <= count_skipped;
        written_timeout_q[wr_slot] <= count_timeout;
      end
      if (wr_taken && wr_record) begin
        record_written_q[wr_slot] <= 1'b1;
      end
      if (rsp_valid) begin
        model_rsp_q[rsp_slot]    <= model_rsp_q[rsp_slot] + 1'b1;
        model_wr_err_q[rsp_slot] <= model_wr_err_q[rsp_slot] | rsp_err_i;
      end

      if (done_valid) begin
        active_q[done_slot[0]] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected status of one target, given the ack the model took for it
  // ---------------------------------------------------------------------------
  function automatic logic status_fits(input logic targeted, input logic offline,
                                       input logic [1:0] seen, input logic [1:0] written,
                                       input logic aged);
    if (!targeted) begin
      return written == ST_NONE;
    end
    // A timeout may overtake an ack still on its way
    if (seen == ST_NONE) begin
      return written == ST_TIMEOUT && aged;
    end
    return written == seen || (written == ST_TIMEOUT && aged && !offline);
  endfunction

  logic                           ws;
  logic [2*AXI_DATA_W-1:0]        vector;
  logic                           aged;
  logic [2*AXI_DATA_W-1:0]        expected_zero;

  assign ws     = wr_slot;
  assign vector = wr.data;
  assign aged   = model_age_q[ws] >= AGE_W'(TIMEOUT);

  always_comb begin
    expected_zero = vector;
    expected_zero[3:0]   = '0;
    expected_zero[35:32] = '0;
    count_done    = '0;
    count_skipped = '0;
    count_timeout = '0;
    for (int t = 0; t < 4; t++) begin
      logic [1:0] v;
      v = t < 2 ? vector[2*t+:2] : vector[32+2*(t-2)+:2];
      count_done    += 3'(v == ST_DONE);
      count_skipped += 3'(v == ST_SKIPPED);
      count_timeout += 3'(v == ST_TIMEOUT);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic write_known;
  logic status_once;
  logic record_after_status;
  logic status_fields;
  logic record_fields;
  logic done_once;
  logic targets_online;

  always_comb begin
    write_known = !wr_valid || (active_q[ws] && (wr_status || wr_record)
                                && wr.addr[PA_W-1:10] == '0 && wr.addr[9]);
    status_once         = !(wr_taken && wr_status && status_written_q[ws]);
    record_after_status = !(wr_taken && wr_record && (record_written_q[ws] || !status_written_q[ws]));

    status_fields = 1'b1;
    if (wr_valid && wr_status) begin
      if (expected_zero != '0 || !wr.beats_m1) begin
        status_fields = 1'b0;
      end
      for (int h = 0; h < 2; h++) begin
        if (!status_fits(model_local_q[ws][h], model_offline_q[ws][h], model_status_q[ws][h],
                         vector[2*h+:2], aged)
            || !status_fits(model_remote_q[ws][h], 1'b0, model_rstatus_q[ws][h],
                            vector[32+2*h+:2], aged)) begin
          status_fields = 1'b0;
        end
      end
    end

    // The record agrees with its sequence number and carries the valid bit
    // The record carries the number, the valid bit and the tallies of the
    // status vector written before it
    record_fields = !(wr_valid && wr_record)
                    || (wr.data[15:0] == SEQ_W'(model_seq_q[ws]) && wr.data[16] && !wr.beats_m1
                        && wr.data[39:32] == 8'(written_done_q[ws])
                        && wr.data[47:40] == 8'(written_skipped_q[ws])
                        && wr.data[55:48] == 8'(written_timeout_q[ws]));

    // Released on the second write response, in that cycle or later
    done_once = !done_valid
                || (active_q[done_slot[0]] && done_slot[SLOT_W-1:1] == '0
                    && record_written_q[done_slot[0]]
                    && (model_rsp_q[done_slot[0]] == 2'd2
                        || (model_rsp_q[done_slot[0]] == 2'd1 && rsp_valid
                            && rsp_slot == done_slot[0])));

    targets_online = !disp_first
                     || disp_targets == (model_local_q[disp.slot[0]] & ~offline_i);
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && started_q) begin
      assert (write_known);
      assert (status_once);
      assert (record_after_status);
      assert (status_fields);
      assert (record_fields);
      assert (done_once);
      assert (targets_online);
      assert (no_overrun);
      assert (credits_kept);
    end
  end
`else
  `PT_ASSERT(dist_write_known, write_known)
  `PT_ASSERT(dist_status_once, status_once)
  `PT_ASSERT(dist_record_after_status, record_after_status)
  `PT_ASSERT(dist_status_fields, status_fields)
  `PT_ASSERT(dist_record_fields, record_fields)
  `PT_ASSERT(dist_done_once, done_once)
  `PT_ASSERT(dist_targets_online, targets_online)
  `PT_ASSERT(dist_no_overrun, no_overrun)
  `PT_ASSERT(dist_credits_kept, credits_kept)

`endif
endmodule
