// =============================================================================
// pt_sd_dist_cpl.sv : status vector, completion record and slot release
// =============================================================================

`include "pt_assert.svh"

module pt_sd_dist_cpl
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

  // Hand-off of a request
  input  logic                          handoff_i,
  input  pt_sd_req_t                    handoff_req_i,
  input  logic       [MAX_CLUSTERS-1:0] handoff_clusters_i,
  output logic                          words_busy_o,
  output logic       [      SLOT_W-1:0] words_slot_o,

  // Status word of a remote cluster, from its ACK
  input logic                      resolve_i,
  input logic [        SLOT_W-1:0] resolve_slot_i,
  input logic [               2:0] resolve_cluster_i,
  input logic [2*HARTS_PER_CL-1:0] resolve_word_i,

  // Status word read for a REQ, answer the next cycle
  input  logic                      peek_i,
  input  logic [        SLOT_W-1:0] peek_slot_i,
  input  logic [               2:0] peek_cluster_i,
  output logic [2*HARTS_PER_CL-1:0] peek_word_o,

  // Requests ready to complete and their state
  input  logic [SLOTS-1:0]                   ready_i,
  input  logic                               room_i,
  output logic                               pick_o,
  output logic [SLOTS-1:0]                   pick_grant_o,
  input  logic [SLOTS-1:0][   NUM_HARTS-1:0] local_i,
  input  logic [SLOTS-1:0][   NUM_HARTS-1:0] pend_i,
  input  logic [SLOTS-1:0][   NUM_HARTS-1:0] skip_i,
  input  logic [SLOTS-1:0][MAX_CLUSTERS-1:0] clusters_i,
  input  logic [SLOTS-1:0][       SEQ_W-1:0] seq_i,

  // Status and completion writes
  output logic          wr_valid_o,
  input  logic          wr_ready_i,
  output pt_sd_wr_t     wr_o,
  input  logic          wr_rsp_valid_i,
  input  pt_sd_wr_rsp_t wr_rsp_i,

  // Slot release
  output logic              done_valid_o,
  output logic [SLOT_W-1:0] done_slot_o,
  output logic              done_wr_err_o
);

  // verilog_format: off
  localparam int unsigned CLUSTER_W   = $clog2(MAX_CLUSTERS);
  localparam int unsigned STAT_ADDR_W = SLOT_W + CLUSTER_W;
  localparam int unsigned WORD_W      = 2 * HARTS_PER_CL;
  localparam int unsigned BASE_W      = PA_W - 8;
  localparam int unsigned TALLY_W     = 8;

  // Offsets of the status vector and the completion record
  localparam logic [7:0] STATUS_OFS = 8'(SD_STATUS_OFS);
  localparam logic [7:0] RECORD_OFS = 8'(SD_COMPL_OFS);
  // verilog_format: on

  typedef struct packed {
    logic [71:0]        reserved_hi;
    logic [TALLY_W-1:0] timed_out;
    logic [TALLY_W-1:0] skipped;
    logic [TALLY_W-1:0] done;
    logic [12:0]        reserved_lo;
    logic               payload_err;
    logic               substituted;
    logic               valid;
    logic [SEQ_W-1:0]   seq;
  } record_t;

  typedef enum logic [1:0] {
    CPL_IDLE   = 2'd0,
    CPL_GATHER = 2'd1,
    CPL_STATUS = 2'd2,
    CPL_RECORD = 2'd3
  } cpl_state_e;

  // Fields of one status word that equal a given status
  function automatic logic [4:0] tally(input logic [WORD_W-1:0] word, input pt_sd_status_e status);
    logic [4:0] total;
    total = '0;
    for (int unsigned hart = 0; hart < HARTS_PER_CL; hart++) begin
      total += 5'(word[2*hart+:2] == status);
    end
    return total;
  endfunction

  // Lowest set bit of a cluster mask
  function automatic logic [CLUSTER_W-1:0] lowest(input logic [MAX_CLUSTERS-1:0] mask);
    logic [CLUSTER_W-1:0] index;
    index = '0;
    for (int cluster = MAX_CLUSTERS - 1; cluster >= 0; cluster--) begin
      if (mask[cluster]) begin
        index = CLUSTER_W'(cluster);
      end
    end
    return index;
  endfunction

  // verilog_format: off
  // Request data
  logic [SLOTS-1:0][BASE_W-1:0] base_q;
  logic [SLOTS-1:0]             substituted_q;
  logic [SLOTS-1:0]             payload_err_q;
  logic [SLOTS-1:0]             b_seen_q;
  logic [SLOTS-1:0]             b_err_q;

  // Remote-cluster status words
  logic [MAX_CLUSTERS-1:0] words_mask_q;
  logic                    words_busy_q;
  logic [SLOT_W-1:0]       words_slot_q;
  logic [TARGETS-1:0]      words_targets_q;
  logic [CLUSTER_W-1:0]    write_cluster;
  logic [WORD_W-1:0]       write_word;
  logic                    word_write;
  logic                    word_read;
  logic                    ram_req;
  logic                    ram_we;
  logic [WORD_W-1:0]       ram_wdata;
  logic [STAT_ADDR_W-1:0]  ram_addr;
  logic [WORD_W-1:0]       ram_rdata;

  // Gather and writes
  logic                    can_pick;
  logic                    pick;
  logic [SLOT_W-1:0]       pick_slot;
  logic [MAX_CLUSTERS-1:0] pick_clusters;
  cpl_state_e              state_q;
  logic                    gather_first_q;
  logic [SLOT_W-1:0]       slot_q;
  logic [MAX_CLUSTERS-1:0] mask_q;
  logic                    read_q;
  logic [CLUSTER_W-1:0]    read_cluster_q;
  logic [CLUSTER_W-1:0]    read_cluster;
  logic [2*TARGETS-1:0]    vector_q;
  logic [TALLY_W-1:0]      done_q;
  logic [TALLY_W-1:0]      skipped_q;
  logic [TALLY_W-1:0]      timed_out_q;
  logic [BASE_W-1:0]       rec_base_q;
  logic [SEQ_W-1:0]        rec_seq_q;
  logic                    rec_substituted_q;
  logic                    rec_payload_err_q;
  logic [WORD_W-1:0]       local_word;
  record_t                 record;

  // Slot release
  logic [SLOT_W-1:0] rsp_slot;
  logic              done_valid_q;
  logic [SLOT_W-1:0] done_slot_q;
  logic              done_err_q;
  // verilog_format: on

  always_ff @(posedge clk_i) begin
    if (handoff_i) begin
      base_q[handoff_req_i.slot]        <= handoff_req_i.base[PA_W-1:8];
      substituted_q[handoff_req_i.slot] <= handoff_req_i.substituted;
      payload_err_q[handoff_req_i.slot] <= handoff_req_i.payload_err;
    end
  end

  // ===========================================================================
  // Remote-cluster status words
  // ===========================================================================
  // Each remote cluster with targets gets its status word at hand-off, with
  // every targeted hart marked timed out. Only the timer resolves remote
  // targets while no link is up, and an ACK from the link overwrites the word.
  assign word_write    = words_busy_q;
  assign write_cluster = lowest(words_mask_q);
  assign words_busy_o  = word_write;
  assign words_slot_o  = words_slot_q;

  always_comb begin
    for (int unsigned hart = 0; hart < HARTS_PER_CL; hart++) begin
      write_word[2*hart+:2] = words_targets_q[{write_cluster, 4'(hart)}] ? ST_TIMEOUT : ST_NONE;
    end
  end

  // The busy flag is kept in its own register, because it gates every slot's
  // ready in front of the pick arbiter.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_mask_q <= '0;
      words_busy_q <= 1'b0;
      words_slot_q <= '0;
    end else if (handoff_i) begin
      words_mask_q <= handoff_clusters_i;
      words_busy_q <= handoff_clusters_i != '0;
      words_slot_q <= handoff_req_i.slot;
    end else if (word_write) begin
      words_mask_q[write_cluster] <= 1'b0;
      words_busy_q                <= (words_mask_q & (words_mask_q - 1'b1)) != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handoff_i) begin
      words_targets_q <= handoff_req_i.targets;
    end
  end

  // Hand-off writes go first, then ACK words and REQ reads, and completion
  // reads wait
  assign read_cluster = lowest(mask_q);
  assign word_read    = state_q == CPL_GATHER && mask_q != '0 && !word_write && !resolve_i &&
                        !peek_i;
  assign ram_req      = word_write || resolve_i || peek_i || word_read;
  assign ram_we       = word_write || resolve_i;

  always_comb begin
    ram_addr  = {slot_q, read_cluster};
    ram_wdata = write_word;
    if (word_write) begin
      ram_addr = {words_slot_q, write_cluster};
    end else if (resolve_i) begin
      ram_addr  = {resolve_slot_i, resolve_cluster_i};
      ram_wdata = resolve_word_i;
    end else if (peek_i) begin
      ram_addr = {peek_slot_i, peek_cluster_i};
    end
  end

  assign peek_word_o = ram_rdata;

  pt_ram_1rw #(
      .DEPTH(SLOTS * MAX_CLUSTERS),
      .WIDTH(WORD_W)
  ) u_status_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Pick
  // ===========================================================================
  pt_rr_arb #(
      .N(SLOTS)
  ) u_pick_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ready_i),
      .advance_i    (pick),
      .grant_o      (pick_grant_o),
      .grant_index_o(pick_slot)
  );

  // A new request may be picked in the cycle the previous record is taken
  assign can_pick = state_q == CPL_IDLE || (state_q == CPL_RECORD && wr_ready_i);
  assign pick     = can_pick && ready_i != '0 && room_i;
  assign pick_o   = pick;

  // Remote clusters of the pick, selected by the one-hot grant to keep the
  // index encode off the path
  always_comb begin
    pick_clusters = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      pick_clusters |= pick_grant_o[slot] ? clusters_i[slot] : '0;
    end
  end

  // ===========================================================================
  // Gather
  // ===========================================================================
  // Status of the local harts; targets still pending here have timed out
  always_comb begin
    local_word = '0;
    for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
      if (!local_i[slot_q][hart]) begin
        local_word[2*hart+:2] = ST_NONE;
      end else if (pend_i[slot_q][hart]) begin
        local_word[2*hart+:2] = ST_TIMEOUT;
      end else if (skip_i[slot_q][hart]) begin
        local_word[2*hart+:2] = ST_SKIPPED;
      end else begin
        local_word[2*hart+:2] = ST_DONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= CPL_IDLE;
      gather_first_q <= 1'b0;
      slot_q         <= '0;
      mask_q         <= '0;
      read_q         <= 1'b0;
      read_cluster_q <= '0;
    end else begin
      read_q         <= word_read;
      read_cluster_q <= read_cluster;
      gather_first_q <= pick;

      unique case (state_q)
        CPL_GATHER: begin
          if (word_read) begin
            mask_q[read_cluster] <= 1'b0;
          end
          if (mask_q == '0 && !read_q) begin
            state_q <= CPL_STATUS;
          end
        end
        CPL_STATUS: begin
          if (wr_ready_i) begin
            state_q <= CPL_RECORD;
          end
        end
        CPL_RECORD: begin
          if (wr_ready_i) begin
            state_q <= CPL_IDLE;
          end
        end
        default: ;
      endcase

      if (pick) begin
        state_q <= CPL_GATHER;
        slot_q  <= pick_slot;
        mask_q  <= pick_clusters;
      end
    end
  end

  // Status vector and tallies, local word first, then one remote word per read
  always_ff @(posedge clk_i) begin
    if (pick) begin
      vector_q <= '0;
    end else if (gather_first_q) begin
      vector_q[{cluster_id_i, 5'b00000}+:WORD_W] <= local_word;
      done_q                                     <= TALLY_W'(tally(local_word, ST_DONE));
      skipped_q                                  <= TALLY_W'(tally(local_word, ST_SKIPPED));
      timed_out_q                                <= TALLY_W'(tally(local_word, ST_TIMEOUT));
      rec_base_q                                 <= base_q[slot_q];
      rec_seq_q                                  <= seq_i[slot_q];
      rec_substituted_q                          <= substituted_q[slot_q];
      rec_payload_err_q                          <= payload_err_q[slot_q];
    end else if (read_q) begin
      vector_q[{read_cluster_q, 5'b00000}+:WORD_W] <= ram_rdata;
      done_q <= done_q + TALLY_W'(tally(ram_rdata, ST_DONE));
      skipped_q <= skipped_q + TALLY_W'(tally(ram_rdata, ST_SKIPPED));
      timed_out_q <= timed_out_q + TALLY_W'(tally(ram_rdata, ST_TIMEOUT));
    end
  end

  // ===========================================================================
  // Writes
  // ===========================================================================
  always_comb begin
    record             = '0;
    record.seq         = rec_seq_q;
    record.valid       = 1'b1;
    record.substituted = rec_substituted_q;
    record.payload_err = rec_payload_err_q;
    record.done        = done_q;
    record.skipped     = skipped_q;
    record.timed_out   = timed_out_q;
  end

  // The record follows the status vector without waiting for its response
  assign wr_valid_o = state_q == CPL_STATUS || state_q == CPL_RECORD;

  always_comb begin
    wr_o = '0;
    if (state_q == CPL_RECORD) begin
      wr_o.addr     = {rec_base_q, RECORD_OFS};
      wr_o.beats_m1 = 1'b0;
      wr_o.data     = {AXI_DATA_W'(0), record};
      wr_o.tag      = {1'b1, slot_q};
    end else begin
      wr_o.addr     = {rec_base_q, STATUS_OFS};
      wr_o.beats_m1 = 1'b1;
      wr_o.data     = vector_q;
      wr_o.tag      = {1'b0, slot_q};
    end
  end

  // ===========================================================================
  // Slot release
  // ===========================================================================
  // The second response of a request frees its slot, whichever write it is for
  assign rsp_slot = wr_rsp_i.tag[SLOT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_seen_q     <= '0;
      b_err_q      <= '0;
      done_valid_q <= 1'b0;
      done_slot_q  <= '0;
      done_err_q   <= 1'b0;
    end else begin
      if (pick) begin
        b_seen_q[pick_slot] <= 1'b0;
        b_err_q[pick_slot]  <= 1'b0;
      end
      if (wr_rsp_valid_i) begin
        b_seen_q[rsp_slot] <= !b_seen_q[rsp_slot];
        b_err_q[rsp_slot]  <= b_err_q[rsp_slot] || wr_rsp_i.err;
      end
      done_valid_q <= wr_rsp_valid_i && b_seen_q[rsp_slot];
      done_slot_q  <= rsp_slot;
      done_err_q   <= b_err_q[rsp_slot] || wr_rsp_i.err;
    end
  end

  assign done_valid_o  = done_valid_q;
  assign done_slot_o   = done_slot_q;
  assign done_wr_err_o = done_err_q;

  // Sequence number, origin and count are kept by pt_sd_dist
  logic unused_req;
  assign unused_req = ^{handoff_req_i.seq, handoff_req_i.origin, handoff_req_i.count};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(cpl_valid_known, {wr_valid_o, done_valid_o, pick_o, words_busy_o})
  `PT_ASSERT_STABLE(cpl_wr_stable, wr_valid_o, wr_ready_i, wr_o)
  `PT_ASSERT(cpl_pick_ready, pick |-> ready_i[pick_slot])
  `PT_ASSERT(cpl_words_busy, words_busy_q == (words_mask_q != '0))
  `PT_ASSERT(cpl_words_done, handoff_i |-> !word_write)
  `PT_ASSERT(cpl_resolve_alone,
             resolve_i |-> !word_write && (state_q != CPL_GATHER || slot_q != resolve_slot_i))
  `PT_ASSERT(cpl_rsp_slot, wr_rsp_valid_i |-> wr_rsp_i.tag[SLOT_W] == b_seen_q[rsp_slot])
  `PT_ASSERT(cpl_one_read, read_q |-> !gather_first_q)
  `PT_ASSERT(cpl_peek_alone, peek_i |-> !word_write && !resolve_i)
  `PT_ASSERT(cpl_rsp_not_picked, wr_rsp_valid_i && pick |-> rsp_slot != pick_slot)

  `PT_COVER(cpl_pick_in_record, pick && state_q == CPL_RECORD)
  `PT_COVER(cpl_remote_words, read_q)

endmodule
