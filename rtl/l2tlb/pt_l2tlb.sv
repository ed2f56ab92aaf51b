// =============================================================================
// pt_l2tlb.sv : per-hart L2 TLB slice
// =============================================================================

`include "pt_assert.svh"

module pt_l2tlb
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import pt_l2tlb_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which lint reads as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Live context of the hart, registered at the top
    input pt_hart_ctx_t live_csr_i,

    // ITLB misses
    input  logic         imiss_valid_i,
    output logic         imiss_ready_o,
    input  pt_miss_req_t imiss_i,
    output logic         ifill_valid_o,
    output pt_fill_t     ifill_o,

    // DTLB misses
    input  logic         dmiss_valid_i,
    output logic         dmiss_ready_o,
    input  pt_miss_req_t dmiss_i,
    output logic         dfill_valid_o,
    output pt_fill_t     dfill_o,

    // Walker
    output logic         walk_valid_o,
    input  logic         walk_ready_i,
    output pt_walk_req_t walk_o,
    input  logic         walk_rsp_valid_i,
    input  pt_fill_t     walk_rsp_i,
    output logic         walk_rsp_credit_o,

    // Shootdown agent
    input  logic                       hold_i,
    input  logic                       epoch_bump_i,
    output logic      [   EPOCH_W-1:0] epoch_o,
    input  logic                       flush_i,
    output logic                       drained_o,
    output logic                       busy_o,
    output logic                       starving_o,
    input  logic                       purge_valid_i,
    output logic                       purge_ready_o,
    input  pt_purge_t                  purge_i,
    output logic      [AGENT_FIFO-1:0] purge_done_o,

    // Error log
    output logic    err_valid_o,
    output pt_err_t err_o,

    // Events
    output logic            miss_event_o,
    output logic            merge_event_o,
    output logic            stale_event_o,
    output pt_purge_count_t purge_count_o
);

  // ===========================================================================
  // Declarations
  // ===========================================================================
  // One op record runs S2 to S4 and each stage uses part of it. Only the op
  // kind is reset; the rest of the record is qualified by it.
  // verilator lint_off UNUSEDSIGNAL
  pt_l2_op_t                        s2_data_q;
  pt_l2_op_t                        s3_data_q;
  pt_l2_op_t                        s4_data_q;
  pt_l2_op_t                        s4_op;
  // verilator lint_on UNUSEDSIGNAL
  pt_l2_op_e                        s2_kind_q;
  pt_l2_op_e                        s3_kind_q;
  pt_l2_op_e                        s4_kind_q;
  pt_l2_op_t                        s2_op;
  logic                             s2_reads;
  pt_l2_op_t                        s3_op;
  pt_fill_t                         s2_fill_q;
  pt_fill_t                         s3_fill_q;

  // S1
  logic                             purge_op_valid;
  pt_l2_op_t                        purge_op;
  pt_l2_op_t                        fill_op;
  pt_l2_op_t                        iop;
  pt_l2_op_t                        dop;
  pt_l2_op_t                        s1_op;
  logic                             live_q;
  logic                             s1_block;
  logic                             s2_writes_q;
  logic                             s3_writes_q;
  logic                             s3_fill_op_q;
  logic                             purge_go;
  logic                             fill_room;
  logic                             s2_writes;
  logic                             held_fill_go;
  logic                             bypass_fill_go;
  logic                             rsp_valid;
  logic                             rsp_held;
  pt_fill_t                         rsp;
  logic                             rsp_take;
  logic                             rsp_stale;
  logic                             walk_drop;
  logic                             imiss_go;
  logic                             dmiss_go;
  logic                             grant_purge;
  logic                             grant_fill;
  logic                             grant_retire;
  logic                             retire_valid;
  logic           [  MSHR_ID_W-1:0] retire_id;
  pt_l2_op_t                        retire_op;
  pt_fill_t                         retire_fill;
  logic                             grant_i;
  logic                             grant_d;
  logic                             prefer_d_q;
  logic           [ FULL_VPN_W-1:0] fill_vpn;
  pt_wctx_t                         fill_ctx;

  // S3
  pt_l2_entry_t   [   ALL_WAYS-1:0] s3_entry;
  logic           [   ALL_WAYS-1:0] s3_valid;
  logic           [     PLRU_W-1:0] s3_plru;
  logic           [ MID_PLRU_W-1:0] s3_mid_plru;
  logic           [   ALL_WAYS-1:0] s3_hit;
  logic           [   ALL_WAYS-1:0] s3_same;
  logic           [   ALL_WAYS-1:0] s3_cover;
  logic           [   ALL_WAYS-1:0] s3_perr;
  pt_l2_probe_t   [  PROBE_CTX-1:0] probe;
  pt_l2_sweep_t   [SWEEP_SLOTS-1:0] sweep;
  pt_l2_entry_t                     s3_hit_entry;
  logic           [  ALL_WAY_W-1:0] s3_hit_way;
  logic           [  ALL_WAY_W-1:0] s3_victim;
  // The page and size of the stored piece are not written
  // verilator lint_off UNUSEDSIGNAL
  pt_tlb_entry_t                    s3_leaf;
  // verilator lint_on UNUSEDSIGNAL
  pt_tlb_entry_t                    s3_answer;
  pt_l2_entry_t                     s3_write;

  // S4
  logic           [   ALL_WAYS-1:0] s4_hit_q;
  logic           [   ALL_WAYS-1:0] s4_clear_q;
  logic           [   ALL_WAYS-1:0] s4_perr_q;
  logic           [  ALL_WAY_W-1:0] s4_hit_way_q;
  logic           [  ALL_WAY_W-1:0] s4_write_way_q;
  pt_tlb_entry_t                    s4_answer_q;
  pt_l2_entry_t                     s4_write_q;
  pt_result_e                       s4_result_q;
  pt_fault_info_t                   s4_fault_q;
  logic                             s4_lookup;
  logic                             s4_fill;
  logic                             s4_hit_one;
  logic                             s4_answer_hit;
  logic                             s4_to_mshr;
  logic                             s4_stale;
  logic                             s4_lost;
  logic                             s4_write;
  logic           [   ALL_WAYS-1:0] s4_clear;
  logic                             s4_join;
  logic           [  L1_MISSES-1:0] fill_iwait;
  logic           [  L1_MISSES-1:0] fill_dwait;
  pt_access_e     [  L1_MISSES-1:0] iwait_access;
  logic           [  L1_MISSES-1:0] iwait_priv_u;
  logic           [  L1_MISSES-1:0] iwait_hlvx;
  pt_access_e     [  L1_MISSES-1:0] dwait_access;
  logic           [  L1_MISSES-1:0] dwait_priv_u;
  logic           [  L1_MISSES-1:0] dwait_hlvx;
  logic           [  L1_MISSES-1:0] inew;
  logic           [  L1_MISSES-1:0] dnew;
  pt_result_e     [  L1_MISSES-1:0] iresult;
  pt_result_e     [  L1_MISSES-1:0] dresult;

  // Purge and status
  logic                             all_clear;
  logic                             s_clear;
  logic                             gpa_clear;
  logic           [    GHASH_W-1:0] gpa_hash_first;
  logic           [    GHASH_W-1:0] gpa_hash_last;
  logic                             frag_clear;
  logic                             frag_scope_vs;
  logic                             frag_keep_global;
  logic                             mshr_full;
  logic                             mshr_busy;
  logic                             purge_ready;
  logic                             ianswer_pending;
  logic                             danswer_pending;

  // ===========================================================================
  // S1: arbitrate and address the RAMs
  // ===========================================================================
  function automatic pt_l2_op_t lookup_op(input pt_miss_req_t miss, input logic port_d);
    pt_l2_op_t op;
    op           = '0;
    op.kind      = OP_LOOKUP;
    op.port_d    = port_d;
    op.miss      = miss;
    op.set       = miss.vpn[SET_W-1:0];
    op.mid_set   = miss.vpn[MID_LSB+:SP_SET_W];
    op.big_set   = miss.vpn[BIG_LSB+:SP_SET_W];
    op.sp_enable = 1'b1;
    return op;
  endfunction

  assign iop = lookup_op(imiss_i, 1'b0);
  assign dop = lookup_op(dmiss_i, 1'b1);

  always_comb begin
    fill_op           = '0;
    fill_op.kind      = OP_FILL;
    fill_op.miss.vpn  = fill_vpn;
    fill_op.miss.ctx  = fill_ctx;
    fill_op.mshr      = rsp.id;
    fill_op.target    = fill_target(rsp.entry.size);
    fill_op.writes    = rsp.result == RES_LEAF;
    fill_op.set       = fill_vpn[SET_W-1:0];
    fill_op.mid_set   = fill_vpn[MID_LSB+:SP_SET_W];
    fill_op.big_set   = fill_vpn[BIG_LSB+:SP_SET_W];
    fill_op.sp_enable = 1'b1;
  end

  // A stale MSHR that never sent its walk passes as a fill that answers retry
  always_comb begin
    retire_op          = '0;
    retire_op.kind     = OP_FILL;
    retire_op.mshr     = retire_id;
    retire_fill        = '0;
    retire_fill.id     = retire_id;
    retire_fill.result = RES_RETRY;
  end

  // A writing fill in S2 has read its set but not written it yet. A lookup
  // that would read the same set now would miss the fill, so it waits a cycle.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic waits_for_fill(input pt_l2_op_t op, input pt_l2_op_t fill,
                                          input logic fill_writes);
    logic same_set;
    unique case (fill.target)
      ARR_4K:  same_set = op.set == fill.set;
      ARR_MID: same_set = op.mid_set == fill.mid_set;
      default: same_set = op.big_set == fill.big_set;
    endcase
    return fill_writes && same_set;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The fill in S3 writes its RAM in the next cycle, when the op issued now
  // would read, so nothing issues. Nothing is taken before the first clock
  // after reset either.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign s1_block  = !live_q || s3_writes_q;

  // ---------------------------------------------------------------------------
  // Walk results
  // ---------------------------------------------------------------------------
  // Every result is taken into the buffer, so the walker needs no ready and a
  // slice held by a sweep stalls no other hart. A credit goes back for each
  // result that leaves.
  pt_l2tlb_rsp u_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rsp_valid_i (walk_rsp_valid_i),
      .rsp_i       (walk_rsp_i),
      .credit_o    (walk_rsp_credit_o),
      .head_valid_o(rsp_valid),
      .head_held_o (rsp_held),
      .head_o      (rsp),
      .take_i      (rsp_take)
  );

  // A purge step or a fill behind a writing fill in S2 waits a cycle whatever
  // its set. The probe's set comes from an adder, and comparing it would put
  // the adder on the purge engine's own step count.
  assign s2_writes      = s2_writes_q;
  assign purge_go       = purge_op_valid && !s2_writes;
  assign fill_room      = !s1_block && !purge_op_valid && !s2_writes;
  // A result held in the buffer goes ahead of the lookups. One arriving now
  // takes S1 only when no lookup or retirement wants it, and is buffered
  // otherwise. This keeps the walker's wires off the L1 ready outputs.
  assign held_fill_go   = rsp_held && fill_room;
  assign bypass_fill_go = !rsp_held && walk_rsp_valid_i && fill_room;
  // A stale MSHR's result needs no pipeline slot and leaves at once
  assign walk_drop      = rsp_valid && !grant_fill && live_q && rsp_stale;
  assign rsp_take       = grant_fill || walk_drop;
  assign imiss_go       = imiss_valid_i && !hold_i && !mshr_full
                          && !waits_for_fill(iop, s2_op, s2_writes);
  assign dmiss_go       = dmiss_valid_i && !hold_i && !mshr_full
                          && !waits_for_fill(dop, s2_op, s2_writes);

  always_comb begin
    grant_purge  = 1'b0;
    grant_fill   = 1'b0;
    grant_retire = 1'b0;
    grant_i      = 1'b0;
    grant_d      = 1'b0;
    if (!s1_block) begin
      if (purge_op_valid) begin
        grant_purge = purge_go;
      end else if (held_fill_go) begin
        grant_fill = 1'b1;
      end else if (retire_valid) begin
        grant_retire = 1'b1;
      end else if (dmiss_go && (prefer_d_q || !imiss_go)) begin
        grant_d = 1'b1;
      end else if (imiss_go) begin
        grant_i = 1'b1;
      end else if (bypass_fill_go) begin
        grant_fill = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_d_q <= 1'b0;
    end else if (grant_i || grant_d) begin
      prefer_d_q <= grant_i;
    end
  end

  always_comb begin
    s1_op = '0;
    if (grant_purge) begin
      s1_op = purge_op;
    end else if (grant_fill) begin
      s1_op = fill_op;
    end else if (grant_retire) begin
      s1_op = retire_op;
    end else if (grant_d) begin
      s1_op = dop;
    end else if (grant_i) begin
      s1_op = iop;
    end
  end

  assign purge_ready_o = purge_ready && live_q;
  assign imiss_ready_o = grant_i;
  assign dmiss_ready_o = grant_d;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================
  // Writing fills are flagged as they enter S2, which keeps the op decode of
  // S2 and S3 off the S1 grant. Fills are flagged again as they enter S3,
  // which keeps the op kind off the S3 hit and answer select.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_kind_q    <= OP_NONE;
      s3_kind_q    <= OP_NONE;
      s4_kind_q    <= OP_NONE;
      s2_writes_q  <= 1'b0;
      s3_writes_q  <= 1'b0;
      s3_fill_op_q <= 1'b0;
    end else begin
      s2_kind_q    <= s1_op.kind;
      s3_kind_q    <= s2_op.kind;
      s4_kind_q    <= s3_op.kind;
      s2_writes_q  <= s1_op.kind == OP_FILL && s1_op.writes;
      s3_writes_q  <= s2_writes_q;
      s3_fill_op_q <= s2_op.kind == OP_FILL;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_data_q <= s1_op;
    s3_data_q <= s2_op;
    s4_data_q <= s3_op;
    if (grant_fill) begin
      s2_fill_q <= rsp;
    end else if (grant_retire) begin
      s2_fill_q <= retire_fill;
    end
    s3_fill_q <= s2_fill_q;
  end

  assign s2_reads = s2_op.kind inside {OP_LOOKUP, OP_PROBE, OP_SWEEP}
                    || (s2_op.kind == OP_FILL && s2_op.writes);

  always_comb begin
    s2_op      = s2_data_q;
    s2_op.kind = s2_kind_q;
    s3_op      = s3_data_q;
    s3_op.kind = s3_kind_q;
    s4_op      = s4_data_q;
    s4_op.kind = s4_kind_q;
  end

  // ===========================================================================
  // S2 read, S3 compare: arrays
  // ===========================================================================
  pt_l2tlb_array u_array (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rd_valid_i        (s2_reads),
      .rd_set_i          (s2_op.set),
      .rd_mid_set_i      (s2_op.mid_set),
      .rd_big_set_i      (s2_op.big_set),
      .s3_set_i          (s3_op.set),
      .s3_mid_set_i      (s3_op.mid_set),
      .s3_entry_o        (s3_entry),
      .s3_valid_o        (s3_valid),
      .s3_plru_o         (s3_plru),
      .s3_mid_plru_o     (s3_mid_plru),
      .s4_set_i          (s4_op.set),
      .s4_mid_set_i      (s4_op.mid_set),
      .s4_big_set_i      (s4_op.big_set),
      .wr_valid_i        (s4_write),
      .wr_way_i          (s4_write_way_q),
      .wr_entry_i        (s4_write_q),
      .clear_i           (s4_clear),
      .touch_valid_i     (s4_answer_hit || s4_write),
      .touch_way_i       (s4_fill ? s4_write_way_q : s4_hit_way_q),
      .flush_i           (flush_i),
      .all_clear_i       (all_clear),
      .s_clear_i         (s_clear),
      .gpa_clear_i       (gpa_clear),
      .gpa_hash_first_i  (gpa_hash_first),
      .gpa_hash_last_i   (gpa_hash_last),
      .frag_clear_i      (frag_clear),
      .frag_scope_vs_i   (frag_scope_vs),
      .frag_keep_global_i(frag_keep_global)
  );

  pt_l2tlb_compare u_compare (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s2_op_i        (s2_op),
      .s2_reads_i     (s2_reads),
      .s2_fill_entry_i(s2_fill_q.entry),
      .op_i           (s3_op),
      .entry_i        (s3_entry),
      .valid_i        (s3_valid),
      .probe_i        (probe),
      .sweep_i        (sweep),
      .hit_o          (s3_hit),
      .same_o         (s3_same),
      .cover_o        (s3_cover),
      .parity_error_o (s3_perr)
  );

  // ===========================================================================
  // S3: select the hit, build the answer and the fill's write
  // ===========================================================================
  always_comb begin
    s3_hit_entry = '0;
    for (int unsigned way = 0; way < ALL_WAYS; way++) begin
      s3_hit_entry |= s3_hit[way] ? s3_entry[way] : '0;
    end
  end

  assign s3_hit_way = first_way(s3_hit);

  // Stored entry: the walker's leaf, with leaves above 1 GiB kept as the 1 GiB
  // piece that holds the VA
  always_comb begin
    logic [PPN_W-1:0] piece_mask;
    piece_mask  = '0;
    s3_leaf     = s3_fill_q.entry;
    if (s3_fill_q.entry.size > PG_1G) begin
      piece_mask = PPN_W'((64'd1 << pt_size_shift(s3_fill_q.entry.size)) -
                          1) & ~PPN_W'((64'd1 << pt_size_shift(PG_1G)) - 1);
      s3_leaf.frag = 1'b1;
      s3_leaf.ppn = (s3_fill_q.entry.ppn & ~piece_mask) | (PPN_W'(s3_op.miss.vpn) & piece_mask);
    end
  end

  // Built from the leaf alone, which keeps the RAM read out of its path. The
  // NATIVE build has no G stage and stores its G permissions as constants, so
  // the four equal bits never merge into one register that drives every RAM.
  // Its guest marks have no flops and are written as zeros for the parity.
  always_comb begin
    s3_write         = '0;
    s3_write.tag     = s3_op.miss.vpn[VPN_W-1:SET_W];
    s3_write.asid    = s3_leaf.asid;
    s3_write.vmid    = s3_leaf.vmid;
    s3_write.glb     = s3_leaf.glb;
    s3_write.virt    = s3_leaf.virt;
    s3_write.vs_bare = s3_leaf.vs_bare;
    s3_write.ppn     = s3_leaf.ppn;
    s3_write.perm    = s3_leaf.perm;
    s3_write.gperm   = HYP ? s3_leaf.gperm : '1;
    s3_write.frag    = s3_leaf.frag;
    s3_write.gbig    = HYP && s3_leaf.gbig;
    s3_write.ghash   = HYP ? s3_leaf.ghash : '0;
    s3_write.parity  = entry_parity(s3_write);
  end

  // Answer entry: the hit for a lookup, the walker's whole leaf for a fill. The
  // L1 holds leaves of every size, so only the RAM word is cut to a piece.
  always_comb begin
    s3_answer     = s3_fill_q.entry;
    s3_answer.vpn = s3_op.miss.vpn[VPN_W-1:0];
    if (!s3_fill_op_q) begin
      s3_answer.size = s3_hit[SP_BASE+:MID_WAYS] != '0 ? PG_2M : s3_hit[BIG_INDEX] ? PG_1G : PG_4K;
      s3_answer.asid = s3_hit_entry.asid;
      s3_answer.vmid = s3_hit_entry.vmid;
      s3_answer.glb = s3_hit_entry.glb;
      s3_answer.virt = s3_hit_entry.virt;
      s3_answer.vs_bare = s3_hit_entry.vs_bare;
      s3_answer.ppn = s3_hit_entry.ppn;
      s3_answer.perm = s3_hit_entry.perm;
      s3_answer.gperm = HYP ? s3_hit_entry.gperm : '1;
      s3_answer.frag = s3_hit_entry.frag;
      s3_answer.gbig = s3_hit_entry.gbig;
      s3_answer.ghash = s3_hit_entry.ghash;
    end
  end

  // Fill way: the copy of the page if the set holds one, else first invalid,
  // else PLRU. The 1 GiB array has one way.
  always_comb begin
    logic [ L2_WAYS-1:0] small_free;
    logic [MID_WAYS-1:0] mid_free;
    small_free = ~s3_valid[L2_WAYS-1:0];
    mid_free   = ~s3_valid[SP_BASE+:MID_WAYS];
    if (s3_same != '0) begin
      s3_victim = first_way(s3_same);
    end else begin
      unique case (s3_op.target)
        ARR_4K: begin
          s3_victim = small_free != '0 ? first_way(ALL_WAYS'(small_free)) :
              ALL_WAY_W'(plru8_victim(s3_plru));
        end
        ARR_MID: begin
          s3_victim = mid_free != '0 ? ALL_WAY_W'(SP_BASE) + first_way(ALL_WAYS'(mid_free)) :
              ALL_WAY_W'(SP_BASE) + ALL_WAY_W'(plru3_victim(s3_mid_plru));
        end
        default: s3_victim = ALL_WAY_W'(BIG_INDEX);
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    s4_hit_q       <= s3_hit;
    s4_perr_q      <= s3_perr;
    s4_clear_q     <= s3_cover | s3_perr;
    s4_hit_way_q   <= s3_hit_way;
    s4_write_way_q <= s3_victim;
    s4_answer_q    <= s3_answer;
    s4_write_q     <= s3_write;
    s4_result_q    <= s3_fill_q.result;
    s4_fault_q     <= s3_fill_q.fault;
  end

  // ===========================================================================
  // S4: answer, allocate, write and clear
  // ===========================================================================
  assign s4_lookup     = s4_op.kind == OP_LOOKUP;
  assign s4_fill       = s4_op.kind == OP_FILL;
  assign s4_hit_one    = s4_hit_q != '0 && (s4_hit_q & (s4_hit_q - 1'b1)) == '0;

  // A must-walk miss is never answered from the array. Two hits are both
  // invalidated and the lookup walks. A parity error anywhere in the sets read
  // also makes the lookup walk, because the failing way may have been the
  // true hit.
  assign s4_answer_hit = s4_lookup && s4_hit_one && !s4_op.miss.must_walk && s4_perr_q == '0;
  assign s4_to_mshr    = s4_lookup && !s4_answer_hit;
  // A fill whose MSHR's context has changed since it was taken still answers
  assign s4_write      = s4_fill && s4_op.writes && !s4_stale && !s4_lost;

  always_comb begin
    s4_clear = s4_clear_q;
    if (s4_lookup && !s4_hit_one) begin
      s4_clear |= s4_hit_q;
    end
  end

  pt_l2tlb_mshr u_mshr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hold_i        (hold_i),
      .epoch_bump_i  (epoch_bump_i),
      .purge_valid_i (purge_valid_i && purge_ready_o),
      .purge_action_i(purge_i.action),
      .live_csr_i    (live_csr_i),
      .s1_id_i       (rsp.id),
      .s1_vpn_o      (fill_vpn),
      .s1_ctx_o      (fill_ctx),
      .s3_miss_i     (s3_op.miss),
      .miss_valid_i  (s4_to_mshr),
      .miss_port_d_i (s4_op.port_d),
      .miss_i        (s4_op.miss),
      .miss_join_o   (s4_join),
      .fill_valid_i  (s4_fill),
      .fill_id_i     (s4_op.mshr),
      .fill_iwait_o  (fill_iwait),
      .fill_dwait_o  (fill_dwait),
      .fill_stale_o  (s4_stale),
      .fill_lost_o   (s4_lost),
      .s3_result_i   (s3_fill_q.result),
      .s3_size_i     (s3_fill_q.entry.size),
      .s3_frag_i     (s3_fill_q.entry.frag),
      .iwait_access_o(iwait_access),
      .iwait_priv_u_o(iwait_priv_u),
      .iwait_hlvx_o  (iwait_hlvx),
      .dwait_access_o(dwait_access),
      .dwait_priv_u_o(dwait_priv_u),
      .dwait_hlvx_o  (dwait_hlvx),
      .drop_id_i     (rsp.id),
      .drop_result_i (rsp.result),
      .drop_size_i   (rsp.entry.size),
      .drop_frag_i   (rsp.entry.frag),
      .drop_stale_o  (rsp_stale),
      .drop_valid_i  (walk_drop),
      .retire_valid_o(retire_valid),
      .retire_id_o   (retire_id),
      .retire_grant_i(grant_retire),
      .walk_valid_o  (walk_valid_o),
      .walk_ready_i  (walk_ready_i),
      .walk_o        (walk_o),
      .epoch_o       (epoch_o),
      .full_o        (mshr_full),
      .any_valid_o   (mshr_busy),
      .starving_o    (starving_o)
  );

  // ---------------------------------------------------------------------------
  // Answers to the L1 ports
  // ---------------------------------------------------------------------------
  // A fault that depends on the access goes only to waiters that made the same
  // access; the others ask again.
  function automatic pt_result_e waiter_result(input pt_access_e access, input logic priv_u,
                                               input logic hlvx);
    if (s4_stale || s4_result_q == RES_RETRY) begin
      return RES_RETRY;
    end
    if (s4_result_q == RES_FAULT && s4_fault_q.dep
        && (access != s4_fault_q.access || priv_u != s4_fault_q.priv_u
            || hlvx != s4_fault_q.hlvx)) begin
      return RES_RETRY;
    end
    return s4_result_q;
  endfunction

  always_comb begin
    inew    = '0;
    dnew    = '0;
    iresult = '{default: RES_LEAF};
    dresult = '{default: RES_LEAF};
    if (s4_answer_hit) begin
      if (s4_op.port_d) begin
        dnew[s4_op.miss.id] = 1'b1;
      end else begin
        inew[s4_op.miss.id] = 1'b1;
      end
    end
    if (s4_fill) begin
      inew = fill_iwait;
      dnew = fill_dwait;
      for (int unsigned i = 0; i < L1_MISSES; i++) begin
        iresult[i] = waiter_result(iwait_access[i], iwait_priv_u[i], iwait_hlvx[i]);
        dresult[i] = waiter_result(dwait_access[i], dwait_priv_u[i], dwait_hlvx[i]);
      end
    end
  end

  pt_l2tlb_answer u_ianswer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .new_i       (inew),
      .new_result_i(iresult),
      .new_entry_i (s4_answer_q),
      .new_fault_i (s4_fault_q),
      .fill_valid_o(ifill_valid_o),
      .fill_o      (ifill_o),
      .pending_o   (ianswer_pending)
  );

  pt_l2tlb_answer u_danswer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .new_i       (dnew),
      .new_result_i(dresult),
      .new_entry_i (s4_answer_q),
      .new_fault_i (s4_fault_q),
      .fill_valid_o(dfill_valid_o),
      .fill_o      (dfill_o),
      .pending_o   (danswer_pending)
  );

  // ===========================================================================
  // Purge engine
  // ===========================================================================
  pt_l2tlb_purge u_purge (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .purge_valid_i     (purge_valid_i && live_q),
      .purge_ready_o     (purge_ready),
      .purge_i           (purge_i),
      .purge_done_o      (purge_done_o),
      .op_valid_o        (purge_op_valid),
      .op_o              (purge_op),
      .op_grant_i        (grant_purge),
      .probe_o           (probe),
      .sweep_o           (sweep),
      .probe_last_i      (s4_op.kind == OP_PROBE && s4_op.last),
      .probe_ctx_i       (s4_op.probe_ctx),
      .sweep_last_i      (s4_op.kind == OP_SWEEP ? s4_op.sweep_last : '0),
      .all_clear_o       (all_clear),
      .s_clear_o         (s_clear),
      .gpa_clear_o       (gpa_clear),
      .gpa_hash_first_o  (gpa_hash_first),
      .gpa_hash_last_o   (gpa_hash_last),
      .frag_clear_o      (frag_clear),
      .frag_scope_vs_o   (frag_scope_vs),
      .frag_keep_global_o(frag_keep_global)
  );

  // ===========================================================================
  // Status and errors
  // ===========================================================================
  logic s2_to_s4_request;
  logic s2_to_s4_any;

  assign s2_to_s4_request = s2_op.kind inside {OP_LOOKUP, OP_FILL}
                            || s3_op.kind inside {OP_LOOKUP, OP_FILL}
                            || s4_op.kind inside {OP_LOOKUP, OP_FILL};
  assign s2_to_s4_any = s2_op.kind != OP_NONE || s3_op.kind != OP_NONE || s4_op.kind != OP_NONE;

  assign drained_o = !s2_to_s4_request && !ianswer_pending && !danswer_pending;
  assign busy_o = mshr_busy || s2_to_s4_any || ianswer_pending || danswer_pending;

  // Error detail: [0] superpage array, [15:8] set, [19:16] way in its array.
  // A multiple hit adds the second hit at bit 32.
  localparam int unsigned ERR_SET_LSB    = 8;
  localparam int unsigned ERR_WAY_LSB    = 16;
  localparam int unsigned ERR_SECOND_LSB = 32;

  function automatic logic [ERR_WAY_LSB+3:0] way_detail(input logic [ALL_WAY_W-1:0] way);
    logic [ERR_WAY_LSB+3:0] detail;
    logic                   sp;
    sp                                = way >= ALL_WAY_W'(SP_BASE);
    detail                            = '0;
    detail[0]                         = sp;
    detail[ERR_SET_LSB+:SET_W]        = !sp ? s4_op.set
                                      : way == ALL_WAY_W'(BIG_INDEX) ? SET_W'(s4_op.big_set)
                                      : SET_W'(s4_op.mid_set);
    detail[ERR_WAY_LSB+:ALL_WAY_W]    = sp ? way - ALL_WAY_W'(SP_BASE) : way;
    return detail;
  endfunction

  logic                    err_valid_q;
  pt_err_t                 err_q;
  logic                    err_parity;
  logic                    err_multi;
  logic    [ALL_WAY_W-1:0] multi_first;
  logic    [ALL_WAY_W-1:0] multi_second;

  assign err_parity   = s4_op.kind != OP_NONE && s4_perr_q != '0;
  assign err_multi    = s4_lookup && s4_hit_q != '0 && !s4_hit_one;
  assign multi_first  = first_way(s4_hit_q);
  assign multi_second = first_way(s4_hit_q & ~(ALL_WAYS'(1) << multi_first));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= err_parity || err_multi;
      if (err_parity) begin
        err_q.kind <= ERR_L2_PARITY;
        err_q.hart <= '0;
        err_q.info <= 56'(way_detail(first_way(s4_perr_q)));
      end else if (err_multi) begin
        err_q.kind                              <= ERR_L2_MULTIHIT;
        err_q.hart                              <= '0;
        err_q.info                              <= 56'(way_detail(multi_first));
        err_q.info[ERR_SECOND_LSB+:ERR_WAY_LSB+4] <= way_detail(multi_second);
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic miss_event_q;
  logic merge_event_q;
  logic stale_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_event_q  <= 1'b0;
      merge_event_q <= 1'b0;
      stale_event_q <= 1'b0;
    end else begin
      miss_event_q  <= s4_to_mshr;
      merge_event_q <= s4_join;
      stale_event_q <= s4_fill && s4_stale;
    end
  end

  assign miss_event_o  = miss_event_q;
  assign merge_event_o = merge_event_q;
  assign stale_event_o = stale_event_q;

  // Entries removed by actions, probes and wide clears alike
  pt_l2tlb_census u_census (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s3_set_i          (s3_op.set),
      .s3_mid_set_i      (s3_op.mid_set),
      .s3_big_set_i      (s3_op.big_set),
      .s3_valid_i        (s3_valid),
      .s3_entry_i        (s3_entry),
      .s4_set_i          (s4_op.set),
      .s4_mid_set_i      (s4_op.mid_set),
      .s4_big_set_i      (s4_op.big_set),
      .s4_clear_i        (s4_clear),
      .s4_write_i        (s4_write),
      .s4_write_way_i    (s4_write_way_q),
      .s4_write_entry_i  (s4_write_q),
      .s4_purge_i        (s4_op.kind inside {OP_PROBE, OP_SWEEP}),
      .s4_probe_i        (s4_op.kind == OP_PROBE),
      .flush_i           (flush_i),
      .all_clear_i       (all_clear),
      .s_clear_i         (s_clear),
      .gpa_clear_i       (gpa_clear),
      .gpa_hash_first_i  (gpa_hash_first),
      .gpa_hash_last_i   (gpa_hash_last),
      .frag_clear_i      (frag_clear),
      .frag_scope_vs_i   (frag_scope_vs),
      .frag_keep_global_i(frag_keep_global),
      .count_o           (purge_count_o)
  );

  // The MSHR number travels in the op
  logic unused_fill_id;
  assign unused_fill_id = ^s3_fill_q.id;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [L1_MISSES-1:0] iopen_q;
  logic [L1_MISSES-1:0] dopen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iopen_q <= '0;
      dopen_q <= '0;
    end else begin
      iopen_q <= (iopen_q | (grant_i ? L1_MISSES'(1) << imiss_i.id : '0))
                 & ~(ifill_valid_o ? L1_MISSES'(1) << ifill_o.id : '0);
      dopen_q <= (dopen_q | (grant_d ? L1_MISSES'(1) << dmiss_i.id : '0))
                 & ~(dfill_valid_o ? L1_MISSES'(1) << dfill_o.id : '0);
    end
  end

  `PT_ASSERT(l2_imiss_id_free, grant_i |-> !iopen_q[imiss_i.id])
  `PT_ASSERT(l2_dmiss_id_free, grant_d |-> !dopen_q[dmiss_i.id])
  `PT_ASSERT(l2_ifill_once, ifill_valid_o |-> iopen_q[MISS_ID_W'(ifill_o.id)])
  `PT_ASSERT(l2_dfill_once, dfill_valid_o |-> dopen_q[MISS_ID_W'(dfill_o.id)])
  `PT_ASSERT_ONEHOT0(l2_s1_one_grant, {grant_purge, grant_fill, grant_retire, grant_i, grant_d})
  `PT_ASSERT(l2_no_lookup_in_hold, hold_i |-> !grant_i && !grant_d)
  `PT_ASSERT(l2_write_leaf, s4_write |-> s4_result_q == RES_LEAF)
  `PT_ASSERT(l2_lost_not_written, s4_fill && s4_lost |-> !s4_write)
  `PT_ASSERT(l2_bubble_before_write, s4_write |-> s2_op.kind == OP_NONE)
  `PT_ASSERT(l2_writes_flagged,
             s2_writes_q == (s2_op.kind == OP_FILL && s2_op.writes)
             && s3_writes_q == (s3_op.kind == OP_FILL && s3_op.writes)
             && s3_fill_op_q == (s3_op.kind == OP_FILL))

  if (!HYP) begin : g_native_gperm
    `PT_ASSERT(l2_native_gperm, s3_op.kind == OP_FILL && s3_op.writes |-> s3_leaf.gperm == '1)
  end

  `PT_ASSERT(l2_must_walk_not_answered, s4_answer_hit |-> !s4_op.miss.must_walk)
  `PT_ASSERT_STABLE(l2_imiss_stable, imiss_valid_i, imiss_ready_o, imiss_i)
  `PT_ASSERT_STABLE(l2_dmiss_stable, dmiss_valid_i, dmiss_ready_o, dmiss_i)
  `PT_ASSERT_STABLE(l2_purge_stable, purge_valid_i, purge_ready_o, purge_i)
  `PT_ASSERT_KNOWN(l2_ready_known, {imiss_ready_o, dmiss_ready_o})

`ifdef PT_ASSERTIONS_ON
  // One walk out per MSHR. A walk is out from its request until its result
  // leaves the buffer, and its MSHR stays issued, stale or not, all that time.
  // A result only ever answers a walk that is out and not answered yet.
  logic [L2_MSHRS-1:0] walk_out_q;
  logic [L2_MSHRS-1:0] walk_back_q;
  logic                walk_sent;

  assign walk_sent = walk_valid_o && walk_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_out_q  <= '0;
      walk_back_q <= '0;
    end else begin
      walk_out_q <= (walk_out_q | (walk_sent ? L2_MSHRS'(1) << walk_o.id : '0))
                    & ~(rsp_take ? L2_MSHRS'(1) << rsp.id : '0);
      walk_back_q <= (walk_back_q | (walk_rsp_valid_i ? L2_MSHRS'(1) << walk_rsp_i.id : '0))
                     & ~(rsp_take ? L2_MSHRS'(1) << rsp.id : '0);
    end
  end

  `PT_ASSERT(l2_one_walk_out, walk_sent |-> !walk_out_q[walk_o.id])
  `PT_ASSERT(l2_result_of_walk_out, walk_rsp_valid_i |-> walk_out_q[walk_rsp_i.id]
                                                      && !walk_back_q[walk_rsp_i.id])
  `PT_ASSERT(l2_no_retire_with_walk_out, grant_retire |-> !walk_out_q[retire_id])

  for (genvar i = 0; i < L2_MSHRS; i++) begin : g_walk_out
    `PT_ASSERT(l2_walk_out_issued, walk_out_q[i] |-> u_mshr.valid_q[i] && u_mshr.issued_q[i])
  end
`endif

`ifdef PT_ASSERTIONS_ON
  // The census classes match the valid and mark flops. V=0 entries are
  // checked by class, V=1 entries in total, and every class of the census
  // too. The census lags the flops by two cycles, so the flops counted in one
  // cycle are compared with the census two cycles later. The flops are counted
  // once every 16 cycles to keep the check cheap in simulation, because a
  // miscount stays until the next flush.
  localparam int unsigned CENSUS_KINDS   = 4;
  localparam int unsigned CENSUS_CLASSES = HYP ? 6 + 3 * (1 << GHASH_W) : 3;

  // 0 V=0 not a fragment, 1 and 2 V=0 fragment by G, 3 V=1
  function automatic int unsigned entry_kind(input logic virt, input logic frag, input logic glb);
    return virt ? 3 : frag ? 1 + int'(glb) : 0;
  endfunction

  function automatic int unsigned census_count(input int unsigned kind);
    int unsigned total;
    total = 0;
    for (int unsigned index = 0; index < CENSUS_CLASSES; index++) begin
      if (index < 3 ? index == kind : kind == 3) begin
        total += int'(u_census.count_q[index]);
      end
    end
    return total;
  endfunction

  logic [3:0]  census_phase_q;
  logic        census_check_q;
  logic        census_classes_wrong;
  int unsigned flop_kinds_q   [CENSUS_KINDS];
  int unsigned flop_classes_q [CENSUS_CLASSES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      census_phase_q <= '0;
      census_check_q <= 1'b0;
    end else begin
      census_phase_q <= census_phase_q + 1'b1;
      census_check_q <= census_phase_q == 4'd1;
    end
  end

  // Guest-page marks of every entry, zero in the NATIVE build, which has none
  logic [   L2_WAYS-1:0] census_small_gbig [   L2_SETS];
  logic [   GHASH_W-1:0] census_small_ghash[   L2_SETS] [   L2_WAYS];
  logic [L2_SP_WAYS-1:0] census_sp_gbig    [L2_SP_SETS];
  logic [   GHASH_W-1:0] census_sp_ghash   [L2_SP_SETS] [L2_SP_WAYS];

  if (HYP) begin : g_census_marks
    always_comb begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        census_small_gbig[set] = u_array.g_ghash.small_gbig_q[set];
        for (int unsigned way = 0; way < L2_WAYS; way++) begin
          census_small_ghash[set][way] = u_array.g_ghash.small_ghash_q[set][way];
        end
      end
      for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
        census_sp_gbig[set] = u_array.g_ghash.sp_gbig_q[set];
        for (int unsigned way = 0; way < L2_SP_WAYS; way++) begin
          census_sp_ghash[set][way] = u_array.g_ghash.sp_ghash_q[set][way];
        end
      end
    end
  end else begin : g_census_marks
    always_comb begin
      census_small_gbig  = '{default: '0};
      census_small_ghash = '{default: '{default: '0}};
      census_sp_gbig     = '{default: '0};
      census_sp_ghash    = '{default: '{default: '0}};
    end
  end

  // One pass over the flops counts both the kinds and the classes
  always_ff @(posedge clk_i) begin
    if (census_phase_q == '0) begin
      int unsigned kinds  [CENSUS_KINDS];
      int unsigned classes[CENSUS_CLASSES];
      for (int unsigned kind = 0; kind < CENSUS_KINDS; kind++) begin
        kinds[kind] = 0;
      end
      for (int unsigned index = 0; index < CENSUS_CLASSES; index++) begin
        classes[index] = 0;
      end
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        for (int unsigned way = 0; way < L2_WAYS; way++) begin
          if (u_array.small_valid_q[set][way]) begin
            kinds[entry_kind(u_array.small_virt_q[set][way], u_array.small_frag_q[set][way],
                             u_array.small_glb_q[set][way])]++;
            classes[u_census.class_of({HYP && u_array.small_virt_q[set][way],
                                       u_array.small_frag_q[set][way],
                                       u_array.small_glb_q[set][way],
                                       census_small_gbig[set][way],
                                       census_small_ghash[set][way]})]++;
          end
        end
      end
      for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
        for (int unsigned way = 0; way < L2_SP_WAYS; way++) begin
          if (u_array.sp_valid_q[set][way]) begin
            kinds[entry_kind(u_array.sp_virt_q[set][way], u_array.sp_frag_q[set][way],
                             u_array.sp_glb_q[set][way])]++;
            classes[u_census.class_of({HYP && u_array.sp_virt_q[set][way],
                                       u_array.sp_frag_q[set][way],
                                       u_array.sp_glb_q[set][way],
                                       census_sp_gbig[set][way],
                                       census_sp_ghash[set][way]})]++;
          end
        end
      end
      flop_kinds_q   <= kinds;
      flop_classes_q <= classes;
    end
  end

  always_comb begin
    census_classes_wrong = 1'b0;
    for (int unsigned index = 0; index < CENSUS_CLASSES; index++) begin
      census_classes_wrong |= flop_classes_q[index] != int'(u_census.count_q[index]);
    end
  end

  // The compare is made in a flop, where the census and the counted flops are
  // read at the same instant.
  logic [CENSUS_KINDS:0] census_wrong_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      census_wrong_q <= '0;
    end else begin
      census_wrong_q <= '0;
      if (census_check_q) begin
        for (int unsigned kind = 0; kind < CENSUS_KINDS; kind++) begin
          census_wrong_q[kind] <= flop_kinds_q[kind] != census_count(kind);
        end
        census_wrong_q[CENSUS_KINDS] <= census_classes_wrong;
      end
    end
  end

  `PT_ASSERT(l2_census_v0, !census_wrong_q[0])
  `PT_ASSERT(l2_census_v0_frag, !census_wrong_q[1])
  `PT_ASSERT(l2_census_v0_frag_global, !census_wrong_q[2])
  `PT_ASSERT(l2_census_v1, !census_wrong_q[3])
  `PT_ASSERT(l2_census_classes, !census_wrong_q[CENSUS_KINDS])
`endif

endmodule
