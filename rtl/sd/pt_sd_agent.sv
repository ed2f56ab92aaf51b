// =============================================================================
// pt_sd_agent.sv : per-hart shootdown recipient
// =============================================================================

`include "pt_assert.svh"

module pt_sd_agent
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which lint reads as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Online control
    input  logic online_i,
    output logic offline_o,

    // Dispatch stage and the credit back to pt_sd_dist
    input  logic                     disp_valid_i,
    input  pt_sd_disp_t              disp_i,
    input  logic                     disp_target_i,
    output logic                     disp_credit_o,
    input  logic        [DSEQ_W-1:0] last_dseq_i,
    input  logic        [DSEQ_W-1:0] walker_done_dseq_i,

    // Ack to pt_sd_dist
    output logic       ack_valid_o,
    output pt_sd_ack_t ack_o,

    // ITLB (0), DTLB (1) and L2 slice (2)
    output logic                            hold_o,
    output logic                            close_o,
    output logic                            epoch_bump_o,
    output logic                            flush_o,
    input  logic      [2:0]                 drained_i,
    input  logic      [2:0]                 busy_i,
    input  logic      [2:0]                 starving_i,
    output logic      [2:0]                 purge_valid_o,
    input  logic      [2:0]                 purge_ready_i,
    output pt_purge_t                       purge_o,
    input  logic      [2:0][AGENT_FIFO-1:0] purge_done_i
);

  // ===========================================================================
  // Types and sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned PTR_W   = PTAG_W + 1;
  localparam int unsigned TIMER_W = $clog2(WINDOW_LIMIT + 1);
  // verilog_format: on

  typedef logic [PTR_W-1:0] ptr_t;

  typedef enum logic [2:0] {
    MODE_ON     = 3'd0,
    MODE_GOING  = 3'd1,
    MODE_OFF    = 3'd2,
    MODE_SNAP   = 3'd3,
    MODE_COMING = 3'd4,
    MODE_WAIT   = 3'd5
  } mode_e;

  typedef enum logic [1:0] {
    WIN_IDLE   = 2'd0,
    WIN_SETTLE = 2'd1,
    WIN_DRAIN  = 2'd2,
    WIN_APPLY  = 2'd3
  } win_e;

  // Per-entry request identity and flags
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [DSEQ_W-1:0] dseq;
    logic              first;
    logic              last;
    logic              discard;
    logic              skip;
  } entry_t;

  `PT_STATIC_ASSERT(fifo_pow2, AGENT_FIFO == (1 << PTAG_W))
  `PT_STATIC_ASSERT(limit_fits, WINDOW_LIMIT > 1)

  // ===========================================================================
  // State
  // ===========================================================================

  mode_e                            mode_q;
  mode_e                            mode_d;
  win_e                             win_q;
  win_e                             win_d;

  entry_t     [AGENT_FIFO-1:0]      entry_q;
  pt_action_t [AGENT_FIFO-1:0]      action_q;
  logic       [AGENT_FIFO-1:0][2:0] done_q;

  ptr_t                             wr_q;
  ptr_t                             send_q;
  ptr_t                             rd_q;
  ptr_t                             win_end_q;
  logic                             admit_q;
  logic       [   TIMER_W-1:0]      timer_q;
  logic       [           2:0]      sent_q;
  logic                             skip_acc_q;
  logic       [    DSEQ_W-1:0]      snap_q;
  logic       [    DSEQ_W-1:0]      win_dseq_q;

  logic                             hold_q;
  logic                             bump_q;
  logic                             flush_q;
  logic                             offline_q;
  logic                             ack_valid_q;
  pt_sd_ack_t                       ack_q;
  ptr_t                             owed_q;
  logic                             credit_q;

  // ===========================================================================
  // Pointers and entry classes
  // ===========================================================================

  // The wrap bit only tells a full FIFO from an empty one
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [PTAG_W-1:0] index(input ptr_t ptr);
    return PTAG_W'(ptr);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  ptr_t                  count;
  ptr_t                  sent_span;
  ptr_t                  win_end;
  logic                  full;
  logic                  full_q;
  logic                  offline_mode;
  logic [AGENT_FIFO-1:0] live;
  logic [AGENT_FIFO-1:0] before_send;
  logic [AGENT_FIFO-1:0] outstanding;

  assign count        = wr_q - rd_q;
  assign sent_span    = send_q - rd_q;
  assign full         = full_q;
  assign offline_mode = mode_q == MODE_GOING || mode_q == MODE_OFF;

  // While admitting, the window reaches the write pointer
  assign win_end      = admit_q ? wr_q : win_end_q;

  always_comb begin
    for (int unsigned i = 0; i < AGENT_FIFO; i++) begin
      ptr_t offset;
      offset         = PTR_W'(i) - ptr_t'(index(rd_q));
      offset[PTAG_W] = 1'b0;
      live[i]        = offset < count;
      before_send[i] = offset < sent_span;
      outstanding[i] = live[i] && before_send[i] && !entry_q[i].discard && done_q[i] != 3'b111;
    end
  end

  // ===========================================================================
  // Dispatch intake
  // ===========================================================================
  // The distributor holds a credit for every free entry, so an action always
  // finds room. While going offline or offline, actions are taken and dropped.
  // Only the request identity is kept, and the later actions of a request
  // merge into its entry, so that the rest of a request cut by going offline
  // needs no room. A merged action returns its credit at once.

  logic              take;
  logic              merge;
  logic              pop;
  logic [PTAG_W-1:0] tail;

  assign tail  = index(wr_q - 1'b1);
  assign merge = offline_mode && !disp_i.first && count != '0 && !(count == PTR_W'(1) && pop);
  assign take  = disp_valid_i && disp_target_i;

  // ===========================================================================
  // Purge send
  // ===========================================================================
  // One entry is offered to all three arrays at a time. Each array takes it
  // when ready, and the pointer moves on once every array has it. Dropped
  // entries are stepped over between windows.

  logic              send_open;
  logic              send_skip;
  logic [       2:0] sent_now;
  logic              send_next;
  logic [PTAG_W-1:0] send_index;
  logic [PTAG_W-1:0] offer_index;
  pt_action_t        offer_q;

  assign send_index = index(send_q);

  assign send_open  = win_q == WIN_APPLY && send_q != win_end && !entry_q[send_index].discard;
  assign send_skip  = win_q == WIN_IDLE && send_q != wr_q && entry_q[send_index].discard;

  assign purge_valid_o = send_open ? ~sent_q : 3'b000;
  assign purge_o.tag    = send_index;
  assign purge_o.action = offer_q;

  assign sent_now  = sent_q | (purge_valid_o & purge_ready_i);
  assign send_next = (send_open && sent_now == 3'b111) || send_skip;

  // The offered action is read from the FIFO a cycle ahead and registered,
  // so that the arrays' range adds start at a flop rather than behind the
  // FIFO select. An action written into the entry that comes next is taken
  // from the dispatch bus.
  assign offer_index = index(send_next ? send_q + 1'b1 : send_q);

  always_ff @(posedge clk_i) begin
    if (take && !full && index(wr_q) == offer_index) begin
      offer_q <= disp_i.action;
    end else begin
      offer_q <= action_q[offer_index];
    end
  end

  // ===========================================================================
  // Retire and ack
  // ===========================================================================
  // Entries leave in dispatch order, one per cycle. The last action of a
  // request also waits for the walker, and a skipped request waits for the
  // flush as well.

  logic   [PTAG_W-1:0] head;
  entry_t              head_entry;
  logic                head_applied;
  logic                head_skipped;
  logic                walker_passed;

  assign head = index(rd_q);
  assign head_entry = entry_q[head];
  assign head_applied = head_entry.discard || done_q[head] == 3'b111;
  assign head_skipped = skip_acc_q || head_entry.skip || head_entry.discard;
  assign walker_passed = pt_dseq_le(head_entry.dseq, walker_done_dseq_i);

  assign pop = count != '0 && sent_span != '0 && head_applied &&
               (!head_entry.last || (walker_passed && !(head_skipped && mode_q == MODE_GOING)));

  // ===========================================================================
  // Window
  // ===========================================================================
  // The hold stays up until the walker has finished every request of the
  // window, so no walk started after the release can read a walk-cache entry
  // that the walker has yet to remove.

  logic win_work;
  logic win_walked;
  logic admit_stop;
  logic win_close;
  logic mode_open;
  logic going_now;
  ptr_t keep_end;

  assign mode_open = mode_q == MODE_ON || mode_q == MODE_WAIT || mode_q == MODE_SNAP ||
                     mode_q == MODE_COMING;
  // An action taken this cycle opens the window at once when nothing else
  // waits to be sent, which saves a cycle on an idle agent.
  assign win_work = send_q == wr_q ? take : !entry_q[send_index].discard;

  assign win_walked = pt_dseq_le(win_dseq_q, walker_done_dseq_i);
  assign win_close  = win_q == WIN_APPLY && send_q == win_end && sent_q == '0 &&
                      outstanding == '0 && win_walked;

  // Admission ends on a request boundary, so that a request never spans two
  // windows and every request applied under a hold is finished by the walker
  // before that hold is released.
  assign admit_stop = timer_q == TIMER_W'(WINDOW_LIMIT - 1) &&
                      (take ? disp_i.last : (count == '0 || entry_q[tail].last));

  // Entries not yet offered to any array are dropped when going offline. An
  // entry on offer stays, since its valid must be held until taken.
  assign going_now = mode_open && !online_i;
  assign keep_end = (send_open || sent_q != '0) ? send_q + 1'b1 : send_q;

  always_comb begin
    win_d = win_q;
    unique case (win_q)
      WIN_IDLE: begin
        if (mode_open && !going_now && win_work && starving_i == '0) begin
          win_d = WIN_SETTLE;
        end
      end
      // The arrays see the hold from this cycle, so drained is trusted from
      // the next one.
      WIN_SETTLE: win_d = WIN_DRAIN;
      WIN_DRAIN: begin
        if (drained_i == 3'b111) begin
          win_d = WIN_APPLY;
        end
      end
      WIN_APPLY: begin
        if (win_close) begin
          win_d = WIN_IDLE;
        end
      end
      default: win_d = WIN_IDLE;
    endcase
  end

  // ===========================================================================
  // Offline and online
  // ===========================================================================

  logic flush_go;

  assign flush_go = mode_q == MODE_GOING && win_q == WIN_IDLE && busy_i == '0;

  always_comb begin
    mode_d = mode_q;
    unique case (mode_q)
      MODE_ON, MODE_WAIT, MODE_SNAP, MODE_COMING: begin
        if (!online_i) begin
          mode_d = MODE_GOING;
        end else if (mode_q == MODE_WAIT) begin
          mode_d = MODE_SNAP;
        end else if (mode_q == MODE_SNAP) begin
          mode_d = MODE_COMING;
        end else if (mode_q == MODE_COMING && pt_dseq_le(snap_q, walker_done_dseq_i)) begin
          mode_d = MODE_ON;
        end
      end
      MODE_GOING: begin
        if (flush_go) begin
          mode_d = MODE_OFF;
        end
      end
      MODE_OFF: begin
        if (online_i && offline_q) begin
          mode_d = MODE_WAIT;
        end
      end
      default: mode_d = MODE_OFF;
    endcase
  end

  // ===========================================================================
  // Control registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q     <= MODE_ON;
      win_q      <= WIN_IDLE;
      hold_q     <= 1'b0;
      bump_q     <= 1'b0;
      flush_q    <= 1'b0;
      offline_q  <= 1'b0;
      snap_q     <= '0;
      admit_q    <= 1'b0;
      timer_q    <= '0;
      win_end_q  <= '0;
      win_dseq_q <= '0;
    end else begin
      mode_q <= mode_d;
      win_q <= win_d;
      bump_q <= win_q == WIN_IDLE && win_d == WIN_SETTLE;
      flush_q <= flush_go;

      // The hold is dropped while going offline once no window is open, so
      // that accepted requests can finish their lookups, walks and stale
      // retries. Only close_o keeps new hart requests out in that phase.
      hold_q  <= win_d != WIN_IDLE || mode_d == MODE_OFF || mode_d == MODE_WAIT ||
                 mode_d == MODE_SNAP || mode_d == MODE_COMING;

      // offline_o follows the flush by one cycle and falls when the hart is
      // taken back. The snapshot is taken two cycles later, because last_dseq
      // reaches the agent through the dispatch stage. By then it counts the
      // last request dispatched against offline_o high.
      if (flush_q) begin
        offline_q <= 1'b1;
      end else if (mode_q == MODE_OFF && mode_d == MODE_WAIT) begin
        offline_q <= 1'b0;
      end
      if (mode_q == MODE_SNAP) begin
        snap_q <= last_dseq_i;
      end

      // Admission stops WINDOW_LIMIT cycles after the window opens, or at
      // once when the hart starts going offline.
      if (win_q == WIN_IDLE && win_d == WIN_SETTLE) begin
        admit_q    <= 1'b1;
        timer_q    <= '0;
        win_dseq_q <= take ? disp_i.dseq : entry_q[tail].dseq;
      end else if (win_d == WIN_IDLE) begin
        admit_q <= 1'b0;
      end else if (admit_q) begin
        if (take) begin
          win_dseq_q <= disp_i.dseq;
        end
        if (timer_q != TIMER_W'(WINDOW_LIMIT - 1)) begin
          timer_q <= timer_q + 1'b1;
        end
        if (going_now) begin
          admit_q   <= 1'b0;
          win_end_q <= keep_end;
        end else if (admit_stop) begin
          admit_q   <= 1'b0;
          win_end_q <= take ? wr_q + 1'b1 : wr_q;
        end
      end else if (going_now) begin
        win_end_q <= keep_end;
      end
    end
  end

  assign hold_o       = hold_q;
  assign close_o      = mode_q != MODE_ON;
  assign epoch_bump_o = bump_q;
  assign flush_o      = flush_q;
  assign offline_o    = offline_q;

  // ===========================================================================
  // FIFO pointers, send state and acks
  // ===========================================================================

  // The full flag is registered from the next pointers, which keeps the
  // pointer subtract off the intake.
  ptr_t wr_next;
  ptr_t rd_next;
  ptr_t count_next;

  assign wr_next    = take && !merge ? wr_q + 1'b1 : wr_q;
  assign rd_next    = pop ? rd_q + 1'b1 : rd_q;
  assign count_next = wr_next - rd_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
    end else begin
      full_q <= count_next == PTR_W'(AGENT_FIFO);
    end
  end

  // Credits back to the distributor
  // A pop and a merged action can come in one cycle, so the credits owed are
  // counted and sent one per cycle. The count never exceeds the FIFO size,
  // because each credit stands for an action that the distributor sent.
  ptr_t owed_next;

  assign owed_next = owed_q + PTR_W'(pop) + PTR_W'(take && merge);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      credit_q <= 1'b0;
    end else begin
      owed_q   <= owed_next - PTR_W'(owed_next != '0);
      credit_q <= owed_next != '0;
    end
  end

  assign disp_credit_o = credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q        <= '0;
      send_q      <= '0;
      rd_q        <= '0;
      sent_q      <= '0;
      skip_acc_q  <= 1'b0;
      ack_valid_q <= 1'b0;
      ack_q       <= '0;
    end else begin
      if (take && !merge) begin
        wr_q <= wr_q + 1'b1;
      end

      if (send_next) begin
        send_q <= send_q + 1'b1;
        sent_q <= '0;
      end else if (send_open) begin
        sent_q <= sent_now;
      end

      ack_valid_q <= pop && head_entry.last;
      if (pop) begin
        rd_q <= rd_q + 1'b1;
        if (head_entry.last) begin
          ack_q.slot    <= head_entry.slot;
          ack_q.dseq    <= head_entry.dseq;
          ack_q.skipped <= head_skipped;
          skip_acc_q    <= 1'b0;
        end else begin
          skip_acc_q <= head_skipped;
        end
      end
    end
  end

  assign ack_valid_o = ack_valid_q;
  assign ack_o       = ack_q;

  // ===========================================================================
  // Entry flags and completion bits
  // ===========================================================================

  logic [AGENT_FIFO-1:0] drop_now;

  always_comb begin
    for (int unsigned i = 0; i < AGENT_FIFO; i++) begin
      ptr_t offset;
      offset         = PTR_W'(i) - ptr_t'(index(keep_end));
      offset[PTAG_W] = 1'b0;
      drop_now[i]    = going_now && live[i] && offset < (wr_q - keep_end);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      done_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < AGENT_FIFO; i++) begin
        done_q[i] <= done_q[i] | {purge_done_i[2][i], purge_done_i[1][i], purge_done_i[0][i]};
        if (drop_now[i]) begin
          entry_q[i].discard <= 1'b1;
        end
      end

      // The entry at the write pointer is also written by a take that merges,
      // which is harmless as that entry is not live. This keeps the merge,
      // which waits for the pop, off the enables of the FIFO.
      if (take && merge) begin
        entry_q[tail].skip <= 1'b1;
        entry_q[tail].last <= entry_q[tail].last | disp_i.last;
      end
      if (take && !full) begin
        entry_q[index(wr_q)].slot    <= disp_i.slot;
        entry_q[index(wr_q)].dseq    <= disp_i.dseq;
        entry_q[index(wr_q)].first   <= disp_i.first;
        entry_q[index(wr_q)].last    <= disp_i.last;
        entry_q[index(wr_q)].discard <= offline_mode || going_now;
        entry_q[index(wr_q)].skip    <= 1'b0;
        done_q[index(wr_q)]          <= '0;
      end
    end
  end

  // Action payload, written on intake only
  always_ff @(posedge clk_i) begin
    if (take && !full) begin
      action_q[index(wr_q)] <= disp_i.action;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef PT_ASSERTIONS_ON
  logic [       PTR_W:0] open_requests_q;
  logic [AGENT_FIFO-1:0] older_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_requests_q <= '0;
    end else begin
      open_requests_q <= open_requests_q + (take && disp_i.first) - (pop && head_entry.last);
    end
  end

  // Live entries are within a few requests of each other, so the wrap-safe
  // compare holds among them.
  always_comb begin
    for (int unsigned i = 0; i < AGENT_FIFO; i++) begin
      older_live[i] = live[i] && !pt_dseq_le(head_entry.dseq, entry_q[i].dseq);
    end
  end

  `PT_ASSERT_KNOWN(known_ack_valid, ack_valid_o)
  `PT_ASSERT_KNOWN(known_purge_valid, purge_valid_o)
  `PT_ASSERT_KNOWN(known_hold, hold_o)
  `PT_ASSERT_KNOWN(known_offline, offline_o)

  // FIFO bounds and flags
  `PT_ASSERT(fifo_full_flag, full_q == (count == PTR_W'(AGENT_FIFO)))
  `PT_ASSERT(fifo_count_bound, count <= PTR_W'(AGENT_FIFO))
  `PT_ASSERT(fifo_send_bound, sent_span <= count)
  `PT_ASSERT(fifo_no_overflow, !(take && !merge && full))
  `PT_ASSERT(credit_owed_bound, (PTR_W + 1)'(count) + (PTR_W + 1)'(owed_q) <= (PTR_W + 1)'(AGENT_FIFO))

  // Every accepted request is acked once, in dispatch order
  `PT_ASSERT(ack_has_request, pop && head_entry.last |-> open_requests_q != '0)
  `PT_ASSERT(ack_order, pop |-> older_live == '0)
  `PT_ASSERT(request_starts_clean, pop && head_entry.first |-> !skip_acc_q)
  `PT_ASSERT(request_bound, open_requests_q <= (PTR_W + 1)'(AGENT_FIFO))

  // Purges only under the hold, each held until taken
  `PT_ASSERT(hold_during_purge, purge_valid_o != '0 || outstanding != '0 |-> hold_o)
  for (genvar array = 0; array < 3; array++) begin : g_purge
    logic [AGENT_FIFO-1:0] expected;
    always_comb begin
      expected = live & before_send;
      if (sent_q[array]) begin
        expected[send_index] = 1'b1;
      end
      for (int unsigned i = 0; i < AGENT_FIFO; i++) begin
        if (done_q[i][array]) begin
          expected[i] = 1'b0;
        end
      end
    end
    `PT_ASSERT(purge_done_expected, (purge_done_i[array] & ~expected) == '0)
    `PT_ASSERT_STABLE(purge_stable, purge_valid_o[array], purge_ready_i[array], purge_o)
  end

  // The registered offer is the entry at the send pointer
  `PT_ASSERT(offer_is_entry, send_open |-> offer_q == action_q[send_index])

  // Window never offers a dropped entry
  `PT_ASSERT(send_not_dropped, send_open |-> !entry_q[send_index].discard)

  // Flush and offline order
  `PT_ASSERT(flush_when_idle, flush_o |-> $past(busy_i == '0))
  `PT_ASSERT(offline_after_flush, $rose(offline_o) |-> $past(flush_o))
  `PT_ASSERT(offline_closed, offline_o |-> close_o)
  `PT_ASSERT(bump_with_hold, epoch_bump_o |-> hold_o)

  `PT_COVER(cover_skip_ack, ack_valid_o && ack_o.skipped)
  `PT_COVER(cover_admission_end, admit_q && timer_q == TIMER_W'(WINDOW_LIMIT - 1))
  `PT_COVER(cover_merge, take && merge)
  `PT_COVER(cover_credit_backlog, owed_q != '0)
  `PT_COVER(cover_take_full, take && count == PTR_W'(AGENT_FIFO - 1))
`endif

endmodule
