// =============================================================================
// pt_l1tlb_wait.sv : L1 wait buffer and replay order
// =============================================================================

`include "pt_assert.svh"

module pt_l1tlb_wait
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests leaving stage 2 without an answer. Every stage 2 request
    // loads the fields of its slot, which is idle while the request is in the
    // pipeline, and one that is not put has been answered.
    input logic                          put_load_i,
    input logic                          put_valid_i,
    input pt_xlate_req_t                 put_req_i,
    input pt_wctx_t                      put_ctx_i,
    input logic                          put_wait_fill_i,
    input logic                          put_wait_entry_i,
    input logic                          put_fault_i,
    input logic          [MISS_ID_W-1:0] put_miss_id_i,

    // Live answer for a miss entry
    input logic                           answer_valid_i,
    input logic           [MISS_ID_W-1:0] answer_id_i,
    input pt_result_e                     answer_result_i,
    input pt_fault_info_t                 answer_fault_i,
    input logic           [    TAG_W-1:0] owner_tag_i,
    input logic                           owner_done_i,
    input logic                           answer_walk_i,
    input logic                           wake_i,
    input logic           [L1_MISSES-1:0] miss_busy_i,
    // Request of every miss entry; only the access and its permission context
    // are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input pt_miss_req_t   [L1_MISSES-1:0] miss_req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Miss entry allocation in stage 2, oldest waiter first
    input  logic             alloc_replay_i,
    input  logic [TAG_W-1:0] alloc_tag_i,
    output logic             alloc_block_o,

    // Replay into stage 1, taken whenever valid
    output logic          replay_valid_o,
    output pt_xlate_req_t replay_req_o,
    output pt_wctx_t      replay_ctx_o,
    output logic          replay_fault_o,
    output logic          replay_walk_o,

    // Fault record of the request in stage 2
    input  logic           [TAG_W-1:0] record_tag_i,
    output pt_fault_info_t             record_o
);

  // Slot states; a slot is IDLE while its request is in the pipeline or done
  // verilog_format: off
  localparam logic [2:0] SLOT_IDLE       = 3'd0;
  localparam logic [2:0] SLOT_WAIT_FILL  = 3'd1;
  localparam logic [2:0] SLOT_WAIT_ENTRY = 3'd2;
  localparam logic [2:0] SLOT_READY      = 3'd3;
  localparam logic [2:0] SLOT_FAULT      = 3'd4;
  // verilog_format: on

  logic           [L1_TAGS-1:0][          2:0] state_q;
  logic           [L1_TAGS-1:0][          2:0] state_d;
  logic           [L1_TAGS-1:0][MISS_ID_W-1:0] miss_id_q;
  pt_xlate_req_t  [L1_TAGS-1:0]                req_q;
  pt_wctx_t       [L1_TAGS-1:0]                ctx_q;
  pt_fault_info_t [L1_TAGS-1:0]                record_q;
  logic           [L1_TAGS-1:0][  L1_TAGS-1:0] older_q;

  logic           [L1_TAGS-1:0]                walk_q;
  logic           [L1_TAGS-1:0]                entry_wait_q;
  logic           [L1_TAGS-1:0]                entry_wait_d;
  logic           [L1_TAGS-1:0]                older_than_alloc;
  logic                                        entry_wait_end;
  logic                                        wake;

  logic           [L1_TAGS-1:0]                candidate;
  logic           [L1_TAGS-1:0]                oldest;
  logic           [L1_TAGS-1:0]                takes_fault;
  logic           [L1_TAGS-1:0]                takes_walk;
  logic           [L1_TAGS-1:0]                waiter;

  // ---------------------------------------------------------------------------
  // Replay pick: the oldest slot that can go back into the pipeline
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned slot = 0; slot < L1_TAGS; slot++) begin
      candidate[slot] = state_q[slot] == SLOT_READY || state_q[slot] == SLOT_FAULT;
    end
    for (int unsigned slot = 0; slot < L1_TAGS; slot++) begin
      logic beaten;
      beaten = 1'b0;
      for (int unsigned other = 0; other < L1_TAGS; other++) begin
        beaten |= candidate[other] && older_q[other][slot];
      end
      oldest[slot] = candidate[slot] && !beaten;
    end
  end

  // The pick is registered, so the oldest-first choice and the slot mux stay
  // off the stage 1 compare. A picked slot is idle while its request waits in
  // the register.
  pt_xlate_req_t pick_req;
  pt_wctx_t      pick_ctx;
  logic          pick_fault;
  logic          pick_walk;
  logic          pick_valid_q;
  pt_xlate_req_t pick_req_q;
  pt_wctx_t      pick_ctx_q;
  logic          pick_fault_q;
  logic          pick_walk_q;

  always_comb begin
    pick_req   = '0;
    pick_ctx   = '0;
    pick_fault = 1'b0;
    pick_walk  = 1'b0;
    for (int unsigned slot = 0; slot < L1_TAGS; slot++) begin
      pick_req |= oldest[slot] ? req_q[slot] : '0;
      pick_ctx |= oldest[slot] ? ctx_q[slot] : '0;
      pick_fault |= oldest[slot] && state_q[slot] == SLOT_FAULT;
      pick_walk |= oldest[slot] && walk_q[slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= candidate != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (candidate != '0) begin
      pick_req_q   <= pick_req;
      pick_ctx_q   <= pick_ctx;
      pick_fault_q <= pick_fault;
      pick_walk_q  <= pick_walk;
    end
  end

  assign replay_valid_o = pick_valid_q;
  assign replay_req_o   = pick_req_q;
  assign replay_ctx_o   = pick_ctx_q;
  assign replay_fault_o = pick_fault_q;
  assign replay_walk_o  = pick_walk_q;
  assign record_o       = record_q[record_tag_i];

  // ---------------------------------------------------------------------------
  // Miss entry order
  // ---------------------------------------------------------------------------
  // A request that found every miss entry busy keeps its claim until it is
  // answered or waits on a fill. A younger miss may take a free entry only
  // when no older request holds a claim, so that a stream of new misses can
  // never take every freed entry ahead of it. A request entering from the
  // port is younger than every request in the buffer.
  always_comb begin
    for (int unsigned slot = 0; slot < L1_TAGS; slot++) begin
      older_than_alloc[slot] = alloc_replay_i ? older_q[slot][alloc_tag_i] : 1'b1;
    end
  end

  assign alloc_block_o = (entry_wait_q & older_than_alloc) != '0;

  // Only a stage 2 request can hold a claim, because the owner of a miss
  // entry, the one request answered from a fill, took its entry without one.
  // The claim therefore follows the stage 2 request alone, and the answer
  // strobe stays off it.
  always_comb begin
    entry_wait_d = entry_wait_q;
    if (put_load_i) begin
      entry_wait_d[put_req_i.tag] = put_wait_entry_i;
    end
  end

  // A claim that ends without taking an entry may leave a free entry behind
  // for requests that were held back, so they are woken as by a fill
  assign entry_wait_end = put_load_i && !put_wait_entry_i && entry_wait_q[put_req_i.tag];
  assign wake           = wake_i || entry_wait_end;

  // ---------------------------------------------------------------------------
  // Answer: every waiter of the entry replays, takes the fault or is done
  // ---------------------------------------------------------------------------
  // A fault that depends on the access goes only to waiters that would have
  // walked the same way, so the permission bits of the context must match too.
  // Each slot compares with the entry it waits on, from registers, so the
  // answer's id does not select the owner's fields first.
  always_comb begin
    for (int unsigned slot = 0; slot < L1_TAGS; slot++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      pt_miss_req_t owner;
      /* verilator lint_on UNUSEDSIGNAL */
      logic         same_walk;
      owner = miss_req_i[miss_id_q[slot]];
      same_walk = req_q[slot].access == owner.access
               && req_q[slot].priv_u == owner.priv_u
               && req_q[slot].hlvx == owner.hlvx
               && ctx_q[slot].sum == owner.ctx.sum
               && ctx_q[slot].mxr == owner.ctx.mxr
               && ctx_q[slot].g_mxr == owner.ctx.g_mxr
               && ctx_q[slot].adue == owner.ctx.adue
               && ctx_q[slot].g_adue == owner.ctx.g_adue;
      waiter[slot] = answer_valid_i && state_q[slot] == SLOT_WAIT_FILL
                  && miss_id_q[slot] == answer_id_i;
      takes_fault[slot] = waiter[slot] && answer_result_i == RES_FAULT
                       && (!answer_fault_i.dep || same_walk);
      takes_walk[slot]  = waiter[slot] && answer_walk_i && same_walk;
    end
  end

  always_comb begin
    state_d = state_q;
    for (int unsigned slot = 0; slot < L1_TAGS; slot++) begin
      if (oldest[slot]) begin
        state_d[slot] = SLOT_IDLE;
      end
      if (waiter[slot]) begin
        if (owner_done_i && owner_tag_i == TAG_W'(slot)) begin
          state_d[slot] = SLOT_IDLE;
        end else if (takes_fault[slot]) begin
          state_d[slot] = SLOT_FAULT;
        end else begin
          state_d[slot] = SLOT_READY;
        end
      end
      if (wake && state_q[slot] == SLOT_WAIT_ENTRY) begin
        state_d[slot] = SLOT_READY;
      end
    end

    if (put_valid_i) begin
      if (put_wait_fill_i) begin
        state_d[put_req_i.tag] = SLOT_WAIT_FILL;
      end else if (put_wait_entry_i) begin
        state_d[put_req_i.tag] = SLOT_WAIT_ENTRY;
      end else if (put_fault_i) begin
        state_d[put_req_i.tag] = SLOT_FAULT;
      end else begin
        state_d[put_req_i.tag] = SLOT_READY;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '0;
      older_q      <= '0;
      entry_wait_q <= '0;
    end else begin
      state_q      <= state_d;
      entry_wait_q <= entry_wait_d;
      // Every stage 2 request becomes the youngest, so the late put strobe
      // stays off the order. A request that was answered leaves its slot idle,
      // and its place in the order is set again when it is next put.
      if (put_load_i) begin
        for (int unsigned slot = 0; slot < L1_TAGS; slot++) begin
          older_q[put_req_i.tag][slot] <= 1'b0;
          if (slot != int'(put_req_i.tag)) begin
            older_q[slot][put_req_i.tag] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk marks
  // ---------------------------------------------------------------------------
  // A leaf that the owner of its miss entry must walk sends every waiter of
  // the same walk back as a must-walk miss. The L1 entry cannot carry this,
  // because the leaf is not written for a miss entry whose context is gone or
  // while a purge compares, and a plain miss would then take the same leaf
  // from the L2 for ever. The mark ends when the request waits on a miss
  // entry again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= '0;
    end else begin
      if (put_valid_i && put_wait_fill_i) begin
        walk_q[put_req_i.tag] <= 1'b0;
      end
      for (int unsigned slot = 0; slot < L1_TAGS; slot++) begin
        if (takes_walk[slot]) begin
          walk_q[slot] <= 1'b1;
        end
      end
    end
  end

  // The fields load with every stage 2 request, so the late put strobe drives
  // only the slot states. A waiting slot loads the fault field whenever the
  // answer port names its entry, valid or not, because the record is read
  // only in the fault state. Its wide enable then stays off the answer's
  // valid and fault choice.
  always_ff @(posedge clk_i) begin
    if (put_load_i) begin
      req_q[put_req_i.tag]     <= put_req_i;
      ctx_q[put_req_i.tag]     <= put_ctx_i;
      miss_id_q[put_req_i.tag] <= put_miss_id_i;
    end
    for (int unsigned slot = 0; slot < L1_TAGS; slot++) begin
      if (state_q[slot] == SLOT_WAIT_FILL && miss_id_q[slot] == answer_id_i) begin
        record_q[slot] <= answer_fault_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef PT_ASSERTIONS_ON
  logic linked;

  always_comb begin
    linked = 1'b1;
    for (int unsigned slot = 0; slot < L1_TAGS; slot++) begin
      if (state_q[slot] == SLOT_WAIT_FILL) begin
        linked &= miss_busy_i[miss_id_q[slot]];
      end
    end
  end
`endif

  `PT_ASSERT(wait_put_idle, put_valid_i |-> state_q[put_req_i.tag] == SLOT_IDLE)
  `PT_ASSERT(wait_put_loaded, put_valid_i |-> put_load_i)
  `PT_ASSERT(wait_load_idle, put_load_i |-> state_q[put_req_i.tag] == SLOT_IDLE)
  `PT_ASSERT(wait_put_not_replayed, put_valid_i |-> !oldest[put_req_i.tag])
  `PT_ASSERT(wait_put_one_state, put_valid_i |-> $onehot0({put_wait_fill_i, put_wait_entry_i,
                                                           put_fault_i}))
  `PT_ASSERT(wait_entry_put, put_wait_entry_i |-> put_valid_i && !wake_i)
  `PT_ASSERT(wait_owner_no_claim, answer_valid_i && owner_done_i |-> !entry_wait_q[owner_tag_i])
  `PT_ASSERT(wait_owner_waits, answer_valid_i && owner_done_i |-> waiter[owner_tag_i])
  `PT_ASSERT(wait_walk_not_done, put_load_i && !put_valid_i |-> !walk_q[put_req_i.tag])
  `PT_ASSERT(wait_linked_to_busy_miss, linked)
  `PT_ASSERT_ONEHOT0(wait_replay_onehot, oldest)
  `PT_ASSERT(wait_pick_taken, candidate != '0 |-> oldest != '0)
  `PT_ASSERT(wait_claim_end, entry_wait_end == ((entry_wait_q & ~entry_wait_d) != '0))

endmodule
