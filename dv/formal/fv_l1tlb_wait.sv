// =============================================================================
// fv_l1tlb_wait.sv : L1 wait buffer release and replay bound
// =============================================================================

`include "pt_assert.svh"

module fv_l1tlb_wait
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic                 clk_i,
  input logic                 rst_ni,

  // Requests leaving stage 2, legal only for a tag with an idle slot
  input logic                 put_offer_i,
  input logic [TAG_W-1:0]     put_tag_i,
  input logic [1:0]           put_kind_i,
  input logic [MISS_ID_W-1:0] put_miss_id_i,
  input logic [1:0]           put_access_i,

  // Answers, wake-ups and stage 2 events
  input logic                 answer_valid_i,
  input logic [MISS_ID_W-1:0] answer_id_i,
  input logic [1:0]           answer_result_i,
  input logic                 answer_dep_i,
  input logic                 answer_walk_i,
  input logic [1:0]           answer_access_i,
  input logic [TAG_W-1:0]     owner_tag_i,
  input logic                 owner_done_i,
  input logic                 wake_i,
  input logic [L1_MISSES-1:0] miss_busy_i,
  input logic                 alloc_replay_i,
  input logic [TAG_W-1:0]     alloc_tag_i,
  input logic                 done_valid_i,
  input logic [TAG_W-1:0]     done_tag_i,
  input logic [TAG_W-1:0]     record_tag_i
);
  // Replays leave one per cycle, oldest first, so a ready slot waits for at
  // most every other slot
  localparam int unsigned REPLAY_BOUND = L1_TAGS;

  localparam logic [2:0] IDLE       = 3'd0;
  localparam logic [2:0] WAIT_FILL  = 3'd1;
  localparam logic [2:0] WAIT_ENTRY = 3'd2;
  localparam logic [2:0] READY      = 3'd3;
  localparam logic [2:0] FAULT      = 3'd4;

  // ---------------------------------------------------------------------------
  // Legal stimulus
  // ---------------------------------------------------------------------------
  logic [L1_TAGS-1:0][2:0] slot_state;
  logic                    put_load;
  logic                    put_valid;
  pt_xlate_req_t           put_req;
  pt_result_e              answer_result;
  pt_fault_info_t          answer_fault;
  pt_miss_req_t [L1_MISSES-1:0] miss_req;
  logic                    answer_valid;
  logic [L1_MISSES-1:0]    miss_busy;
  logic                    owner_done;
  logic                    s2_answered;
  logic                    wake;
  logic                    put_wait_fill;
  logic                    put_wait_entry;

  // Every stage 2 request loads its idle slot, and one that is not put has
  // been answered, as done_valid_i chooses. A marked request replays as a
  // must-walk miss, which stage 2 never answers from the array. One that
  // joins an entry answered in the same cycle is put as ready (hazard table
  // of the L1), never as waiting for it, and a request waits for a free entry
  // only in a cycle with no wake-up, as stage 2 puts it only without a fill
  // answer.
  assign put_load       = put_offer_i && slot_state[put_tag_i] == IDLE;
  assign s2_answered    = done_valid_i && done_tag_i == put_tag_i && !u_wait.walk_q[put_tag_i];
  assign put_valid      = put_load && !s2_answered;
  assign put_wait_fill  = put_kind_i == 2'd1 && !(answer_valid && put_miss_id_i == answer_id_i);
  assign wake           = wake_i || answer_valid;
  assign put_wait_entry = put_valid && put_kind_i == 2'd2 && !wake;
  assign answer_result  = answer_result_i == 2'd3 ? RES_LEAF : pt_result_e'(answer_result_i);
  assign answer_valid   = answer_valid_i && miss_busy[answer_id_i];

  // A miss entry stays busy while a request waits for it, and the owner of
  // an answered entry is one of its waiters and holds no claim on a free
  // entry
  always_comb begin
    miss_busy = miss_busy_i;
    for (int t = 0; t < L1_TAGS; t++) begin
      if (slot_state[t] == WAIT_FILL) begin
        miss_busy[u_wait.miss_id_q[t]] = 1'b1;
      end
    end
  end

  assign owner_done = owner_done_i && slot_state[owner_tag_i] == WAIT_FILL
                      && u_wait.miss_id_q[owner_tag_i] == answer_id_i
                      && !u_wait.entry_wait_q[owner_tag_i];

  always_comb begin
    put_req               = '0;
    put_req.tag           = put_tag_i;
    put_req.access        = pt_access_e'(put_access_i);
    answer_fault          = '0;
    answer_fault.dep      = answer_dep_i;
    answer_fault.access   = pt_access_e'(answer_access_i);
    // Only the answered entry's request is compared
    miss_req              = '0;
    for (int id = 0; id < L1_MISSES; id++) begin
      miss_req[id].access = pt_access_e'(answer_access_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic           alloc_block;
  logic           replay_valid;
  pt_xlate_req_t  replay_req;
  pt_wctx_t       replay_ctx;
  logic           replay_fault;
  logic           replay_walk;
  pt_fault_info_t record;

  pt_l1tlb_wait u_wait (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .put_load_i       (put_load),
    .put_valid_i      (put_valid),
    .put_req_i        (put_req),
    .put_ctx_i        ('0),
    .put_wait_fill_i  (put_wait_fill),
    .put_wait_entry_i (put_wait_entry),
    .put_fault_i      (put_kind_i == 2'd3),
    .put_miss_id_i    (put_miss_id_i),
    .answer_valid_i   (answer_valid),
    .answer_id_i      (answer_id_i),
    .answer_result_i  (answer_result),
    .answer_fault_i   (answer_fault),
    .answer_walk_i    (answer_walk_i && answer_valid && answer_result == RES_LEAF && !owner_done),
    .owner_tag_i      (owner_tag_i),
    .owner_done_i     (owner_done),
    .wake_i           (wake),
    .miss_busy_i      (miss_busy),
    .miss_req_i       (miss_req),
    .alloc_replay_i   (alloc_replay_i),
    .alloc_tag_i      (alloc_tag_i),
    .alloc_block_o    (alloc_block),
    .replay_valid_o   (replay_valid),
    .replay_req_o     (replay_req),
    .replay_ctx_o     (replay_ctx),
    .replay_fault_o   (replay_fault),
    .replay_walk_o    (replay_walk),
    .record_tag_i     (record_tag_i),
    .record_o         (record)
  );

  for (genvar t = 0; t < L1_TAGS; t++) begin : g_view
    assign slot_state[t] = u_wait.state_q[t];
  end

  // ---------------------------------------------------------------------------
  // Cycles each slot has been ready to replay, and the entry answered in
  // the previous cycle
  // ---------------------------------------------------------------------------
  logic [L1_TAGS-1:0][3:0] ready_age_q;
  logic [L1_TAGS-1:0]      was_ready_q;
  logic                    released_q;
  logic [MISS_ID_W-1:0]    released_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_age_q   <= '0;
      was_ready_q   <= '0;
      released_q    <= 1'b0;
      released_id_q <= '0;
    end else begin
      for (int t = 0; t < L1_TAGS; t++) begin
        was_ready_q[t] <= slot_state[t] == READY || slot_state[t] == FAULT;
        if ((slot_state[t] == READY || slot_state[t] == FAULT)
            && !(replay_valid && replay_req.tag == TAG_W'(t))) begin
          ready_age_q[t] <= ready_age_q[t] + 1'b1;
        end else begin
          ready_age_q[t] <= '0;
        end
      end
      released_q    <= answer_valid && answer_result != RES_RETRY;
      released_id_q <= answer_id_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic replay_in_time;
  logic released_after_answer;
  logic replay_from_waiting;

  always_comb begin
    replay_in_time        = 1'b1;
    released_after_answer = 1'b1;
    for (int t = 0; t < L1_TAGS; t++) begin
      if (ready_age_q[t] >= 4'(REPLAY_BOUND)) begin
        replay_in_time = 1'b0;
      end
      if (released_q && slot_state[t] == WAIT_FILL && u_wait.miss_id_q[t] == released_id_q) begin
        released_after_answer = 1'b0;
      end
    end
    // The replay leaves a register, one cycle after its slot was picked
    replay_from_waiting = !replay_valid || was_ready_q[replay_req.tag];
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
`ifdef CHECK_BOUND
      assert (replay_in_time);
`else
      assert (released_after_answer);
      assert (replay_from_waiting);
`endif
    end
  end
`else
  `PT_ASSERT(wait_replay_in_time, replay_in_time)
  `PT_ASSERT(wait_released_after_answer, released_after_answer)
  `PT_ASSERT(wait_replay_from_waiting, replay_from_waiting)

  // A request released by its entry's answer is replayed or answered within
  // the bound
  for (genvar t = 0; t < L1_TAGS; t++) begin : g_released
    wait_released: assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_valid && answer_result != RES_RETRY && slot_state[t] == WAIT_FILL
      && u_wait.miss_id_q[t] == answer_id_i
      |-> ##[1:REPLAY_BOUND + 1] (replay_valid && replay_req.tag == TAG_W'(t)
                                  || slot_state[t] == IDLE))
      else $error("[%m] waiting request %0d neither replayed nor answered", t);
  end
`endif
endmodule
