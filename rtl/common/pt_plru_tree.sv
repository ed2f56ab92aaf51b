// =============================================================================
// pt_plru_tree.sv : tree pseudo-LRU over any number of ways
// =============================================================================

`include "pt_assert.svh"

module pt_plru_tree #(
  parameter int unsigned N = 8
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                touch_valid_i,
  input  logic [(N > 1 ? $clog2(N) : 1)-1:0]  touch_index_i,
  output logic [(N > 1 ? $clog2(N) : 1)-1:0]  victim_o
);

  localparam int unsigned LEVELS = N > 1 ? $clog2(N) : 1;
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned NODES  = LEAVES - 1;

  // Node bit set: the victim lies in the right subtree
  logic [NODES-1:0] tree_q;
  logic [NODES-1:0] tree_d;

  // ---------------------------------------------------------------------------
  // Touch: point every node on the path away from the way
  // ---------------------------------------------------------------------------
  always_comb begin
    int unsigned node;
    tree_d = tree_q;
    node   = 0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      logic go_right;
      go_right     = touch_index_i[LEVELS-1-level];
      tree_d[node] = !go_right;
      node         = 2 * node + 1 + int'(go_right);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_q <= '0;
    end else if (touch_valid_i) begin
      tree_q <= tree_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Victim: follow the bits, never into a subtree of padding leaves
  // ---------------------------------------------------------------------------
  // Each level indexes only its own nodes, by the path above it
  for (genvar level = 0; level < LEVELS; level++) begin : g_victim
    localparam int unsigned WIDTH = 1 << level;
    localparam int unsigned HALF = LEAVES >> (level + 1);

    logic [WIDTH-1:0] nodes;

    assign nodes = tree_q[WIDTH-1+:WIDTH];

    if (level == 0) begin : g_root
      assign victim_o[LEVELS-1] = nodes[0] && HALF < N;
    end else begin : g_inner
      logic [level-1:0] path;

      assign path = victim_o[LEVELS-1-:level];
      assign victim_o[LEVELS-1-level] = nodes[path] && (int'(path) << (LEVELS - level)) + HALF < N;
    end
  end

  `PT_ASSERT(plru_victim_in_range, int'(victim_o) < N)
  `PT_ASSERT(plru_touch_in_range, touch_valid_i |-> int'(touch_index_i) < N)

endmodule
