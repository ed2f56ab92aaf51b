// =============================================================================
// pt_sd_init.sv : command pages, request table and payload fetch
// =============================================================================

`include "pt_assert.svh"

module pt_sd_init
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter int unsigned NUM_HARTS = 16
) (
  input logic       clk_i,
  // The reset also disables the assertions, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input logic       rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic [2:0] cluster_id_i,

  // Command pages, from pt_regs
  input  logic               cmd_valid_i,
  input  pt_cmd_req_t        cmd_i,
  output logic               cmd_ready_o,
  output logic        [31:0] cmd_rdata_o,
  output logic               cmd_err_o,

  // Payload reads
  output logic       pl_valid_o,
  input  logic       pl_ready_i,
  output pt_pl_req_t pl_o,
  input  logic       pl_rsp_valid_i,
  output logic       pl_rsp_ready_o,
  input  pt_pl_rsp_t pl_rsp_i,

  // Decoded requests to pt_sd_dist
  output logic       rq_valid_o,
  input  logic       rq_ready_i,
  output pt_sd_req_t rq_o,

  // Action reads by pt_sd_dist, data one cycle later
  input  logic                      act_rd_valid_i,
  input  logic       [  SLOT_W-1:0] act_rd_slot_i,
  input  logic       [ACT_IX_W-1:0] act_rd_index_i,
  output pt_action_t                act_rd_o,

  // Slot release after the completion write
  input logic              done_valid_i,
  input logic [SLOT_W-1:0] done_slot_i,
  input logic              done_wr_err_i,

  // Slot whose actions the link still reads for a REQ
  input logic              hold_valid_i,
  input logic [SLOT_W-1:0] hold_slot_i,

  // Error log
  output logic    err_valid_o,
  input  logic    err_ready_i,
  output pt_err_t err_o
);

  // verilog_format: off
  localparam int unsigned HART_IX_W    = NUM_HARTS > 1 ? $clog2(NUM_HARTS) : 1;
  localparam int unsigned BASE_W       = PA_W - 8;
  localparam int unsigned PL_ADDR_W    = SLOT_W + ACT_IX_W;
  localparam int unsigned COUNT_W      = ACT_IX_W + 1;
  localparam int unsigned ERR_DEPTH    = 2;
  localparam int unsigned LO_BASE_W    = 24;
  localparam int unsigned TARGET_WORDS = TARGETS / 32;

  // Command page words
  localparam logic [3:0] WORD_PAYLOAD_LO = 4'd0;
  localparam logic [3:0] WORD_PAYLOAD_HI = 4'd1;
  localparam logic [3:0] WORD_TARGET0    = 4'd2;
  localparam logic [3:0] WORD_TARGET1    = 4'd3;
  localparam logic [3:0] WORD_TARGET2    = 4'd4;
  localparam logic [3:0] WORD_TARGET3    = 4'd5;
  localparam logic [3:0] WORD_DOORBELL   = 4'd6;
  localparam logic [3:0] WORD_STATUS     = 4'd7;
  localparam logic [3:0] WORD_WERR       = 4'd8;

  // Doorbell reject reasons
  localparam logic [2:0] REJECT_FULL   = 3'd1;
  localparam logic [2:0] REJECT_COUNT  = 3'd2;
  localparam logic [2:0] REJECT_TARGET = 3'd3;

  // Local target bits that name no hart of this build
  localparam logic [HARTS_PER_CL-1:0] ABSENT_HARTS = ~HARTS_PER_CL'((64'(1) << NUM_HARTS) - 1);
  // verilog_format: on

  // ===========================================================================
  // Command pages
  // ===========================================================================
  // verilog_format: off
  logic [NUM_HARTS-1:0][BASE_W-1:0]  page_base_q;
  logic [NUM_HARTS-1:0][TARGETS-1:0] page_targets_q;
  logic [NUM_HARTS-1:0][SEQ_W-1:0]   page_seq_q;
  logic [NUM_HARTS-1:0][2:0]         page_reject_q;
  logic [NUM_HARTS-1:0]              page_werr_q;
  logic [NUM_HARTS-1:0][SEQ_W-1:0]   page_werr_seq_q;

  logic        rsp_valid_q;
  logic [31:0] rsp_rdata_q;
  logic        rsp_err_q;

  logic                    cmd_take;
  logic                    cmd_hart_ok;
  logic [HART_IX_W-1:0]    hart;
  logic [HARTS_PER_CL-1:0] local_targets;
  logic [ACT_IX_W:0]       bell_count;
  logic                    bell;
  logic                    bell_accept;
  logic [2:0]              bell_reject;
  logic                    werr_read;
  logic [HART_IX_W-1:0]    done_origin;
  logic [1:0]              target_word;
  logic                    page_write;
  logic [NUM_HARTS-1:0]    hart_write;
  logic [3:0]              base_lo_strb;
  logic [3:0]              base_hi_strb;
  logic [TARGET_WORDS-1:0][3:0] target_strb;
  logic [31:0]             cmd_rdata;
  logic                    cmd_err;

  // Request table
  logic [SLOTS-1:0]               slot_free_q;
  logic [SLOTS-1:0]               fetched_q;
  logic [SLOTS-1:0]               pl_err_q;
  logic [SLOTS-1:0]               substituted_q;
  logic [SLOTS-1:0][ACT_IX_W-1:0] beat_q;
  logic [SLOTS-1:0][BASE_W-1:0]   req_base_q;
  logic [SLOTS-1:0][TARGETS-1:0]  req_targets_q;
  logic [SLOTS-1:0][COUNT_W-1:0]  req_count_q;
  logic [SLOTS-1:0][3:0]          req_origin_q;
  logic [SLOTS-1:0][SEQ_W-1:0]    req_seq_q;
  logic [SEQ_W-1:0]               seq_next_q;

  logic [SLOTS-1:0]  free_pick;
  logic [SLOT_W-1:0] new_slot;
  logic              done_held;
  logic              kept_valid_q;
  logic [SLOT_W-1:0] kept_slot_q;
  logic              kept_free;

  // Fetch and hand-off queues
  logic                       fetch_valid;
  logic [SLOT_W-1:0]          fetch_slot;
  logic                       fetch_push_ready;
  logic                       hand_valid;
  logic [SLOT_W-1:0]          hand_slot;
  logic                       hand_push_ready;
  logic [$clog2(SLOTS+1)-1:0] fetch_count;
  logic [$clog2(SLOTS+1)-1:0] hand_count;
  logic                       rq_valid_q;
  pt_sd_req_t                 rq_q;
  logic                       rq_load;

  // Payload beats
  logic              beat_take;
  logic [SLOT_W-1:0] beat_slot;
  logic              beat_substituted;
  pt_action_t        beat_action;
  logic              beat_last_err;
  logic              beat_last_substituted;
  logic              beat_log;

  // Payload RAM
  logic [PL_ADDR_W-1:0]  beat_addr;
  logic                  ram_req;
  logic                  ram_we;
  logic [PL_ADDR_W-1:0]  ram_addr;
  logic [AXI_DATA_W-1:0] ram_rdata;
  logic                  act_err_q;
  pt_action_t            act_decoded;
  logic                  act_substituted;

  // Error log
  logic                           err_push_ready;
  logic [$clog2(ERR_DEPTH+1)-1:0] err_count;
  pt_err_t                        err_push;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------
  // The answer is registered, so a command is taken when no answer is waiting.
  assign cmd_take      = cmd_valid_i && !rsp_valid_q;
  assign cmd_hart_ok   = {1'b0, cmd_i.hart} < 5'(NUM_HARTS);
  assign hart          = HART_IX_W'(cmd_i.hart);
  assign local_targets = page_targets_q[hart][{cluster_id_i, 4'b0000}+:HARTS_PER_CL];
  assign bell_count    = cmd_i.strb[0] ? cmd_i.wdata[ACT_IX_W:0] : '0;
  assign target_word   = cmd_i.word[1:0] - 2'd2;
  assign done_origin   = HART_IX_W'(req_origin_q[done_slot_i]);

  assign bell          = cmd_take && cmd_hart_ok && cmd_i.write && cmd_i.word == WORD_DOORBELL;
  assign werr_read     = cmd_take && cmd_hart_ok && !cmd_i.write && cmd_i.word == WORD_WERR;

  always_comb begin
    bell_reject = '0;
    if (bell_count == '0 || bell_count > COUNT_W'(MAX_ACTIONS)) begin
      bell_reject = REJECT_COUNT;
    end else if ((local_targets & ABSENT_HARTS) != '0) begin
      bell_reject = REJECT_TARGET;
    end else if (slot_free_q == '0) begin
      bell_reject = REJECT_FULL;
    end
  end

  assign bell_accept = bell && bell_reject == '0;

  always_comb begin
    cmd_rdata = '0;
    cmd_err   = !cmd_hart_ok;
    unique case (cmd_i.word)
      WORD_PAYLOAD_LO: cmd_rdata = {page_base_q[hart][23:0], 8'h00};
      WORD_PAYLOAD_HI: cmd_rdata = {8'h00, page_base_q[hart][BASE_W-1:24]};
      WORD_TARGET0, WORD_TARGET1, WORD_TARGET2, WORD_TARGET3: begin
        cmd_rdata = page_targets_q[hart][{target_word, 5'b00000}+:32];
      end
      WORD_DOORBELL: cmd_err |= cmd_i.write && bell_reject != '0;
      WORD_STATUS: begin
        cmd_rdata = {12'h000, page_werr_q[hart], page_reject_q[hart], page_seq_q[hart]};
      end
      WORD_WERR: cmd_rdata = {15'h0000, page_werr_q[hart], page_werr_seq_q[hart]};
      default: cmd_err = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= '0;
      rsp_err_q   <= 1'b0;
    end else begin
      rsp_valid_q <= cmd_take;
      if (cmd_take) begin
        rsp_rdata_q <= cmd_i.write ? '0 : cmd_rdata;
        rsp_err_q   <= cmd_err;
      end
    end
  end

  assign cmd_ready_o = rsp_valid_q;
  assign cmd_rdata_o = rsp_rdata_q;
  assign cmd_err_o   = rsp_err_q;

  // ---------------------------------------------------------------------------
  // Page registers
  // ---------------------------------------------------------------------------
  // Every byte lane loads under its own strobe, so a write never passes
  // through the read mux of the same registers.
  assign page_write = cmd_take && cmd_hart_ok && cmd_i.write;

  always_comb begin
    for (int unsigned index = 0; index < NUM_HARTS; index++) begin
      hart_write[index] = page_write && cmd_i.hart == 4'(index);
    end
    base_lo_strb = cmd_i.word == WORD_PAYLOAD_LO ? cmd_i.strb : '0;
    base_hi_strb = cmd_i.word == WORD_PAYLOAD_HI ? cmd_i.strb : '0;
    for (int unsigned word = 0; word < TARGET_WORDS; word++) begin
      target_strb[word] = cmd_i.word == (WORD_TARGET0 + 4'(word)) ? cmd_i.strb : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_base_q     <= '0;
      page_targets_q  <= '0;
      page_seq_q      <= '0;
      page_reject_q   <= '0;
      page_werr_q     <= '0;
      page_werr_seq_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NUM_HARTS; index++) begin
        if (hart_write[index]) begin
          // Base bits 23:0 come from bytes 3:1 of the low word
          for (int unsigned bit_ix = 0; bit_ix < LO_BASE_W; bit_ix++) begin
            if (base_lo_strb[(bit_ix+8)>>3]) begin
              page_base_q[index][bit_ix] <= cmd_i.wdata[bit_ix+8];
            end
          end
          // and the bits above from byte 0 up of the high word
          for (int unsigned bit_ix = LO_BASE_W; bit_ix < BASE_W; bit_ix++) begin
            if (base_hi_strb[(bit_ix-LO_BASE_W)>>3]) begin
              page_base_q[index][bit_ix] <= cmd_i.wdata[bit_ix-LO_BASE_W];
            end
          end

          for (int unsigned word = 0; word < TARGET_WORDS; word++) begin
            for (int unsigned lane = 0; lane < 4; lane++) begin
              if (target_strb[word][lane]) begin
                page_targets_q[index][32*word+8*lane+:8] <= cmd_i.wdata[8*lane+:8];
              end
            end
          end
        end
      end

      if (bell_accept) begin
        page_seq_q[hart] <= seq_next_q;
      end else if (bell) begin
        page_reject_q[hart] <= bell_reject;
      end

      // A new failure wins over the read that clears the previous one
      if (werr_read) begin
        page_werr_q[hart] <= 1'b0;
      end
      if (done_valid_i && done_wr_err_i) begin
        page_werr_q[done_origin]     <= 1'b1;
        page_werr_seq_q[done_origin] <= req_seq_q[done_slot_i];
      end
    end
  end

  // ===========================================================================
  // Request table
  // ===========================================================================
  assign free_pick = slot_free_q & (~slot_free_q + 1'b1);

  always_comb begin
    new_slot = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (free_pick[slot]) begin
        new_slot = SLOT_W'(slot);
      end
    end
  end

  // Snapshot of the page
  always_ff @(posedge clk_i) begin
    if (bell_accept) begin
      req_base_q[new_slot]    <= page_base_q[hart];
      req_targets_q[new_slot] <= page_targets_q[hart];
      req_count_q[new_slot]   <= bell_count;
      req_origin_q[new_slot]  <= cmd_i.hart;
      req_seq_q[new_slot]     <= seq_next_q;
    end
  end

  // Slot state and payload progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q   <= '1;
      fetched_q     <= '0;
      pl_err_q      <= '0;
      substituted_q <= '0;
      beat_q        <= '0;
      seq_next_q    <= SEQ_W'(1);
    end else begin
      if (bell_accept) begin
        slot_free_q[new_slot]   <= 1'b0;
        fetched_q[new_slot]     <= 1'b0;
        pl_err_q[new_slot]      <= 1'b0;
        substituted_q[new_slot] <= 1'b0;
        beat_q[new_slot]        <= '0;
        seq_next_q              <= seq_next_q == '1 ? SEQ_W'(1) : seq_next_q + 1'b1;
      end

      if (beat_take) begin
        beat_q[beat_slot]        <= beat_q[beat_slot] + 1'b1;
        pl_err_q[beat_slot]      <= beat_last_err;
        substituted_q[beat_slot] <= beat_last_substituted;
        fetched_q[beat_slot]     <= pl_rsp_i.last;
      end

      if (done_valid_i && !done_held) begin
        slot_free_q[done_slot_i] <= 1'b1;
      end
      if (kept_free) begin
        slot_free_q[kept_slot_q] <= 1'b1;
      end
    end
  end

  // A request that completes while the link still reads its actions, such as
  // a timed-out one whose REQ waits for credits, keeps its slot until the last
  // read, so that no doorbell overwrites the payload under the REQ. The link
  // sends one REQ at a time, which leaves at most one slot kept.
  assign done_held = done_valid_i && hold_valid_i && hold_slot_i == done_slot_i;
  assign kept_free = kept_valid_q && !(hold_valid_i && hold_slot_i == kept_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_valid_q <= 1'b0;
      kept_slot_q  <= '0;
    end else if (done_held) begin
      kept_valid_q <= 1'b1;
      kept_slot_q  <= done_slot_i;
    end else if (kept_free) begin
      kept_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Payload fetch, in doorbell order
  // ===========================================================================
  pt_fifo #(
      .DEPTH(SLOTS),
      .T    (logic [SLOT_W-1:0])
  ) u_fetch_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(bell_accept),
      .push_ready_o(fetch_push_ready),
      .push_i      (new_slot),
      .pop_valid_o (fetch_valid),
      .pop_ready_i (pl_ready_i),
      .pop_o       (fetch_slot),
      .count_o     (fetch_count)
  );

  assign pl_valid_o     = fetch_valid;
  assign pl_o.addr      = {req_base_q[fetch_slot], 8'h00};
  assign pl_o.beats_m1  = ACT_IX_W'(req_count_q[fetch_slot] - 1'b1);
  assign pl_o.tag       = fetch_slot;

  // ---------------------------------------------------------------------------
  // Payload beats
  // ---------------------------------------------------------------------------
  // Dispatch reads own the RAM port, so beats wait while dist reads.
  assign pl_rsp_ready_o = !act_rd_valid_i && err_push_ready;
  assign beat_take      = pl_rsp_valid_i && pl_rsp_ready_o;
  assign beat_slot      = pl_rsp_i.tag;

  always_comb begin
    beat_action           = pt_decode_action(pl_rsp_i.data, beat_substituted);
    beat_last_err         = pl_err_q[beat_slot] || pl_rsp_i.err;
    beat_last_substituted = substituted_q[beat_slot] || (beat_substituted && !pl_rsp_i.err);
  end

  assign beat_log  = beat_take && pl_rsp_i.last && (beat_last_err || beat_last_substituted);

  // ---------------------------------------------------------------------------
  // Payload RAM
  // ---------------------------------------------------------------------------
  assign beat_addr = {beat_slot, beat_q[beat_slot]};
  assign ram_req   = act_rd_valid_i || beat_take;
  assign ram_we    = !act_rd_valid_i;
  assign ram_addr  = act_rd_valid_i ? {act_rd_slot_i, act_rd_index_i} : beat_addr;

  pt_ram_1rw #(
      .DEPTH(SLOTS * MAX_ACTIONS),
      .WIDTH(AXI_DATA_W)
  ) u_payload_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(pl_rsp_i.data),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_err_q <= 1'b0;
    end else if (act_rd_valid_i) begin
      act_err_q <= pl_err_q[act_rd_slot_i];
    end
  end

  // A failed payload read runs as one ALL action on every entry
  always_comb begin
    act_decoded = pt_decode_action(ram_rdata, act_substituted);
    if (act_err_q) begin
      act_decoded       = '0;
      act_decoded.kind  = SD_ALL;
      act_decoded.every = 1'b1;
    end
  end

  assign act_rd_o = act_decoded;

  // ===========================================================================
  // Hand-off to dist, in doorbell order
  // ===========================================================================
  pt_fifo #(
      .DEPTH(SLOTS),
      .T    (logic [SLOT_W-1:0])
  ) u_hand_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(bell_accept),
      .push_ready_o(hand_push_ready),
      .push_i      (new_slot),
      .pop_valid_o (hand_valid),
      .pop_ready_i (rq_load),
      .pop_o       (hand_slot),
      .count_o     (hand_count)
  );

  assign rq_load = (!rq_valid_q || rq_ready_i) && hand_valid && fetched_q[hand_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_valid_q <= 1'b0;
    end else if (rq_load) begin
      rq_valid_q <= 1'b1;
    end else if (rq_ready_i) begin
      rq_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rq_load) begin
      rq_q.slot        <= hand_slot;
      rq_q.seq         <= req_seq_q[hand_slot];
      rq_q.origin      <= req_origin_q[hand_slot];
      rq_q.count       <= pl_err_q[hand_slot] ? COUNT_W'(1) : req_count_q[hand_slot];
      rq_q.targets     <= req_targets_q[hand_slot];
      rq_q.base        <= {req_base_q[hand_slot], 8'h00};
      rq_q.substituted <= substituted_q[hand_slot] && !pl_err_q[hand_slot];
      rq_q.payload_err <= pl_err_q[hand_slot];
    end
  end

  assign rq_valid_o = rq_valid_q;
  assign rq_o       = rq_q;

  // ===========================================================================
  // Error log
  // ===========================================================================
  always_comb begin
    err_push      = '0;
    err_push.kind = beat_last_err ? ERR_SD_PAYLOAD : ERR_SD_MALFORM;
    err_push.hart = req_origin_q[beat_slot];
    err_push.info = 56'({beat_slot, req_seq_q[beat_slot]});
  end

  pt_fifo #(
      .DEPTH(ERR_DEPTH),
      .T    (pt_err_t)
  ) u_err_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(beat_log),
      .push_ready_o(err_push_ready),
      .push_i      (err_push),
      .pop_valid_o (err_valid_o),
      .pop_ready_i (err_ready_i),
      .pop_o       (err_o),
      .count_o     (err_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(init_cmd_ready_known, cmd_ready_o)
  `PT_ASSERT_KNOWN(init_valid_known, {pl_valid_o, pl_rsp_ready_o, rq_valid_o, err_valid_o})
  `PT_ASSERT_STABLE(init_pl_stable, pl_valid_o, pl_ready_i, pl_o)
  `PT_ASSERT_STABLE(init_rq_stable, rq_valid_o, rq_ready_i, rq_o)
  `PT_ASSERT_STABLE(init_err_stable, err_valid_o, err_ready_i, err_o)
  `PT_ASSERT_STABLE(init_cmd_stable, cmd_valid_i, cmd_ready_o, cmd_i)
  `PT_ASSERT_STABLE(init_beat_stable, pl_rsp_valid_i, pl_rsp_ready_o, pl_rsp_i)

  // Both queues hold only allocated slots, so they never fill
  `PT_ASSERT(init_fetch_room, bell_accept |-> fetch_push_ready && hand_push_ready)

  // Slot bookkeeping
  `PT_ASSERT(init_done_busy, done_valid_i |-> !slot_free_q[done_slot_i])
  `PT_ASSERT(init_beat_owner, pl_rsp_valid_i |-> !slot_free_q[beat_slot] && !fetched_q[beat_slot])
  `PT_ASSERT(init_beat_count, beat_take |-> COUNT_W'(beat_q[beat_slot]) < req_count_q[beat_slot])
  `PT_ASSERT(
      init_beat_last,
      beat_take |-> pl_rsp_i.last == (COUNT_W'(beat_q[beat_slot]) + 1'b1 == req_count_q[beat_slot]))
  `PT_ASSERT(init_act_owner,
             act_rd_valid_i |-> !slot_free_q[act_rd_slot_i] && fetched_q[act_rd_slot_i])
  `PT_ASSERT(init_rq_owner, rq_load |-> !slot_free_q[hand_slot])

  // A slot that the link reads is never free, nor handed to a doorbell
  `PT_ASSERT(init_hold_owner, hold_valid_i |-> !slot_free_q[hold_slot_i])
  `PT_ASSERT(init_bell_not_held, bell_accept |-> !(hold_valid_i && hold_slot_i == new_slot))
  `PT_ASSERT(init_kept_owner, kept_valid_q |-> !slot_free_q[kept_slot_q])
  `PT_ASSERT(init_one_kept, done_held |-> !kept_valid_q || kept_free)

  `PT_COVER(init_bell_refused, bell && !bell_accept)
  `PT_COVER(init_table_full, bell && slot_free_q == '0)
  `PT_COVER(init_slot_kept, done_held)
  `PT_COVER(init_full_with_kept, bell && slot_free_q == '0 && kept_valid_q)

  // Queue levels only feed the checks
  `PT_ASSERT(init_queue_levels,
             fetch_count <= hand_count && 32'(hand_count) <= SLOTS && 32'(err_count) <= ERR_DEPTH)

  // Decode results that are not needed on their path
  logic unused_decode;
  assign unused_decode = ^{beat_action, act_substituted, fetch_count, hand_count, err_count};

endmodule
