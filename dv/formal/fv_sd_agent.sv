// =============================================================================
// fv_sd_agent.sv : shootdown agent acks and window release
// =============================================================================

`include "pt_assert.svh"

module fv_sd_agent
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       online_i,

  // Dispatch bus choices, made legal below
  input logic       disp_offer_i,
  input logic       disp_target_i,
  input logic       disp_slot_i,
  input logic       disp_two_i,
  input logic       disp_kind_i,
  input logic       walker_step_i,

  // Arrays
  input logic [2:0]                 drained_i,
  input logic [2:0]                 busy_i,
  input logic [2:0]                 starving_i,
  input logic [2:0]                 purge_ready_i,
  input logic [2:0][AGENT_FIFO-1:0] done_pick_i
);
  // Requests not yet acked, kept by the reference model
  localparam int unsigned OPEN    = 16;
  localparam int unsigned OPEN_W  = $clog2(OPEN);
  // Requests between the walker and the bus, kept far inside the dseq window
  localparam int unsigned AHEAD   = 6;

  logic [OPEN-1:0][DSEQ_W-1:0] open_dseq_q;
  logic [OPEN-1:0]             open_slot_q;
  logic [OPEN-1:0]             open_two_q;
  logic [OPEN-1:0][2:0][1:0]   open_taken_q;
  logic [OPEN_W-1:0]           head_q;
  logic [OPEN_W:0]             count_q;
  logic [2:0][AGENT_FIFO-1:0][DSEQ_W-1:0] due_dseq_q;
  logic [2:0]                  array_took_q;
  logic [2:0][8:0]             array_last_q;
  logic                        applied_q;
  logic [DSEQ_W-1:0]           applied_dseq_q;
  logic                        was_offline_q;

  logic [2:0] took;
  logic       push;

  // ---------------------------------------------------------------------------
  // Dispatch bus with requests of one or two actions, back to back, each
  // held until sent. The action's page carries its dseq and index. An action
  // is sent with a credit, the first one with credits for its whole request,
  // and reaches the agent through the dispatch stage. last_dseq and the
  // walker's done sequence pass a stage as well, and a credit comes back
  // through one register.
  // ---------------------------------------------------------------------------
  localparam int unsigned CREDIT_W = $clog2(AGENT_FIFO + 1);
  logic              bus_valid_q;
  pt_sd_disp_t       bus_q;
  logic              bus_target_q;
  logic              bus_two_q;
  logic              bus_slot_q;
  logic [DSEQ_W-1:0] loaded_dseq_q;
  logic [DSEQ_W-1:0] last_dseq_q;
  logic [DSEQ_W-1:0] done_dseq_q;
  logic [DSEQ_W-1:0] whole_dseq_q;
  logic              disp_credit;
  logic              credit_back_q;
  logic [CREDIT_W-1:0] credits_q;
  logic [CREDIT_W-1:0] credit_need;
  logic              stage_valid_q;
  pt_sd_disp_t       stage_q;
  logic              stage_target_q;
  logic [DSEQ_W-1:0] last_stage_q;
  logic [DSEQ_W-1:0] done_stage_q;
  logic              bus_taken;
  logic [DSEQ_W-1:0] ahead;

  assign credit_need = bus_q.first && bus_two_q ? CREDIT_W'(2) : CREDIT_W'(1);
  assign bus_taken   = bus_valid_q && (credits_q >= credit_need || !bus_target_q);
  // The distributor's slots keep the bus close to the walker and to the
  // oldest request not yet acked
  assign ahead      = count_q != '0 && pt_dseq_le(open_dseq_q[head_q], done_dseq_q)
                      ? loaded_dseq_q - open_dseq_q[head_q] : loaded_dseq_q - done_dseq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_valid_q  <= 1'b0;
      bus_q        <= '0;
      bus_target_q <= 1'b0;
      bus_two_q    <= 1'b0;
      bus_slot_q   <= 1'b0;
      loaded_dseq_q <= '0;
      last_dseq_q  <= '0;
      done_dseq_q  <= '0;
      whole_dseq_q <= '0;
      credits_q      <= CREDIT_W'(AGENT_FIFO);
      credit_back_q  <= 1'b0;
      stage_valid_q  <= 1'b0;
      stage_q        <= '0;
      stage_target_q <= 1'b0;
      last_stage_q   <= '0;
      done_stage_q   <= '0;
    end else begin
      credits_q      <= credits_q + CREDIT_W'(credit_back_q) -
                        CREDIT_W'(bus_taken && bus_target_q);
      credit_back_q  <= disp_credit;
      stage_valid_q  <= bus_taken;
      stage_q        <= bus_q;
      stage_target_q <= bus_target_q;
      last_stage_q   <= last_dseq_q;
      done_stage_q   <= done_dseq_q;

      // Second action follows the first at once, the next request when offered
      if (bus_taken && bus_q.first && bus_two_q) begin
        bus_q.first          <= 1'b0;
        bus_q.last           <= 1'b1;
        bus_q.action.vpn[8]  <= 1'b1;
      end else if ((!bus_valid_q || bus_taken) && disp_offer_i && ahead < DSEQ_W'(AHEAD)) begin
        bus_valid_q               <= 1'b1;
        bus_q                     <= '0;
        bus_q.slot                <= SLOT_W'(disp_slot_i);
        bus_q.dseq                <= loaded_dseq_q + 1'b1;
        bus_q.first               <= 1'b1;
        bus_q.last                <= !disp_two_i;
        bus_q.action.kind         <= disp_kind_i ? SD_ASID : SD_ADDR;
        bus_q.action.pages        <= 10'd1;
        bus_q.action.vpn[7:0]     <= loaded_dseq_q + 1'b1;
        bus_target_q              <= disp_target_i;
        bus_two_q                 <= disp_two_i;
        bus_slot_q                <= disp_slot_i;
        loaded_dseq_q             <= loaded_dseq_q + 1'b1;
      end else if (bus_taken) begin
        bus_valid_q <= 1'b0;
      end

      if (bus_taken && bus_q.first) begin
        last_dseq_q <= bus_q.dseq;
      end
      if (stage_valid_q && stage_q.last) begin
        whole_dseq_q <= stage_q.dseq;
      end

      // The walker finishes requests in order, never one still on the bus
      // or in the stage
      if (walker_step_i && done_dseq_q != whole_dseq_q) begin
        done_dseq_q <= done_dseq_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic                       offline;
  logic                       ack_valid;
  pt_sd_ack_t                 ack;
  logic                       hold;
  logic                       close;
  logic                       epoch_bump;
  logic                       flush;
  logic [2:0]                 purge_valid;
  pt_purge_t                  purge;
  logic [2:0][AGENT_FIFO-1:0] done_due_q;
  logic [2:0][AGENT_FIFO-1:0] purge_done;

  assign purge_done = done_pick_i & done_due_q;

  pt_sd_agent u_agent (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .online_i           (online_i),
    .offline_o          (offline),
    .disp_valid_i       (stage_valid_q),
    .disp_i             (stage_q),
    .disp_target_i      (stage_target_q),
    .disp_credit_o      (disp_credit),
    .last_dseq_i        (last_stage_q),
    .walker_done_dseq_i (done_stage_q),
    .ack_valid_o        (ack_valid),
    .ack_o              (ack),
    .hold_o             (hold),
    .close_o            (close),
    .epoch_bump_o       (epoch_bump),
    .flush_o            (flush),
    .drained_i          (drained_i),
    .busy_i             (busy_i),
    .starving_i         (starving_i),
    .purge_valid_o      (purge_valid),
    .purge_ready_i      (purge_ready_i),
    .purge_o            (purge),
    .purge_done_i       (purge_done)
  );

  // ---------------------------------------------------------------------------
  // Reference model of the targeted requests in dispatch order, and of the
  // actions each array has taken of them
  // ---------------------------------------------------------------------------

  assign took = purge_valid & purge_ready_i;
  assign push = bus_taken && bus_q.first && bus_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_dseq_q    <= '0;
      open_slot_q    <= '0;
      open_two_q     <= '0;
      due_dseq_q     <= '0;
      array_last_q   <= '0;
      head_q         <= '0;
      count_q        <= '0;
      open_taken_q   <= '0;
      done_due_q     <= '0;
      array_took_q   <= '0;
      applied_q      <= 1'b0;
      applied_dseq_q <= '0;
      was_offline_q  <= 1'b0;
    end else begin
      if (!online_i) begin
        was_offline_q <= 1'b1;
      end

      if (push) begin
        open_dseq_q[OPEN_W'(head_q + count_q)]  <= bus_q.dseq;
        open_slot_q[OPEN_W'(head_q + count_q)]  <= bus_slot_q;
        open_two_q[OPEN_W'(head_q + count_q)]   <= bus_two_q;
        open_taken_q[OPEN_W'(head_q + count_q)] <= '0;
      end
      if (ack_valid) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (OPEN_W + 1)'(push) - (OPEN_W + 1)'(ack_valid);

      done_due_q <= done_due_q & ~purge_done;
      for (int a = 0; a < 3; a++) begin
        if (took[a]) begin
          done_due_q[a][purge.tag] <= 1'b1;
          due_dseq_q[a][purge.tag] <= purge.action.vpn[7:0];
          array_took_q[a]          <= 1'b1;
          array_last_q[a]          <= purge.action.vpn[8:0];
          for (int r = 0; r < OPEN; r++) begin
            if (OPEN_W'(r - head_q) < count_q && open_dseq_q[r] == purge.action.vpn[7:0]) begin
              open_taken_q[r][a] <= open_taken_q[r][a] + 1'b1;
            end
          end
        end
      end
      if (took != '0) begin
        applied_q      <= 1'b1;
        applied_dseq_q <= purge.action.vpn[7:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic head_live;
  logic ack_in_order;
  logic ack_after_walker;
  logic ack_after_arrays;
  logic skip_only_offline;
  logic model_room;
  logic take_known;
  logic take_in_order;
  logic hold_after_walker;
  logic intake_room;
  logic credits_kept;

  function automatic logic dseq_before(input logic [8:0] a, input logic [8:0] b);
    return a[7:0] == b[7:0] ? a[8] < b[8] : pt_dseq_le(a[7:0], b[7:0]);
  endfunction

  always_comb begin
    head_live    = count_q != '0;
    ack_in_order = !ack_valid
                   || (head_live && ack.dseq == open_dseq_q[head_q]
                       && ack.slot == SLOT_W'(open_slot_q[head_q]));
    ack_after_walker = !ack_valid || pt_dseq_le(ack.dseq, done_dseq_q);

    // An applied request has every action taken by all three arrays, and
    // none of them still waiting for its done bit
    ack_after_arrays = 1'b1;
    if (ack_valid && !ack.skipped && head_live) begin
      for (int a = 0; a < 3; a++) begin
        if (open_taken_q[head_q][a] != (open_two_q[head_q] ? 2'd2 : 2'd1)) begin
          ack_after_arrays = 1'b0;
        end
        for (int t = 0; t < AGENT_FIFO; t++) begin
          if (done_due_q[a][t] && due_dseq_q[a][t] == ack.dseq) begin
            ack_after_arrays = 1'b0;
          end
        end
      end
    end

    skip_only_offline = !ack_valid || !ack.skipped || was_offline_q;
    model_room        = count_q < (OPEN_W + 1)'(OPEN - 1);

    // Each array takes each action once, in dispatch order
    take_known    = 1'b1;
    take_in_order = 1'b1;
    for (int a = 0; a < 3; a++) begin
      if (took[a]) begin
        logic known;
        known = 1'b0;
        for (int r = 0; r < OPEN; r++) begin
          if (OPEN_W'(r - head_q) < count_q && open_dseq_q[r] == purge.action.vpn[7:0]) begin
            known = 1'b1;
          end
        end
        if (!known) begin
          take_known = 1'b0;
        end
        if (array_took_q[a] && !dseq_before(array_last_q[a], purge.action.vpn[8:0])) begin
          take_in_order = 1'b0;
        end
      end
    end

    hold_after_walker = hold || !applied_q || pt_dseq_le(applied_dseq_q, done_dseq_q);

    // An action never meets a full FIFO, and each credit is in one place:
    // the distributor, the stage, an entry, owed by the agent or on its way
    intake_room  = !(stage_valid_q && stage_target_q && !u_agent.merge && u_agent.full);
    credits_kept = 32'(credits_q) + 32'(stage_valid_q && stage_target_q) + 32'(u_agent.count) +
                   32'(u_agent.owed_q) + 32'(disp_credit) + 32'(credit_back_q) == AGENT_FIFO;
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
`ifndef CHECK_APPLY
`ifndef CHECK_HOLD
      assert (ack_in_order);
      assert (ack_after_walker);
      assert (skip_only_offline);
      assert (model_room);
      assert (intake_room);
      assert (credits_kept);
`endif
`endif
`ifndef CHECK_ORDER
`ifndef CHECK_HOLD
      assert (ack_after_arrays);
      assert (take_known);
      assert (take_in_order);
`endif
`endif
`ifndef CHECK_ORDER
`ifndef CHECK_APPLY
      assert (hold_after_walker);
`endif
`endif
    end
  end
`else
  `PT_ASSERT(agent_ack_in_order, ack_in_order)
  `PT_ASSERT(agent_ack_after_walker, ack_after_walker)
  `PT_ASSERT(agent_ack_after_arrays, ack_after_arrays)
  `PT_ASSERT(agent_skip_only_offline, skip_only_offline)
  `PT_ASSERT(agent_model_room, model_room)
  `PT_ASSERT(agent_take_known, take_known)
  `PT_ASSERT(agent_take_in_order, take_in_order)
  `PT_ASSERT(agent_hold_after_walker, hold_after_walker)
  `PT_ASSERT(agent_intake_room, intake_room)
  `PT_ASSERT(agent_credits_kept, credits_kept)

  // Once the hold falls, the walker has passed every action the arrays took
  agent_release: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(hold) && applied_q |-> pt_dseq_le(applied_dseq_q, done_dseq_q))
    else $error("[%m] ports reopened before the walker passed the window");
`endif
endmodule
