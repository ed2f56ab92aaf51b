// =============================================================================
// pt_l2tlb_array.sv : L2 way RAMs, valid and mark flops, PLRU
// =============================================================================

`include "pt_assert.svh"

module pt_l2tlb_array
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import pt_l2tlb_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which lint reads as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // S2 read
    input logic                rd_valid_i,
    input logic [   SET_W-1:0] rd_set_i,
    input logic [SP_SET_W-1:0] rd_mid_set_i,
    input logic [SP_SET_W-1:0] rd_big_set_i,

    // S3 entries, valid bits and PLRU state of the op's sets
    input  logic         [     SET_W-1:0] s3_set_i,
    input  logic         [  SP_SET_W-1:0] s3_mid_set_i,
    output pt_l2_entry_t [  ALL_WAYS-1:0] s3_entry_o,
    output logic         [  ALL_WAYS-1:0] s3_valid_o,
    output logic         [    PLRU_W-1:0] s3_plru_o,
    output logic         [MID_PLRU_W-1:0] s3_mid_plru_o,

    // S4 write, clear and touch, all at the S4 op's sets
    input logic         [    SET_W-1:0] s4_set_i,
    input logic         [ SP_SET_W-1:0] s4_mid_set_i,
    input logic         [ SP_SET_W-1:0] s4_big_set_i,
    input logic                         wr_valid_i,
    input logic         [ALL_WAY_W-1:0] wr_way_i,
    input pt_l2_entry_t                 wr_entry_i,
    input logic         [ ALL_WAYS-1:0] clear_i,
    input logic                         touch_valid_i,
    input logic         [ALL_WAY_W-1:0] touch_way_i,

    // Flop-wide clears
    input logic               flush_i,
    input logic               all_clear_i,
    input logic               s_clear_i,
    input logic               gpa_clear_i,
    input logic [GHASH_W-1:0] gpa_hash_first_i,
    input logic [GHASH_W-1:0] gpa_hash_last_i,
    input logic               frag_clear_i,
    input logic               frag_scope_vs_i,
    input logic               frag_keep_global_i
);

  // A RAM word must fit one 128-bit macro row
  `PT_STATIC_ASSERT(array_word_fits, WORD_W <= 128)

  // ---------------------------------------------------------------------------
  // Per-entry flops
  // ---------------------------------------------------------------------------
  // Kept beside every entry and out of its RAM word: valid, V, fragment mark
  // and G, and in the HYP build gbig and the guest frame hash.
  logic [   L2_WAYS-1:0] small_valid_q[   L2_SETS];
  logic [   L2_WAYS-1:0] small_virt_q [   L2_SETS];
  logic [   L2_WAYS-1:0] small_frag_q [   L2_SETS];
  logic [   L2_WAYS-1:0] small_glb_q  [   L2_SETS];
  logic [L2_SP_WAYS-1:0] sp_valid_q   [L2_SP_SETS];
  logic [L2_SP_WAYS-1:0] sp_virt_q    [L2_SP_SETS];
  logic [L2_SP_WAYS-1:0] sp_frag_q    [L2_SP_SETS];
  logic [L2_SP_WAYS-1:0] sp_glb_q     [L2_SP_SETS];

  logic [    PLRU_W-1:0] plru_q       [   L2_SETS];
  logic [MID_PLRU_W-1:0] mid_plru_q   [L2_SP_SETS];

  logic [   L2_WAYS-1:0] small_gpa_hit[   L2_SETS];
  logic [L2_SP_WAYS-1:0] sp_gpa_hit   [L2_SP_SETS];

  // Guest marks of every way at its S2 set
  logic [  ALL_WAYS-1:0] rd_gbig;
  logic [   GHASH_W-1:0] rd_ghash     [  ALL_WAYS];

  logic [  ALL_WAYS-1:0] wr_onehot;
  logic [  ALL_WAYS-1:0] port_we;
  logic [  ALL_WAYS-1:0] port_req;

  assign wr_onehot = wr_valid_i ? ALL_WAYS'(1) << wr_way_i : '0;
  assign port_we   = wr_onehot;
  assign port_req  = wr_onehot | {ALL_WAYS{rd_valid_i}};

  // ---------------------------------------------------------------------------
  // S4 set decode
  // ---------------------------------------------------------------------------
  // Writes and clears go through per-set enables, which keeps the marks plain
  // flops that the wide clears can read all at once.
  logic [   L2_WAYS-1:0] small_write[   L2_SETS];
  logic [   L2_WAYS-1:0] small_clear[   L2_SETS];
  logic [L2_SP_WAYS-1:0] sp_write   [L2_SP_SETS];
  logic [L2_SP_WAYS-1:0] sp_clear   [L2_SP_SETS];

  always_comb begin
    for (int unsigned set = 0; set < L2_SETS; set++) begin
      small_write[set] = set == int'(s4_set_i) ? wr_onehot[L2_WAYS-1:0] : '0;
      small_clear[set] = set == int'(s4_set_i) ? clear_i[L2_WAYS-1:0] : '0;
    end
    for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
      for (int unsigned way = 0; way < L2_SP_WAYS; way++) begin
        logic selected;
        selected           = set == (way == BIG_WAY ? int'(s4_big_set_i) : int'(s4_mid_set_i));
        sp_write[set][way] = selected && wr_onehot[SP_BASE+way];
        sp_clear[set][way] = selected && clear_i[SP_BASE+way];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Way RAMs
  // ---------------------------------------------------------------------------
  pt_l2_word_t                wr_word;
  pt_l2_word_t [ALL_WAYS-1:0] s3_word;

  assign wr_word = entry_word(wr_entry_i);

  for (genvar way = 0; way < L2_WAYS; way++) begin : g_small_ram
    pt_ram_1rw #(
        .DEPTH(L2_SETS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (port_req[way]),
        .we_i   (port_we[way]),
        .addr_i (port_we[way] ? s4_set_i : rd_set_i),
        .wdata_i(wr_word),
        .rdata_o(s3_word[way])
    );
  end

  for (genvar way = 0; way < L2_SP_WAYS; way++) begin : g_sp_ram
    logic [SP_SET_W-1:0] read_set;
    logic [SP_SET_W-1:0] write_set;

    assign read_set  = way == BIG_WAY ? rd_big_set_i : rd_mid_set_i;
    assign write_set = way == BIG_WAY ? s4_big_set_i : s4_mid_set_i;

    pt_ram_1rw #(
        .DEPTH(L2_SP_SETS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (port_req[SP_BASE+way]),
        .we_i   (port_we[SP_BASE+way]),
        .addr_i (port_we[SP_BASE+way] ? write_set : read_set),
        .wdata_i(wr_word),
        .rdata_o(s3_word[SP_BASE+way])
    );
  end

  // ---------------------------------------------------------------------------
  // S3 PLRU reads
  // ---------------------------------------------------------------------------
  assign s3_plru_o     = plru_q[s3_set_i];
  assign s3_mid_plru_o = mid_plru_q[s3_mid_set_i];

  // ---------------------------------------------------------------------------
  // Flop-wide clear of one entry
  // ---------------------------------------------------------------------------
  function automatic logic gpa_match(input logic virt, input logic gbig,
                                     input logic [GHASH_W-1:0] ghash);
    return virt && (gbig || ghash == gpa_hash_first_i || ghash == gpa_hash_last_i);
  endfunction

  function automatic logic wide_clear(input logic virt, input logic frag, input logic glb,
                                      input logic gpa_hit);
    logic scope;
    scope = frag_scope_vs_i ? virt : !virt;
    return flush_i || all_clear_i || (s_clear_i && !virt) || (gpa_clear_i && gpa_hit)
        || (frag_clear_i && frag && scope && !(frag_keep_global_i && glb));
  endfunction

  // ---------------------------------------------------------------------------
  // Guest hash marks
  // ---------------------------------------------------------------------------
  if (HYP) begin : g_ghash
    logic [   L2_WAYS-1:0] small_gbig_q [   L2_SETS];
    logic [   GHASH_W-1:0] small_ghash_q[   L2_SETS] [   L2_WAYS];
    logic [L2_SP_WAYS-1:0] sp_gbig_q    [L2_SP_SETS];
    logic [   GHASH_W-1:0] sp_ghash_q   [L2_SP_SETS] [L2_SP_WAYS];

    always_ff @(posedge clk_i) begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        for (int unsigned way = 0; way < L2_WAYS; way++) begin
          if (small_write[set][way]) begin
            small_gbig_q[set][way]  <= wr_entry_i.gbig;
            small_ghash_q[set][way] <= wr_entry_i.ghash;
          end
        end
      end
      for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
        for (int unsigned way = 0; way < L2_SP_WAYS; way++) begin
          if (sp_write[set][way]) begin
            sp_gbig_q[set][way]  <= wr_entry_i.gbig;
            sp_ghash_q[set][way] <= wr_entry_i.ghash;
          end
        end
      end
    end

    always_comb begin
      rd_gbig[L2_WAYS-1:0] = small_gbig_q[rd_set_i];
      for (int unsigned way = 0; way < L2_WAYS; way++) begin
        rd_ghash[way] = small_ghash_q[rd_set_i][way];
      end
      for (int unsigned way = 0; way < L2_SP_WAYS; way++) begin
        logic [SP_SET_W-1:0] set;
        set                   = way == BIG_WAY ? rd_big_set_i : rd_mid_set_i;
        rd_gbig[SP_BASE+way]  = sp_gbig_q[set][way];
        rd_ghash[SP_BASE+way] = sp_ghash_q[set][way];
      end
    end

    always_comb begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        for (int unsigned way = 0; way < L2_WAYS; way++) begin
          small_gpa_hit[set][way] =
              gpa_match(small_virt_q[set][way], small_gbig_q[set][way], small_ghash_q[set][way]);
        end
      end
      for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
        for (int unsigned way = 0; way < L2_SP_WAYS; way++) begin
          sp_gpa_hit[set][way] =
              gpa_match(sp_virt_q[set][way], sp_gbig_q[set][way], sp_ghash_q[set][way]);
        end
      end
    end
  end else begin : g_no_ghash
    always_comb begin
      rd_gbig = '0;
      for (int unsigned way = 0; way < ALL_WAYS; way++) begin
        rd_ghash[way] = '0;
      end
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        small_gpa_hit[set] = '0;
      end
      for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
        sp_gpa_hit[set] = '0;
      end
    end

    logic unused_gpa;
    assign unused_gpa = ^{gpa_hash_first_i, gpa_hash_last_i, gpa_clear_i, wr_entry_i.gbig,
                          wr_entry_i.ghash};
  end

  // ---------------------------------------------------------------------------
  // S2 select of the flop fields
  // ---------------------------------------------------------------------------
  // Each way's valid bit and marks are taken at its S2 set and registered
  // beside the RAM read. The valid bit is registered as it will be after this
  // cycle's S4 write and clears, so that S3 sees what the flops then hold.
  // The current flops are selected first and this cycle's changes are applied
  // to the selected bits, which keeps the S4 set decode and the per-set clear
  // logic off the set mux.
  logic        [ALL_WAYS-1:0] rd_valid;
  logic        [ALL_WAYS-1:0] rd_here;
  pt_l2_mark_t [ALL_WAYS-1:0] rd_mark;
  logic        [ALL_WAYS-1:0] s3_valid_d;
  pt_l2_mark_t [ALL_WAYS-1:0] s3_mark_d;
  logic        [ALL_WAYS-1:0] s3_valid_q;
  pt_l2_mark_t [ALL_WAYS-1:0] s3_mark_q;
  pt_l2_mark_t                wr_mark;

  always_comb begin
    wr_mark = entry_marks(wr_entry_i);
    if (!HYP) begin
      wr_mark.gbig  = 1'b0;
      wr_mark.ghash = '0;
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      rd_valid[way]     = small_valid_q[rd_set_i][way];
      rd_mark[way].virt = small_virt_q[rd_set_i][way];
      rd_mark[way].frag = small_frag_q[rd_set_i][way];
      rd_mark[way].glb  = small_glb_q[rd_set_i][way];
      rd_here[way]      = s4_set_i == rd_set_i;
    end
    for (int unsigned way = 0; way < L2_SP_WAYS; way++) begin
      logic [SP_SET_W-1:0] set;
      set = way == BIG_WAY ? rd_big_set_i : rd_mid_set_i;
      rd_valid[SP_BASE+way] = sp_valid_q[set][way];
      rd_mark[SP_BASE+way].virt = sp_virt_q[set][way];
      rd_mark[SP_BASE+way].frag = sp_frag_q[set][way];
      rd_mark[SP_BASE+way].glb = sp_glb_q[set][way];
      rd_here[SP_BASE+way]       = way == BIG_WAY ? s4_big_set_i == rd_big_set_i
                                                  : s4_mid_set_i == rd_mid_set_i;
    end
    for (int unsigned way = 0; way < ALL_WAYS; way++) begin
      logic gpa_hit;
      rd_mark[way].gbig = rd_gbig[way];
      rd_mark[way].ghash = rd_ghash[way];
      gpa_hit = HYP && gpa_match(rd_mark[way].virt, rd_gbig[way], rd_ghash[way]);
      s3_valid_d[way] = ((rd_valid[way] && !(rd_here[way] && clear_i[way]))
                         || (rd_here[way] && wr_onehot[way]))
                        && !wide_clear(rd_mark[way].virt, rd_mark[way].frag, rd_mark[way].glb,
                                       gpa_hit);
      s3_mark_d[way] = rd_here[way] && wr_onehot[way] ? wr_mark : rd_mark[way];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= '0;
      s3_mark_q  <= '0;
    end else begin
      s3_valid_q <= s3_valid_d;
      s3_mark_q  <= s3_mark_d;
    end
  end

  assign s3_valid_o = s3_valid_q;

  always_comb begin
    for (int unsigned way = 0; way < ALL_WAYS; way++) begin
      s3_entry_o[way] = entry_join(s3_word[way], s3_mark_q[way]);
    end
  end

  // ---------------------------------------------------------------------------
  // Valid flops
  // ---------------------------------------------------------------------------
  logic [   L2_WAYS-1:0] small_wide_clear[   L2_SETS];
  logic [L2_SP_WAYS-1:0] sp_wide_clear   [L2_SP_SETS];

  always_comb begin
    for (int unsigned set = 0; set < L2_SETS; set++) begin
      for (int unsigned way = 0; way < L2_WAYS; way++) begin
        small_wide_clear[set][way] = wide_clear(
          small_virt_q[set][way],
          small_frag_q[set][way],
          small_glb_q[set][way],
          small_gpa_hit[set][way]
        );
      end
    end
    for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
      for (int unsigned way = 0; way < L2_SP_WAYS; way++) begin
        sp_wide_clear[set][way] = wide_clear(sp_virt_q[set][way], sp_frag_q[set][way],
                                             sp_glb_q[set][way], sp_gpa_hit[set][way]);
      end
    end
  end

  // A fill sets its way and the wide clears are applied after it, so a flush in
  // the fill's cycle still leaves the array empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        small_valid_q[set] <= '0;
      end
      for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
        sp_valid_q[set] <= '0;
      end
    end else begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        small_valid_q[set] <= ((small_valid_q[set] & ~small_clear[set]) | small_write[set])
                              & ~small_wide_clear[set];
      end
      for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
        sp_valid_q[set] <= ((sp_valid_q[set] & ~sp_clear[set]) | sp_write[set]) & ~sp_wide_clear[set];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mark flops
  // ---------------------------------------------------------------------------
  // Written with the entry and only read under a valid bit, so not reset.
  always_ff @(posedge clk_i) begin
    for (int unsigned set = 0; set < L2_SETS; set++) begin
      for (int unsigned way = 0; way < L2_WAYS; way++) begin
        if (small_write[set][way]) begin
          small_virt_q[set][way] <= wr_entry_i.virt;
          small_frag_q[set][way] <= wr_entry_i.frag;
          small_glb_q[set][way]  <= wr_entry_i.glb;
        end
      end
    end
    for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
      for (int unsigned way = 0; way < L2_SP_WAYS; way++) begin
        if (sp_write[set][way]) begin
          sp_virt_q[set][way] <= wr_entry_i.virt;
          sp_frag_q[set][way] <= wr_entry_i.frag;
          sp_glb_q[set][way]  <= wr_entry_i.glb;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PLRU
  // ---------------------------------------------------------------------------
  // The touch of S4 is registered and applied in the next cycle, so neither the
  // op kind nor the MSHR's stale decision reaches the enables of every set's
  // tree. An S3 fill in that cycle picks its victim from the tree before the
  // touch. Each set updates from its own tree, with no read of the set through
  // a mux.
  logic                  touch_valid_q;
  logic [ ALL_WAY_W-1:0] touch_way_q;
  logic [     SET_W-1:0] touch_set_q;
  logic [  SP_SET_W-1:0] touch_mid_set_q;
  logic                  touch_small;
  logic                  touch_mid;
  logic [     WAY_W-1:0] touch_small_way;
  logic [           1:0] touch_mid_way;
  logic [   L2_SETS-1:0] small_touch;
  logic [L2_SP_SETS-1:0] mid_touch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_valid_q <= 1'b0;
    end else begin
      touch_valid_q <= touch_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    touch_way_q     <= touch_way_i;
    touch_set_q     <= s4_set_i;
    touch_mid_set_q <= s4_mid_set_i;
  end

  assign touch_small     = touch_way_q < ALL_WAY_W'(SP_BASE);
  assign touch_mid       = !touch_small && touch_way_q < ALL_WAY_W'(BIG_INDEX);
  assign touch_small_way = WAY_W'(touch_way_q);
  assign touch_mid_way   = 2'(touch_way_q - ALL_WAY_W'(SP_BASE));

  always_comb begin
    for (int unsigned set = 0; set < L2_SETS; set++) begin
      small_touch[set] = touch_valid_q && touch_small && set == int'(touch_set_q);
    end
    for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
      mid_touch[set] = touch_valid_q && touch_mid && set == int'(touch_mid_set_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        plru_q[set] <= '0;
      end
      for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
        mid_plru_q[set] <= '0;
      end
    end else begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        if (small_touch[set]) begin
          plru_q[set] <= plru8_touch(plru_q[set], touch_small_way);
        end
      end
      for (int unsigned set = 0; set < L2_SP_SETS; set++) begin
        if (mid_touch[set]) begin
          mid_plru_q[set] <= plru3_touch(mid_plru_q[set], touch_mid_way);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `PT_ASSERT(array_write_no_read, wr_valid_i |-> !rd_valid_i)
  `PT_ASSERT(array_write_way_range, wr_valid_i |-> int'(wr_way_i) < ALL_WAYS)
  `PT_ASSERT(array_touch_way_range, touch_valid_i |-> int'(touch_way_i) < ALL_WAYS)

endmodule
