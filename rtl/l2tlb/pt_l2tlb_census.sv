// =============================================================================
// pt_l2tlb_census.sv : running counts of valid L2 entries by class
// =============================================================================

`include "pt_assert.svh"

module pt_l2tlb_census
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import pt_l2tlb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // S3 op: its sets, valid flops and the entries it read
    input logic         [   SET_W-1:0] s3_set_i,
    input logic         [SP_SET_W-1:0] s3_mid_set_i,
    input logic         [SP_SET_W-1:0] s3_big_set_i,
    input logic         [ALL_WAYS-1:0] s3_valid_i,
    input pt_l2_entry_t [ALL_WAYS-1:0] s3_entry_i,

    // S4 op: clears and write at its sets
    input logic         [    SET_W-1:0] s4_set_i,
    input logic         [ SP_SET_W-1:0] s4_mid_set_i,
    input logic         [ SP_SET_W-1:0] s4_big_set_i,
    input logic         [ ALL_WAYS-1:0] s4_clear_i,
    input logic                         s4_write_i,
    input logic         [ALL_WAY_W-1:0] s4_write_way_i,
    input pt_l2_entry_t                 s4_write_entry_i,
    input logic                         s4_purge_i,
    input logic                         s4_probe_i,

    // Flop-wide clears, as the array sees them
    input logic               flush_i,
    input logic               all_clear_i,
    input logic               s_clear_i,
    input logic               gpa_clear_i,
    input logic [GHASH_W-1:0] gpa_hash_first_i,
    input logic [GHASH_W-1:0] gpa_hash_last_i,
    input logic               frag_clear_i,
    input logic               frag_scope_vs_i,
    input logic               frag_keep_global_i,

    // Entries removed by actions in this cycle, registered
    output pt_purge_count_t count_o
);

  // ===========================================================================
  // Classes
  // ===========================================================================
  // The classes split the entries so that every wide clear removes whole
  // classes: V=0 by fragment and G, V=1 with a larger G-stage page by
  // fragment and G, and the other V=1 entries by guest-page hash, fragment
  // and G.
  // verilog_format: off
  localparam int unsigned HASHES    = 1 << GHASH_W;
  localparam int unsigned C_N0      = 0;
  localparam int unsigned C_F0      = 1;
  localparam int unsigned C_B       = 3;
  localparam int unsigned C_BF      = 4;
  localparam int unsigned C_N1      = 6;
  localparam int unsigned C_F1      = C_N1 + HASHES;
  localparam int unsigned CLASSES   = HYP ? C_F1 + 2 * HASHES : C_B;
  localparam int unsigned CNT_W     = PURGE_CNT_W;
  localparam int unsigned WAY_CNT_W = $clog2(ALL_WAYS + 1);
  localparam int unsigned SUM_W     = CNT_W + $clog2(CLASSES + 1);
  // verilog_format: on

  typedef struct packed {
    logic               virt;
    logic               frag;
    logic               glb;
    logic               gbig;
    logic [GHASH_W-1:0] ghash;
  } mark_t;

  // Flop-wide clears of one cycle
  typedef struct packed {
    logic               flush;
    logic               all;
    logic               s;
    logic               gpa;
    logic [GHASH_W-1:0] hash_first;
    logic [GHASH_W-1:0] hash_last;
    logic               frag;
    logic               scope_vs;
    logic               keep_global;
  } clear_t;

  // Only the mark fields of an entry are read
  // verilator lint_off UNUSEDSIGNAL
  function automatic mark_t mark_of(input pt_l2_entry_t entry);
    mark_t mark;
    mark.virt  = HYP && entry.virt;
    mark.frag  = entry.frag;
    mark.glb   = entry.glb;
    mark.gbig  = HYP && entry.gbig;
    mark.ghash = entry.ghash;
    return mark;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic int unsigned class_of(input mark_t mark);
    if (!mark.virt) begin
      return mark.frag ? C_F0 + int'(mark.glb) : C_N0;
    end else if (mark.gbig) begin
      return mark.frag ? C_BF + int'(mark.glb) : C_B;
    end
    return mark.frag ? C_F1 + 2 * int'(mark.ghash) + int'(mark.glb) : C_N1 + int'(mark.ghash);
  endfunction

  // An entry of the class, for the wide clear rules
  function automatic mark_t class_mark(input int unsigned index);
    mark_t mark;
    mark = '0;
    if (index < C_B) begin
      mark.frag = index != C_N0;
      mark.glb  = index == C_F0 + 1;
    end else if (index < C_N1) begin
      mark.virt = 1'b1;
      mark.gbig = 1'b1;
      mark.frag = index != C_B;
      mark.glb  = index == C_BF + 1;
    end else if (index < C_F1) begin
      mark.virt  = 1'b1;
      mark.ghash = GHASH_W'(index - C_N1);
    end else begin
      mark.virt  = 1'b1;
      mark.frag  = 1'b1;
      mark.ghash = GHASH_W'((index - C_F1) / 2);
      mark.glb   = (index - C_F1) % 2 == 1;
    end
    return mark;
  endfunction

  // Same rules as the array's flop-wide clear masks
  function automatic logic wide_hit(input clear_t clear, input mark_t mark);
    logic scope;
    scope = clear.scope_vs ? mark.virt : !mark.virt;
    return clear.flush || clear.all
        || (clear.s && !mark.virt)
        || (clear.gpa && mark.virt
            && (mark.gbig || mark.ghash == clear.hash_first || mark.ghash == clear.hash_last))
        || (clear.frag && mark.frag && scope && !(clear.keep_global && mark.glb));
  endfunction

  // ===========================================================================
  // Input register
  // ===========================================================================
  // The census runs one cycle behind the array on registered copies of every
  // input, so that the S4 decisions and the class arithmetic fall in separate
  // cycles. The S4 write way is registered already decoded.
  clear_t clear;

  assign clear = '{
          flush:       flush_i,
          all:         all_clear_i,
          s:           s_clear_i,
          gpa:         gpa_clear_i,
          hash_first:  gpa_hash_first_i,
          hash_last:   gpa_hash_last_i,
          frag:        frag_clear_i,
          scope_vs:    frag_scope_vs_i,
          keep_global: frag_keep_global_i
      };

  logic  [   SET_W-1:0] s3_set_q;
  logic  [SP_SET_W-1:0] s3_mid_set_q;
  logic  [SP_SET_W-1:0] s3_big_set_q;
  logic  [ALL_WAYS-1:0] s3_valid_q;
  mark_t [ALL_WAYS-1:0] s3_mark_q;
  logic  [   SET_W-1:0] s4_set_q;
  logic  [SP_SET_W-1:0] s4_mid_set_q;
  logic  [SP_SET_W-1:0] s4_big_set_q;
  logic  [ALL_WAYS-1:0] s4_clear_q;
  logic  [ALL_WAYS-1:0] s4_write_here_q;
  mark_t                s4_write_mark_q;
  logic                 s4_purge_q;
  logic                 s4_probe_q;
  clear_t               clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_set_q        <= '0;
      s3_mid_set_q    <= '0;
      s3_big_set_q    <= '0;
      s3_valid_q      <= '0;
      s3_mark_q       <= '0;
      s4_set_q        <= '0;
      s4_mid_set_q    <= '0;
      s4_big_set_q    <= '0;
      s4_clear_q      <= '0;
      s4_write_here_q <= '0;
      s4_write_mark_q <= '0;
      s4_purge_q      <= 1'b0;
      s4_probe_q      <= 1'b0;
      clear_q         <= '0;
    end else begin
      s3_set_q        <= s3_set_i;
      s3_mid_set_q    <= s3_mid_set_i;
      s3_big_set_q    <= s3_big_set_i;
      s3_valid_q      <= s3_valid_i;
      for (int unsigned way = 0; way < ALL_WAYS; way++) begin
        s3_mark_q[way] <= mark_of(s3_entry_i[way]);
      end
      s4_set_q        <= s4_set_i;
      s4_mid_set_q    <= s4_mid_set_i;
      s4_big_set_q    <= s4_big_set_i;
      s4_clear_q      <= s4_clear_i;
      s4_write_here_q <= s4_write_i ? ALL_WAYS'(1) << s4_write_way_i : '0;
      s4_write_mark_q <= mark_of(s4_write_entry_i);
      s4_purge_q      <= s4_purge_i;
      s4_probe_q      <= s4_probe_i;
      clear_q         <= clear;
    end
  end

  // ===========================================================================
  // S4 view of the op's ways
  // ===========================================================================
  // The S3 read is brought up to date with what S4 and the wide clears do to
  // the same ways in the same cycle, so S4 sees the flops as they are.
  localparam int unsigned CLASS_W = $clog2(CLASSES);

  logic  [ALL_WAYS-1:0]              s4_valid_q;
  mark_t [ALL_WAYS-1:0]              s4_mark_q;
  logic  [ALL_WAYS-1:0][CLASS_W-1:0] s4_class_q;
  logic  [ALL_WAYS-1:0]              same_set;

  always_comb begin
    for (int unsigned way = 0; way < ALL_WAYS; way++) begin
      if (way < SP_BASE) begin
        same_set[way] = s3_set_q == s4_set_q;
      end else if (way < BIG_INDEX) begin
        same_set[way] = s3_mid_set_q == s4_mid_set_q;
      end else begin
        same_set[way] = s3_big_set_q == s4_big_set_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= '0;
      s4_mark_q  <= '0;
      s4_class_q <= '0;
    end else begin
      for (int unsigned way = 0; way < ALL_WAYS; way++) begin
        mark_t old_mark;
        mark_t new_mark;
        logic  valid;
        old_mark = s3_mark_q[way];
        valid    = s3_valid_q[way];
        new_mark = old_mark;
        if (same_set[way]) begin
          valid = (valid && !s4_clear_q[way]) || s4_write_here_q[way];
          if (s4_write_here_q[way]) begin
            new_mark = s4_write_mark_q;
          end
        end
        s4_valid_q[way] <= valid && !wide_hit(clear_q, old_mark);
        s4_mark_q[way]  <= new_mark;
        s4_class_q[way] <= CLASS_W'(class_of(new_mark));
      end
    end
  end

  // ===========================================================================
  // Class counts
  // ===========================================================================
  // Each class counts the ways of its class that leave, in one cycle, and the
  // counts are updated from that sorting in the next. The sum that a wide
  // clear removes is added up over two more cycles, in groups of classes.
  localparam int unsigned GROUP    = 4;
  localparam int unsigned GROUPS   = (CLASSES + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_W  = CNT_W + $clog2(GROUP + 1);

  logic [ ALL_WAYS-1:0]                way_wide;
  logic [ ALL_WAYS-1:0]                leaving;
  logic [ ALL_WAYS-1:0]                removed;
  logic                                write_kept;
  logic [  CLASSES-1:0]                hit;
  logic [  CLASSES-1:0]                write_add;
  logic [  CLASSES-1:0][WAY_CNT_W-1:0] leave_count;
  logic [WAY_CNT_W-1:0]                wide_leaving;
  logic [WAY_CNT_W-1:0]                op_removed;
  logic [WAY_CNT_W-1:0]                op_over;

  // Ways that leave in S4: cleared, or overwritten by the fill
  always_comb begin
    for (int unsigned way = 0; way < ALL_WAYS; way++) begin
      way_wide[way] = wide_hit(clear_q, s4_mark_q[way]);
    end
  end

  assign leaving    = s4_valid_q & (s4_clear_q | s4_write_here_q);
  assign removed    = s4_valid_q & s4_clear_q;
  assign write_kept = (s4_write_here_q & ~way_wide) != '0;

  always_comb begin
    for (int unsigned index = 0; index < CLASSES; index++) begin
      hit[index]         = wide_hit(clear_q, class_mark(index));
      write_add[index]   = write_kept && class_of(s4_write_mark_q) == index;
      leave_count[index] = '0;
      for (int unsigned way = 0; way < ALL_WAYS; way++) begin
        leave_count[index] += WAY_CNT_W'(leaving[way] && s4_class_q[way] == CLASS_W'(index));
      end
    end
    wide_leaving = '0;
    op_removed   = '0;
    op_over      = '0;
    for (int unsigned way = 0; way < ALL_WAYS; way++) begin
      wide_leaving += WAY_CNT_W'(leaving[way] && way_wide[way]);
      op_removed += WAY_CNT_W'(removed[way]);
      op_over += WAY_CNT_W'(removed[way] && s4_mark_q[way].frag);
    end
  end

  // ---------------------------------------------------------------------------
  // Sorted ways, one cycle on
  // ---------------------------------------------------------------------------
  logic [  CLASSES-1:0][WAY_CNT_W-1:0] leave_count_q;
  logic [  CLASSES-1:0]                hit_q;
  logic [  CLASSES-1:0]                write_add_q;
  logic [WAY_CNT_W-1:0]                wide_leaving_q;
  logic [WAY_CNT_W-1:0]                op_removed_q;
  logic [WAY_CNT_W-1:0]                op_over_q;
  logic                                purge_q;
  logic                                probe_q;
  logic                                wide_q;
  logic                                wide_over_q;
  logic [  CLASSES-1:0][    CNT_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leave_count_q  <= '0;
      hit_q          <= '0;
      write_add_q    <= '0;
      wide_leaving_q <= '0;
      op_removed_q   <= '0;
      op_over_q      <= '0;
      purge_q        <= 1'b0;
      probe_q        <= 1'b0;
      wide_q         <= 1'b0;
      wide_over_q    <= 1'b0;
    end else begin
      leave_count_q  <= leave_count;
      hit_q          <= hit;
      write_add_q    <= write_add;
      wide_leaving_q <= wide_leaving;
      op_removed_q   <= op_removed;
      op_over_q      <= op_over;
      purge_q        <= s4_purge_q;
      probe_q        <= s4_probe_q;
      wide_q         <= !clear_q.flush;
      wide_over_q    <= !clear_q.flush && (clear_q.gpa || clear_q.frag);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned index = 0; index < CLASSES; index++) begin
        count_q[index] <= (hit_q[index] ? '0 : count_q[index] - CNT_W'(leave_count_q[index]))
                        + CNT_W'(write_add_q[index]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entries a wide clear removes: its classes, less the ways S4 removes first
  // ---------------------------------------------------------------------------
  logic [ GROUPS-1:0][GROUP_W-1:0] group_sum_q;
  logic [WAY_CNT_W-1:0]            wide_leaving_qq;
  logic [WAY_CNT_W-1:0]            op_removed_qq;
  logic [WAY_CNT_W-1:0]            op_over_qq;
  logic                            purge_qq;
  logic                            probe_qq;
  logic                            wide_qq;
  logic                            wide_over_qq;
  logic [  SUM_W-1:0]              wide_sum;
  logic [  CNT_W-1:0]              wide_removed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_sum_q     <= '0;
      wide_leaving_qq <= '0;
      op_removed_qq   <= '0;
      op_over_qq      <= '0;
      purge_qq        <= 1'b0;
      probe_qq        <= 1'b0;
      wide_qq         <= 1'b0;
      wide_over_qq    <= 1'b0;
    end else begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        logic [GROUP_W-1:0] partial;
        partial = '0;
        for (int unsigned member = 0; member < GROUP; member++) begin
          if (group * GROUP + member < CLASSES && hit_q[group*GROUP+member]) begin
            partial += GROUP_W'(count_q[group*GROUP+member]);
          end
        end
        group_sum_q[group] <= partial;
      end
      wide_leaving_qq <= wide_leaving_q;
      op_removed_qq   <= op_removed_q;
      op_over_qq      <= op_over_q;
      purge_qq        <= purge_q;
      probe_qq        <= probe_q;
      wide_qq         <= wide_q;
      wide_over_qq    <= wide_over_q;
    end
  end

  always_comb begin
    wide_sum = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      wide_sum += SUM_W'(group_sum_q[group]);
    end
    wide_removed = CNT_W'(wide_sum - SUM_W'(wide_leaving_qq));
  end

  // ===========================================================================
  // Removal counts
  // ===========================================================================
  // Probes serve ADDR actions only, so a fragment a probe removes is an
  // overpurge. Every entry a GPA or fragment clear removes is one too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
    end else begin
      count_o.purged     <= (purge_qq ? CNT_W'(op_removed_qq) : '0) + (wide_qq ? wide_removed : '0);
      count_o.overpurged <= (probe_qq ? CNT_W'(op_over_qq) : '0) + (wide_over_qq ? wide_removed : '0);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  function automatic logic counts_cover_leaving();
    for (int unsigned index = 0; index < CLASSES; index++) begin
      if (CNT_W'(leave_count_q[index]) > count_q[index]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  `PT_ASSERT(census_no_underflow, counts_cover_leaving() && wide_sum >= SUM_W'(wide_leaving_qq))
  `PT_ASSERT(census_one_wide, $onehot0({clear_q.all, clear_q.s, clear_q.gpa, clear_q.frag}))

endmodule
