// =============================================================================
// fv_fifo.sv : FIFO against a shift-register reference
// =============================================================================

`include "pt_assert.svh"

module fv_fifo #(
  parameter int unsigned DEPTH = 4
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       flush_i,
  input  logic       push_valid_i,
  input  logic [1:0] push_i,
  input  logic       pop_ready_i
);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic             push_ready;
  logic             pop_valid;
  logic [1:0]       pop_data;
  logic [CNT_W-1:0] count;

  pt_fifo #(
    .DEPTH (DEPTH),
    .T     (logic [1:0])
  ) u_fifo (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_i),
    .push_valid_i (push_valid_i),
    .push_ready_o (push_ready),
    .push_i       (push_i),
    .pop_valid_o  (pop_valid),
    .pop_ready_i  (pop_ready_i),
    .pop_o        (pop_data),
    .count_o      (count)
  );

  // ---------------------------------------------------------------------------
  // Reference queue, head in entry 0
  // ---------------------------------------------------------------------------
  logic [1:0]       model_q[DEPTH];
  logic [CNT_W-1:0] model_count_q;
  logic             push;
  logic             pop;

  assign push = push_valid_i && push_ready;
  assign pop  = pop_valid && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
    end else if (flush_i) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (pop) begin
        model_q[i] <= i + 1 < DEPTH ? model_q[i+1] : model_q[i];
      end
    end
    if (push) begin
      model_q[pop ? model_count_q - 1'b1 : model_count_q] <= push_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic count_matches;
  logic count_bounded;
  logic ready_matches;
  logic head_matches;

  assign count_matches = count == model_count_q && pop_valid == (model_count_q != '0);
  assign count_bounded = count <= CNT_W'(DEPTH);
  assign ready_matches = push_ready == (model_count_q != CNT_W'(DEPTH));
  assign head_matches  = !pop_valid || pop_data == model_q[0];

`ifdef FORMAL
  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;


  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assert (count_matches);
      assert (count_bounded);
      assert (ready_matches);
      assert (head_matches);
    end
  end
`else
  `PT_ASSERT(fifo_count_matches, count_matches)
  `PT_ASSERT(fifo_count_bounded, count_bounded)
  `PT_ASSERT(fifo_ready_matches, ready_matches)
  `PT_ASSERT(fifo_head_matches, head_matches)
`endif
endmodule
