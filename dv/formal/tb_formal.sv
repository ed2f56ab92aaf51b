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
  logic       mshr_drop_offer;
  logic [2:0] mshr_drop_pick;
  logic       mshr_live_asid;

  fv_l2tlb_mshr u_mshr (
    .clk_i (clk), .rst_ni (rst_n), .hold_i (mshr_hold), .epoch_bump_i (mshr_bump),
    .s1_id_i (mshr_s1_id), .miss_offer_i (mshr_miss_offer), .miss_port_d_i (mshr_miss_port_d),
    .miss_entry_i (mshr_miss_entry), .miss_page_i (mshr_miss_page), .miss_asid_i (mshr_miss_asid),
    .miss_must_walk_i (mshr_miss_must_walk), .miss_access_i (mshr_miss_access),
    .fill_offer_i (mshr_fill_offer), .fill_pick_i (mshr_fill_pick),
    .retire_take_i (mshr_retire_take), .walk_ready_i (mshr_walk_ready),
    .drop_offer_i (mshr_drop_offer), .drop_pick_i (mshr_drop_pick),
    .live_asid_i (mshr_live_asid)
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
  logic       l1m_s_root;
  logic       l1m_g_root;
  logic       l1m_must_walk;
  logic [1:0] l1m_access;
  logic       l1m_alloc_offer;
  logic [2:0] l1m_alloc_tag;
  logic       l1m_alloc_offset;
  logic       l1m_fill_offer;
  logic [1:0] l1m_fill_pick;
  logic       l1m_fill_retry;
  logic       l1m_miss_ready;
  logic       l1m_live_asid;
  logic       l1m_live_vmid;
  logic       l1m_live_vs_bare;
  logic       l1m_live_s_root;
  logic       l1m_live_g_root;

  fv_l1tlb_miss u_l1miss (
    .clk_i (clk), .rst_ni (rst_n), .hold_i (l1m_hold), .epoch_bump_i (l1m_bump),
    .key_page_i (l1m_page), .key_virt_i (l1m_virt), .key_vs_bare_i (l1m_vs_bare),
    .key_asid_i (l1m_asid), .key_vmid_i (l1m_vmid), .key_s_root_i (l1m_s_root),
    .key_g_root_i (l1m_g_root), .key_must_walk_i (l1m_must_walk),
    .key_access_i (l1m_access), .alloc_offer_i (l1m_alloc_offer), .alloc_tag_i (l1m_alloc_tag),
    .alloc_offset_i (l1m_alloc_offset), .fill_offer_i (l1m_fill_offer),
    .fill_pick_i (l1m_fill_pick), .fill_retry_i (l1m_fill_retry), .miss_ready_i (l1m_miss_ready),
    .live_asid_i (l1m_live_asid), .live_vmid_i (l1m_live_vmid),
    .live_vs_bare_i (l1m_live_vs_bare), .live_s_root_i (l1m_live_s_root),
    .live_g_root_i (l1m_live_g_root)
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
  // Distributor, 2 harts, slots 0 and 1, one remote cluster
  // ---------------------------------------------------------------------------
  logic                   dist_rq_offer;
  logic                   dist_rq_slot;
  logic [1:0]             dist_rq_seq;
  logic                   dist_rq_two;
  logic [1:0]             dist_rq_local;
  logic [1:0]             dist_rq_remote;
  logic [1:0]             dist_agent_pop;
  logic                   dist_walker_pop;
  logic                   dist_walker_step;
  logic [1:0]             dist_offline;
  logic [1:0]             dist_ack_pick;
  logic [1:0]             dist_ack_skip;
  logic                   dist_take_pick;
  logic                   dist_take_slot;
  logic                   dist_res_pick;
  logic                   dist_res_slot;
  logic [1:0]             dist_res_skip;
  logic                   dist_wr_ready;
  logic                   dist_rsp_pick;
  logic                   dist_rsp_err;
  logic                   dist_err_ready;

  fv_sd_dist #(.TIMEOUT (40)) u_dist (
    .clk_i (clk), .rst_ni (rst_n), .rq_offer_i (dist_rq_offer), .rq_slot_i (dist_rq_slot),
    .rq_seq_i (dist_rq_seq), .rq_two_i (dist_rq_two), .rq_local_i (dist_rq_local),
    .rq_remote_i (dist_rq_remote), .agent_pop_i (dist_agent_pop),
    .walker_pop_i (dist_walker_pop), .walker_step_i (dist_walker_step),
    .offline_i (dist_offline), .ack_pick_i (dist_ack_pick), .ack_skip_i (dist_ack_skip),
    .take_pick_i (dist_take_pick), .take_slot_i (dist_take_slot), .res_pick_i (dist_res_pick),
    .res_slot_i (dist_res_slot), .res_skip_i (dist_res_skip), .wr_ready_i (dist_wr_ready),
    .rsp_pick_i (dist_rsp_pick), .rsp_err_i (dist_rsp_err),
    .err_ready_i (dist_err_ready)
  );

  // ---------------------------------------------------------------------------
  // L1 wait buffer
  // ---------------------------------------------------------------------------
  logic                 wait_put_offer;
  logic [TAG_W-1:0]     wait_put_tag;
  logic [1:0]           wait_put_kind;
  logic [1:0]           wait_put_miss_id;
  logic [1:0]           wait_put_access;
  logic                 wait_answer_valid;
  logic [1:0]           wait_answer_id;
  logic [1:0]           wait_answer_result;
  logic                 wait_answer_dep;
  logic                 wait_answer_walk;
  logic [1:0]           wait_answer_access;
  logic [TAG_W-1:0]     wait_owner_tag;
  logic                 wait_owner_done;
  logic                 wait_wake;
  logic [L1_MISSES-1:0] wait_miss_busy;
  logic                 wait_alloc_replay;
  logic [TAG_W-1:0]     wait_alloc_tag;
  logic                 wait_done_valid;
  logic [TAG_W-1:0]     wait_done_tag;
  logic [TAG_W-1:0]     wait_record_tag;

  fv_l1tlb_wait u_wait (
    .clk_i (clk), .rst_ni (rst_n), .put_offer_i (wait_put_offer), .put_tag_i (wait_put_tag),
    .put_kind_i (wait_put_kind), .put_miss_id_i (wait_put_miss_id),
    .put_access_i (wait_put_access), .answer_valid_i (wait_answer_valid),
    .answer_id_i (wait_answer_id), .answer_result_i (wait_answer_result),
    .answer_dep_i (wait_answer_dep), .answer_walk_i (wait_answer_walk),
    .answer_access_i (wait_answer_access),
    .owner_tag_i (wait_owner_tag), .owner_done_i (wait_owner_done), .wake_i (wait_wake),
    .miss_busy_i (wait_miss_busy), .alloc_replay_i (wait_alloc_replay),
    .alloc_tag_i (wait_alloc_tag), .done_valid_i (wait_done_valid), .done_tag_i (wait_done_tag),
    .record_tag_i (wait_record_tag)
  );

  // ---------------------------------------------------------------------------
  // Link trackers, peers 1 and 2
  // ---------------------------------------------------------------------------
  logic [XC_GEN_W-1:0] track_gen;
  logic                track_gen_step;
  logic                track_rx_offer;
  logic [1:0]          track_rx_kind;
  logic [1:0]          track_rx_src;
  logic                track_rx_dst;
  logic                track_rx_tracker;
  logic [1:0]          track_rx_seq;
  logic [XC_GEN_W-1:0] track_rx_gen;
  logic                track_rx_head;
  logic                track_rx_tail;
  logic                track_alloc_offer;
  logic                track_alloc_peer;
  logic                track_alloc_slot;
  logic                track_cancel_valid;
  logic                track_cancel_slot;
  logic                track_hello_offer;
  logic                track_hello_peer;
  logic                track_rx_hold;
  logic                track_res_ready;
  logic                track_err_ready;

  fv_xc_track u_track (
    .clk_i (clk), .rst_ni (rst_n), .gen_i (track_gen), .gen_step_i (track_gen_step),
    .rx_offer_i (track_rx_offer),
    .rx_kind_i (track_rx_kind), .rx_src_i (track_rx_src), .rx_dst_i (track_rx_dst),
    .rx_tracker_i (track_rx_tracker), .rx_seq_i (track_rx_seq), .rx_gen_i (track_rx_gen),
    .rx_head_i (track_rx_head), .rx_tail_i (track_rx_tail), .alloc_offer_i (track_alloc_offer),
    .alloc_peer_i (track_alloc_peer), .alloc_slot_i (track_alloc_slot),
    .cancel_valid_i (track_cancel_valid), .cancel_slot_i (track_cancel_slot),
    .hello_offer_i (track_hello_offer), .hello_peer_i (track_hello_peer),
    .rx_hold_i (track_rx_hold),
    .res_ready_i (track_res_ready), .err_ready_i (track_err_ready)
  );

  // ---------------------------------------------------------------------------
  // Remote-origin contexts, clusters 1 and 2
  // ---------------------------------------------------------------------------
  logic       recv_msg_offer;
  logic       recv_msg_hello;
  logic       recv_msg_src;
  logic       recv_msg_tracker;
  logic [1:0] recv_msg_seq;
  logic       recv_msg_two;
  logic [1:0] recv_msg_harts;
  logic       recv_hello_take;
  logic       recv_rmt_ready;
  logic       recv_done_offer;
  logic [1:0] recv_done_pick;
  logic [3:0] recv_done_word;
  logic       recv_ack_ready;

  fv_xc_recv u_recv (
    .clk_i (clk), .rst_ni (rst_n), .msg_offer_i (recv_msg_offer), .msg_hello_i (recv_msg_hello),
    .msg_src_i (recv_msg_src), .msg_tracker_i (recv_msg_tracker), .msg_seq_i (recv_msg_seq),
    .msg_two_i (recv_msg_two), .msg_harts_i (recv_msg_harts), .hello_take_i (recv_hello_take),
    .rmt_ready_i (recv_rmt_ready), .done_offer_i (recv_done_offer),
    .done_pick_i (recv_done_pick), .done_word_i (recv_done_word), .ack_ready_i (recv_ack_ready)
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
      mshr_drop_offer     <= 1'b0;
      mshr_drop_pick      <= '0;
      mshr_live_asid      <= 1'b0;
      l1m_hold            <= 1'b0;
      l1m_bump            <= 1'b0;
      l1m_page            <= '0;
      l1m_virt            <= 1'b0;
      l1m_vs_bare         <= 1'b0;
      l1m_asid            <= 1'b0;
      l1m_vmid            <= 1'b0;
      l1m_s_root          <= 1'b0;
      l1m_g_root          <= 1'b0;
      l1m_must_walk       <= 1'b0;
      l1m_access          <= '0;
      l1m_alloc_offer     <= 1'b0;
      l1m_alloc_tag       <= '0;
      l1m_alloc_offset    <= 1'b0;
      l1m_fill_offer      <= 1'b0;
      l1m_fill_pick       <= '0;
      l1m_fill_retry      <= 1'b0;
      l1m_miss_ready      <= 1'b0;
      l1m_live_asid       <= 1'b0;
      l1m_live_vmid       <= 1'b0;
      l1m_live_vs_bare    <= 1'b0;
      l1m_live_s_root     <= 1'b0;
      l1m_live_g_root     <= 1'b0;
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
      dist_rq_offer       <= 1'b0;
      dist_rq_slot        <= 1'b0;
      dist_rq_seq         <= '0;
      dist_rq_two         <= 1'b0;
      dist_rq_local       <= '0;
      dist_rq_remote      <= '0;
      dist_agent_pop      <= '0;
      dist_walker_pop     <= 1'b0;
      dist_walker_step    <= 1'b0;
      dist_offline        <= '0;
      dist_ack_pick       <= '0;
      dist_ack_skip       <= '0;
      dist_take_pick      <= 1'b0;
      dist_take_slot      <= 1'b0;
      dist_res_pick       <= 1'b0;
      dist_res_slot       <= 1'b0;
      dist_res_skip       <= '0;
      dist_wr_ready       <= 1'b0;
      dist_rsp_pick       <= 1'b0;
      dist_rsp_err        <= 1'b0;
      dist_err_ready      <= 1'b0;
      wait_put_offer      <= 1'b0;
      wait_put_tag        <= '0;
      wait_put_kind       <= '0;
      wait_put_miss_id    <= '0;
      wait_put_access     <= '0;
      wait_answer_valid   <= 1'b0;
      wait_answer_id      <= '0;
      wait_answer_result  <= '0;
      wait_answer_dep     <= 1'b0;
      wait_answer_walk    <= 1'b0;
      wait_answer_access  <= '0;
      wait_owner_tag      <= '0;
      wait_owner_done     <= 1'b0;
      wait_wake           <= 1'b0;
      wait_miss_busy      <= '0;
      wait_alloc_replay   <= 1'b0;
      wait_alloc_tag      <= '0;
      wait_done_valid     <= 1'b0;
      wait_done_tag       <= '0;
      wait_record_tag     <= '0;
      track_gen_step      <= 1'b0;
      track_rx_offer      <= 1'b0;
      track_rx_kind       <= '0;
      track_rx_src        <= '0;
      track_rx_dst        <= 1'b0;
      track_rx_tracker    <= 1'b0;
      track_rx_seq        <= '0;
      track_rx_gen        <= '0;
      track_rx_head       <= 1'b0;
      track_rx_tail       <= 1'b0;
      track_alloc_offer   <= 1'b0;
      track_alloc_peer    <= 1'b0;
      track_alloc_slot    <= 1'b0;
      track_cancel_valid  <= 1'b0;
      track_cancel_slot   <= 1'b0;
      track_hello_offer   <= 1'b0;
      track_hello_peer    <= 1'b0;
      track_rx_hold       <= 1'b0;
      track_res_ready     <= 1'b0;
      track_err_ready     <= 1'b0;
      recv_msg_offer      <= 1'b0;
      recv_msg_hello      <= 1'b0;
      recv_msg_src        <= 1'b0;
      recv_msg_tracker    <= 1'b0;
      recv_msg_seq        <= '0;
      recv_msg_two        <= 1'b0;
      recv_msg_harts      <= '0;
      recv_hello_take     <= 1'b0;
      recv_rmt_ready      <= 1'b0;
      recv_done_offer     <= 1'b0;
      recv_done_pick      <= '0;
      recv_done_word      <= '0;
      recv_ack_ready      <= 1'b0;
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

      // MSHRs, bursts of misses and answers with rare shootdowns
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
      mshr_drop_offer     <= $urandom_range(3) == 0;
      mshr_drop_pick      <= 3'($urandom);
      // Context changes now and then
      if ($urandom_range(99) == 0) begin
        mshr_live_asid <= 1'($urandom);
      end

      // L1 miss entries, ready high and no hold for half of each period
      l1m_hold         <= cycle % 1000 < 500 ? 1'b0 : $urandom_range(3) == 0;
      l1m_bump         <= $urandom_range(63) == 0;
      l1m_page         <= 2'($urandom);
      l1m_virt         <= 1'($urandom);
      l1m_vs_bare      <= 1'($urandom);
      l1m_asid         <= 1'($urandom);
      l1m_vmid         <= 1'($urandom);
      l1m_s_root       <= 1'($urandom);
      l1m_g_root       <= 1'($urandom);
      l1m_must_walk    <= $urandom_range(3) == 0;
      l1m_access       <= 2'($urandom_range(2));
      l1m_alloc_offer  <= $urandom_range(2) == 0;
      l1m_alloc_tag    <= 3'($urandom);
      l1m_alloc_offset <= 1'($urandom);
      l1m_fill_offer   <= $urandom_range(2) == 0;
      l1m_fill_pick    <= 2'($urandom);
      l1m_fill_retry   <= $urandom_range(5) == 0;
      l1m_miss_ready   <= cycle % 1000 < 500 ? 1'b1 : 1'($urandom);
      if ($urandom_range(99) == 0) begin
        l1m_live_asid    <= 1'($urandom);
        l1m_live_vmid    <= 1'($urandom);
        l1m_live_vs_bare <= 1'($urandom);
        l1m_live_s_root  <= 1'($urandom);
        l1m_live_g_root  <= 1'($urandom);
      end

      // Agent online for long stretches, offline now and then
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

      // Distributor acks and ACKs withheld in some periods, so timeouts occur
      dist_rq_offer     <= $urandom_range(3) == 0;
      dist_rq_slot      <= 1'($urandom);
      dist_rq_seq       <= 2'($urandom);
      dist_rq_two       <= $urandom_range(3) == 0;
      dist_rq_local     <= 2'($urandom);
      dist_rq_remote    <= 2'($urandom);
      dist_agent_pop    <= 2'($urandom);
      dist_walker_pop   <= $urandom_range(3) != 0;
      dist_walker_step  <= 1'($urandom);
      dist_offline      <= $urandom_range(15) == 0 ? 2'($urandom) : 2'b00;
      dist_ack_pick     <= cycle % 1000 < 700 ? 2'($urandom) : 2'b00;
      dist_ack_skip     <= $urandom_range(7) == 0 ? 2'($urandom) : 2'b00;
      dist_take_pick    <= 1'($urandom);
      dist_take_slot    <= 1'($urandom);
      dist_res_pick     <= cycle % 1000 < 700 ? $urandom_range(3) == 0 : 1'b0;
      dist_res_slot     <= 1'($urandom);
      dist_res_skip     <= $urandom_range(7) == 0 ? 2'($urandom) : 2'b00;
      dist_wr_ready     <= $urandom_range(2) != 0;
      dist_rsp_pick     <= 1'($urandom);
      dist_rsp_err      <= $urandom_range(31) == 0;
      dist_err_ready    <= $urandom_range(3) != 0;

      // Wait buffer
      wait_put_offer     <= $urandom_range(2) == 0;
      wait_put_tag       <= TAG_W'($urandom);
      wait_put_kind      <= 2'($urandom);
      wait_put_miss_id   <= 2'($urandom);
      wait_put_access    <= 2'($urandom_range(2));
      wait_answer_valid  <= $urandom_range(3) == 0;
      wait_answer_id     <= 2'($urandom);
      wait_answer_result <= 2'($urandom_range(2));
      wait_answer_dep    <= 1'($urandom);
      wait_answer_walk   <= 1'($urandom);
      wait_answer_access <= 2'($urandom_range(2));
      wait_owner_tag     <= TAG_W'($urandom);
      wait_owner_done    <= 1'($urandom);
      wait_wake          <= $urandom_range(3) == 0;
      wait_miss_busy     <= L1_MISSES'($urandom);
      wait_alloc_replay  <= 1'($urandom);
      wait_alloc_tag     <= TAG_W'($urandom);
      wait_done_valid    <= $urandom_range(3) == 0;
      wait_done_tag      <= TAG_W'($urandom);
      wait_record_tag    <= TAG_W'($urandom);

      // Link trackers get mostly well-formed ACKs and HELLO_ACKs to this
      // cluster, with the right generation most of the time
      track_gen_step     <= $urandom_range(3) == 0;
      track_rx_offer     <= $urandom_range(2) == 0;
      track_rx_kind      <= $urandom_range(7) == 0 ? 2'($urandom) : 2'($urandom_range(1) * 2);
      track_rx_src       <= $urandom_range(15) == 0 ? 2'($urandom) : 2'($urandom_range(1, 2));
      track_rx_dst       <= $urandom_range(15) == 0;
      track_rx_tracker   <= 1'($urandom);
      track_rx_seq       <= 2'($urandom);
      track_rx_gen       <= $urandom_range(3) == 0 ? XC_GEN_W'($urandom) : track_gen;
      track_rx_head      <= $urandom_range(15) != 0;
      track_rx_tail      <= $urandom_range(15) != 0;
      track_alloc_offer  <= $urandom_range(3) == 0;
      track_alloc_peer   <= 1'($urandom);
      track_alloc_slot   <= 1'($urandom);
      track_cancel_valid <= $urandom_range(31) == 0;
      track_cancel_slot  <= 1'($urandom);
      track_hello_offer  <= $urandom_range(63) == 0;
      track_hello_peer   <= 1'($urandom);
      track_rx_hold      <= $urandom_range(3) == 0;
      track_res_ready    <= $urandom_range(3) != 0;
      track_err_ready    <= $urandom_range(3) != 0;

      // Remote-origin contexts, REQs of both trackers and rare HELLOs
      recv_msg_offer   <= $urandom_range(2) == 0;
      recv_msg_hello   <= $urandom_range(31) == 0;
      recv_msg_src     <= 1'($urandom);
      recv_msg_tracker <= 1'($urandom);
      recv_msg_seq     <= 2'($urandom);
      recv_msg_two     <= 1'($urandom);
      recv_msg_harts   <= 2'($urandom);
      recv_hello_take  <= $urandom_range(3) == 0;
      recv_rmt_ready   <= $urandom_range(2) == 0;
      recv_done_offer  <= $urandom_range(3) == 0;
      recv_done_pick   <= 2'($urandom);
      recv_done_word   <= 4'($urandom);
      recv_ack_ready   <= $urandom_range(3) != 0;
    end
  end

  // One link generation for each life of the checker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_gen <= XC_GEN_W'($urandom);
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
