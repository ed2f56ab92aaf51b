// =============================================================================
// pt_sd_dist_ctx.sv : acks of remote-origin requests
// =============================================================================

`include "pt_assert.svh"

module pt_sd_dist_ctx
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter  int unsigned NUM_HARTS = 16,
  parameter  int unsigned CONTEXTS  = 14,
  localparam int unsigned CTX_W     = $clog2(CONTEXTS)
) (
  input logic clk_i,
  // The reset also disables the assertions, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Request taken for dispatch
  input logic                 start_i,
  input logic [    CTX_W-1:0] start_ctx_i,
  input logic [   DSEQ_W-1:0] start_dseq_i,
  input logic [NUM_HARTS-1:0] start_local_i,

  // First action sent
  input logic                 first_i,
  input logic [    CTX_W-1:0] first_ctx_i,
  input logic [NUM_HARTS-1:0] first_targets_i,
  input logic [NUM_HARTS-1:0] first_skipped_i,

  // Registered acks and walker progress
  input  logic       [NUM_HARTS-1:0] ack_valid_i,
  input  pt_sd_ack_t [NUM_HARTS-1:0] ack_i,
  output logic       [NUM_HARTS-1:0] ack_match_o,
  input  logic       [   DSEQ_W-1:0] walker_done_i,

  // Context use, and the answer toward the initiating cluster
  output logic [      CONTEXTS-1:0] live_o,
  output logic                      done_valid_o,
  input  logic                      done_ready_i,
  output logic [         CTX_W-1:0] done_ctx_o,
  output logic [2*HARTS_PER_CL-1:0] done_word_o
);

  // verilog_format: off
  logic [CONTEXTS-1:0]                live_q;
  logic [CONTEXTS-1:0]                dispatched_q;
  logic [CONTEXTS-1:0]                walker_pend_q;
  logic [CONTEXTS-1:0][NUM_HARTS-1:0] local_q;
  logic [CONTEXTS-1:0][NUM_HARTS-1:0] pend_q;
  logic [CONTEXTS-1:0][NUM_HARTS-1:0] skip_q;
  logic [CONTEXTS-1:0][DSEQ_W-1:0]    dseq_q;

  logic [CONTEXTS-1:0]       finished;
  logic [CONTEXTS-1:0]       finish_pick;
  logic [CTX_W-1:0]          finish_ctx;
  logic                      load;
  logic [2*HARTS_PER_CL-1:0] word;

  logic                      done_valid_q;
  logic [CTX_W-1:0]          done_ctx_q;
  logic [2*HARTS_PER_CL-1:0] done_word_q;
  // verilog_format: on

  // ===========================================================================
  // Ack match
  // ===========================================================================
  // Slot numbers of contexts overlap those of local requests. The dseq tells
  // them apart, because every agent acks its requests in dispatch order.
  always_comb begin
    for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
      ack_match_o[hart] = 1'b0;
      for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (ack_valid_i[hart] && ack_i[hart].slot == SLOT_W'(ctx) && live_q[ctx] &&
            dispatched_q[ctx] && dseq_q[ctx] == ack_i[hart].dseq && pend_q[ctx][hart]) begin
          ack_match_o[hart] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Context state
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      dispatched_q  <= '0;
      walker_pend_q <= '0;
      local_q       <= '0;
      pend_q        <= '0;
      skip_q        <= '0;
      dseq_q        <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
        // A request without local targets is answered at once
        if (start_i && start_ctx_i == CTX_W'(ctx)) begin
          live_q[ctx]        <= 1'b1;
          dispatched_q[ctx]  <= start_local_i == '0;
          walker_pend_q[ctx] <= 1'b0;
          local_q[ctx]       <= start_local_i;
          pend_q[ctx]        <= '0;
          skip_q[ctx]        <= '0;
          dseq_q[ctx]        <= start_dseq_i;
        end

        if (first_i && first_ctx_i == CTX_W'(ctx)) begin
          dispatched_q[ctx]  <= 1'b1;
          walker_pend_q[ctx] <= 1'b1;
          pend_q[ctx]        <= first_targets_i;
          skip_q[ctx]        <= first_skipped_i;
        end

        if (walker_pend_q[ctx] && pt_dseq_le(dseq_q[ctx], walker_done_i)) begin
          walker_pend_q[ctx] <= 1'b0;
        end

        for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
          if (ack_valid_i[hart] && ack_match_o[hart] && ack_i[hart].slot == SLOT_W'(ctx)) begin
            pend_q[ctx][hart] <= 1'b0;
            skip_q[ctx][hart] <= ack_i[hart].skipped;
          end
        end

        if (load && finish_pick[ctx]) begin
          live_q[ctx] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Answer
  // ===========================================================================
  // A context is freed when its answer is loaded. The initiating cluster can
  // reuse it only after that answer arrives.
  always_comb begin
    for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
      finished[ctx] = live_q[ctx] && dispatched_q[ctx] && !walker_pend_q[ctx] && pend_q[ctx] == '0;
    end
  end

  assign finish_pick = finished & (~finished + 1'b1);

  always_comb begin
    finish_ctx = '0;
    for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (finish_pick[ctx]) begin
        finish_ctx = CTX_W'(ctx);
      end
    end
  end

  // One-hot select, because the context count is not a power of two
  always_comb begin
    word = '0;
    for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
      for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
        if (finish_pick[ctx] && local_q[ctx][hart]) begin
          word[2*hart+:2] |= skip_q[ctx][hart] ? ST_SKIPPED : ST_DONE;
        end
      end
    end
  end

  assign load = finished != '0 && (!done_valid_q || done_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_ctx_q   <= '0;
      done_word_q  <= '0;
    end else if (load) begin
      done_valid_q <= 1'b1;
      done_ctx_q   <= finish_ctx;
      done_word_q  <= word;
    end else if (done_ready_i) begin
      done_valid_q <= 1'b0;
    end
  end

  assign live_o       = live_q;
  assign done_valid_o = done_valid_q;
  assign done_ctx_o   = done_ctx_q;
  assign done_word_o  = done_word_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(ctx_done_known, done_valid_o)
  `PT_ASSERT_STABLE(ctx_done_stable, done_valid_o, done_ready_i, {done_ctx_o, done_word_o})
  `PT_ASSERT(ctx_start_free, start_i |-> !live_q[start_ctx_i] && 32'(start_ctx_i) < CONTEXTS)
  `PT_ASSERT(ctx_first_live, first_i |-> live_q[first_ctx_i] && !dispatched_q[first_ctx_i])

endmodule
