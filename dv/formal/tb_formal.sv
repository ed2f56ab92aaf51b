// =============================================================================
// tb_formal.sv : random stimulus for the formal checkers in simulation
// =============================================================================

`include "pt_assert.svh"

module tb_formal;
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
