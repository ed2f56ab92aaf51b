// =============================================================================
// tb_formal.sv : random stimulus for the formal checkers in simulation
// =============================================================================

`include "pt_assert.svh"

module tb_formal;
  import pt_cfg_pkg::*;
  import pt_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // FIFO, depths 3 and 4
  // ---------------------------------------------------------------------------
  logic       fifo_flush;
  logic       fifo_push_valid;
  logic [1:0] fifo_push;
  logic       fifo_pop_ready;

  fv_fifo #(.DEPTH (3)) u_fifo3 (
    .clk_i (clk), .rst_ni (rst_n), .flush_i (fifo_flush), .push_valid_i (fifo_push_valid),
    .push_i (fifo_push), .pop_ready_i (fifo_pop_ready)
  );

  fv_fifo #(.DEPTH (4)) u_fifo4 (
    .clk_i (clk), .rst_ni (rst_n), .flush_i (fifo_flush), .push_valid_i (fifo_push_valid),
    .push_i (fifo_push), .pop_ready_i (fifo_pop_ready)
  );

  // ---------------------------------------------------------------------------
  // Arbiter, 5 requesters held until granted
  // ---------------------------------------------------------------------------
  localparam int unsigned ARB_N = 5;

  logic [ARB_N-1:0] arb_req;
  logic             arb_advance;

  fv_rr_arb #(.N (ARB_N)) u_arb (
    .clk_i (clk), .rst_ni (rst_n), .req_i (arb_req), .advance_i (arb_advance)
  );

  // A waiting request is granted within ARB_N - 1 further cycles while
  // advance_i stays high, which the stimulus keeps for this check
  for (genvar i = 0; i < ARB_N; i++) begin : g_arb_held
    arb_granted: assert property (@(posedge clk) disable iff (!rst_n)
      arb_advance && arb_req[i] && !u_arb.grant[i] |-> ##[1:ARB_N-1] u_arb.grant[i])
      else $error("[%m] waiting request %0d not granted", i);
  end

  // ---------------------------------------------------------------------------
  // Error merge, 3 sources
  // ---------------------------------------------------------------------------
  localparam int unsigned MERGE_N = 3;

  logic    [MERGE_N-1:0] merge_valid;
  pt_err_t [MERGE_N-1:0] merge_err;
  logic                  merge_ready;

  fv_err_merge #(.N (MERGE_N)) u_merge (
    .clk_i (clk), .rst_ni (rst_n), .err_valid_i (merge_valid), .err_i (merge_err),
    .err_ready_i (merge_ready)
  );

  // ---------------------------------------------------------------------------
  // L2 MSHRs
  // ---------------------------------------------------------------------------
  logic       mshr_hold;
  logic       mshr_bump;
  logic [2:0] mshr_s1_id;
  logic       mshr_miss_offer;
  logic       mshr_miss_port_d;
  logic [1:0] mshr_miss_entry;
  logic [1:0] mshr_miss_page;
  logic       mshr_miss_asid;
  logic       mshr_miss_must_walk;
  logic [1:0] mshr_miss_access;
  logic       mshr_fill_offer;
  logic [2:0] mshr_fill_pick;
  logic       mshr_retire_take;
  logic       mshr_walk_ready;

  fv_l2tlb_mshr u_mshr (
    .clk_i (clk), .rst_ni (rst_n), .hold_i (mshr_hold), .epoch_bump_i (mshr_bump),
    .s1_id_i (mshr_s1_id), .miss_offer_i (mshr_miss_offer), .miss_port_d_i (mshr_miss_port_d),
    .miss_entry_i (mshr_miss_entry), .miss_page_i (mshr_miss_page), .miss_asid_i (mshr_miss_asid),
    .miss_must_walk_i (mshr_miss_must_walk), .miss_access_i (mshr_miss_access),
    .fill_offer_i (mshr_fill_offer), .fill_pick_i (mshr_fill_pick),
    .retire_take_i (mshr_retire_take), .walk_ready_i (mshr_walk_ready)
  );

  // ---------------------------------------------------------------------------
  // L1 miss entries
  // ---------------------------------------------------------------------------
  logic       l1m_hold;
  logic       l1m_bump;
  logic [1:0] l1m_page;
  logic       l1m_virt;
  logic       l1m_vs_bare;
  logic       l1m_asid;
  logic       l1m_vmid;
  logic       l1m_must_walk;
  logic [1:0] l1m_access;
  logic       l1m_alloc_offer;
  logic [2:0] l1m_alloc_tag;
  logic       l1m_alloc_offset;
  logic       l1m_fill_offer;
  logic [1:0] l1m_fill_pick;
  logic       l1m_fill_retry;
  logic       l1m_miss_ready;

  fv_l1tlb_miss u_l1miss (
    .clk_i (clk), .rst_ni (rst_n), .hold_i (l1m_hold), .epoch_bump_i (l1m_bump),
    .key_page_i (l1m_page), .key_virt_i (l1m_virt), .key_vs_bare_i (l1m_vs_bare),
    .key_asid_i (l1m_asid), .key_vmid_i (l1m_vmid), .key_must_walk_i (l1m_must_walk),
    .key_access_i (l1m_access), .alloc_offer_i (l1m_alloc_offer), .alloc_tag_i (l1m_alloc_tag),
    .alloc_offset_i (l1m_alloc_offset), .fill_offer_i (l1m_fill_offer),
    .fill_pick_i (l1m_fill_pick), .fill_retry_i (l1m_fill_retry), .miss_ready_i (l1m_miss_ready)
  );

  // ---------------------------------------------------------------------------
  // Shootdown agent
  // ---------------------------------------------------------------------------
  logic                       agent_online;
  logic                       agent_offer;
  logic                       agent_target;
  logic                       agent_slot;
  logic                       agent_two;
  logic                       agent_kind;
  logic                       agent_walker_step;
  logic [2:0]                 agent_drained;
  logic [2:0]                 agent_busy;
  logic [2:0]                 agent_starving;
  logic [2:0]                 agent_purge_ready;
  logic [2:0][AGENT_FIFO-1:0] agent_done_pick;

  fv_sd_agent u_agent (
    .clk_i (clk), .rst_ni (rst_n), .online_i (agent_online), .disp_offer_i (agent_offer),
    .disp_target_i (agent_target), .disp_slot_i (agent_slot), .disp_two_i (agent_two),
    .disp_kind_i (agent_kind), .walker_step_i (agent_walker_step), .drained_i (agent_drained),
    .busy_i (agent_busy), .starving_i (agent_starving), .purge_ready_i (agent_purge_ready),
    .done_pick_i (agent_done_pick)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_flush      <= 1'b0;
      fifo_push_valid <= 1'b0;
      fifo_push       <= '0;
      fifo_pop_ready  <= 1'b0;
      arb_req         <= '0;
      arb_advance     <= 1'b0;
      merge_valid     <= '0;
      merge_err       <= '0;
      merge_ready     <= 1'b0;
      mshr_hold           <= 1'b0;
      mshr_bump           <= 1'b0;
      mshr_s1_id          <= '0;
      mshr_miss_offer     <= 1'b0;
      mshr_miss_port_d    <= 1'b0;
      mshr_miss_entry     <= '0;
      mshr_miss_page      <= '0;
      mshr_miss_asid      <= 1'b0;
      mshr_miss_must_walk <= 1'b0;
      mshr_miss_access    <= '0;
      mshr_fill_offer     <= 1'b0;
      mshr_fill_pick      <= '0;
      mshr_retire_take    <= 1'b0;
      mshr_walk_ready     <= 1'b0;
      l1m_hold            <= 1'b0;
      l1m_bump            <= 1'b0;
      l1m_page            <= '0;
      l1m_virt            <= 1'b0;
      l1m_vs_bare         <= 1'b0;
      l1m_asid            <= 1'b0;
      l1m_vmid            <= 1'b0;
      l1m_must_walk       <= 1'b0;
      l1m_access          <= '0;
      l1m_alloc_offer     <= 1'b0;
      l1m_alloc_tag       <= '0;
      l1m_alloc_offset    <= 1'b0;
      l1m_fill_offer      <= 1'b0;
      l1m_fill_pick       <= '0;
      l1m_fill_retry      <= 1'b0;
      l1m_miss_ready      <= 1'b0;
      agent_online        <= 1'b1;
      agent_offer         <= 1'b0;
      agent_target        <= 1'b0;
      agent_slot          <= 1'b0;
      agent_two           <= 1'b0;
      agent_kind          <= 1'b0;
      agent_walker_step   <= 1'b0;
      agent_drained       <= '0;
      agent_busy          <= '0;
      agent_starving      <= '0;
      agent_purge_ready   <= '0;
      agent_done_pick     <= '0;
    end else begin
      fifo_flush      <= $urandom_range(99) == 0;
      fifo_push_valid <= $urandom_range(2) != 0;
      fifo_push       <= 2'($urandom);
      fifo_pop_ready  <= cycle % 2000 < 1000 ? $urandom_range(3) == 0 : $urandom_range(3) != 0;

      arb_advance <= 1'b1;
      for (int i = 0; i < ARB_N; i++) begin
        if (!arb_req[i] || u_arb.grant[i]) begin
          arb_req[i] <= $urandom_range(2) != 0;
        end
      end

      merge_ready <= $urandom_range(3) != 0;
      for (int i = 0; i < MERGE_N; i++) begin
        merge_valid[i]    <= $urandom_range(3) == 0;
        merge_err[i].kind <= pt_err_kind_e'($urandom_range(8));
        merge_err[i].hart <= 4'(i);
        merge_err[i].info <= {$urandom, $urandom};
      end

      // MSHRs: a burst of misses, then answers, with rare shootdowns
      mshr_hold           <= $urandom_range(15) == 0;
      mshr_bump           <= $urandom_range(63) == 0;
      mshr_s1_id          <= 3'($urandom);
      mshr_miss_offer     <= cycle % 400 < 200 ? $urandom_range(1) == 0 : $urandom_range(7) == 0;
      mshr_miss_port_d    <= 1'($urandom);
      mshr_miss_entry     <= 2'($urandom);
      mshr_miss_page      <= 2'($urandom);
      mshr_miss_asid      <= $urandom_range(3) == 0;
      mshr_miss_must_walk <= $urandom_range(3) == 0;
      mshr_miss_access    <= 2'($urandom_range(2));
      mshr_fill_offer     <= $urandom_range(2) == 0;
      mshr_fill_pick      <= 3'($urandom);
      mshr_retire_take    <= 1'($urandom);
      mshr_walk_ready     <= $urandom_range(2) != 0;

      // L1 miss entries: ready high and no hold for half of each period
      l1m_hold         <= cycle % 1000 < 500 ? 1'b0 : $urandom_range(3) == 0;
      l1m_bump         <= $urandom_range(63) == 0;
      l1m_page         <= 2'($urandom);
      l1m_virt         <= 1'($urandom);
      l1m_vs_bare      <= 1'($urandom);
      l1m_asid         <= 1'($urandom);
      l1m_vmid         <= 1'($urandom);
      l1m_must_walk    <= $urandom_range(3) == 0;
      l1m_access       <= 2'($urandom_range(2));
      l1m_alloc_offer  <= $urandom_range(2) == 0;
      l1m_alloc_tag    <= 3'($urandom);
      l1m_alloc_offset <= 1'($urandom);
      l1m_fill_offer   <= $urandom_range(2) == 0;
      l1m_fill_pick    <= 2'($urandom);
      l1m_fill_retry   <= $urandom_range(5) == 0;
      l1m_miss_ready   <= cycle % 1000 < 500 ? 1'b1 : 1'($urandom);

      // Agent: long online stretches, offline spells now and then
      if (cycle % 3000 == 2000) begin
        agent_online <= 1'b0;
      end else if (cycle % 3000 == 2400) begin
        agent_online <= 1'b1;
      end
      agent_offer       <= $urandom_range(3) == 0;
      agent_target      <= $urandom_range(3) != 0;
      agent_slot        <= 1'($urandom);
      agent_two         <= $urandom_range(3) == 0;
      agent_kind        <= 1'($urandom);
      agent_walker_step <= $urandom_range(2) == 0;
      agent_drained     <= $urandom_range(3) == 0 ? 3'($urandom) : 3'b111;
      agent_busy        <= 3'($urandom);
      agent_starving    <= $urandom_range(31) == 0 ? 3'($urandom) : 3'b000;
      agent_purge_ready <= 3'($urandom);
      for (int a = 0; a < 3; a++) begin
        agent_done_pick[a] <= AGENT_FIFO'($urandom);
      end
    end
  end

  initial begin
    cycle = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) begin
      @(posedge clk);
      cycle++;
    end

    // Reset in the middle of traffic
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) begin
      @(posedge clk);
      cycle++;
    end
    $display("PASS tb_formal %0d cycles", cycle);
    $finish;
  end
endmodule
