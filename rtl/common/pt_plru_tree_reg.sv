// =============================================================================
// pt_plru_tree_reg.sv : tree pseudo-LRU with a registered victim
// =============================================================================

`include "pt_assert.svh"

module pt_plru_tree_reg #(
    parameter  int unsigned N       = 48,
    localparam int unsigned INDEX_W = N > 1 ? $clog2(N) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               touch_valid_i,
    input  logic [INDEX_W-1:0] touch_index_i,
    output logic [INDEX_W-1:0] victim_o,
    output logic [      N-1:0] victim_onehot_o
);

  localparam int unsigned HALF    = 1 << (INDEX_W - 1);
  localparam int unsigned RIGHT   = N - HALF;
  localparam int unsigned LEFT_W  = HALF > 1 ? $clog2(HALF) : 1;
  localparam int unsigned RIGHT_W = RIGHT > 1 ? $clog2(RIGHT) : 1;

  // Root bit set: the victim lies in the right half
  logic               root_q;
  logic               touch_right;
  logic [ LEFT_W-1:0] left_index;
  logic [RIGHT_W-1:0] right_index;
  logic [ LEFT_W-1:0] left_victim;
  logic [RIGHT_W-1:0] right_victim;
  logic [INDEX_W-1:0] left_full;
  logic [INDEX_W-1:0] right_full;
  logic [   HALF-1:0] left_onehot;
  logic [  RIGHT-1:0] right_onehot;

  // Victim of each half as it was in the last cycle
  logic [INDEX_W-1:0] left_full_q;
  logic [INDEX_W-1:0] right_full_q;
  logic [   HALF-1:0] left_onehot_q;
  logic [  RIGHT-1:0] right_onehot_q;

  // ---------------------------------------------------------------------------
  // Halves, each a tree of its own below the root
  // ---------------------------------------------------------------------------
  assign touch_right = touch_index_i[INDEX_W-1];
  assign left_index  = HALF > 1 ? touch_index_i[LEFT_W-1:0] : '0;
  assign right_index = RIGHT > 1 ? touch_index_i[RIGHT_W-1:0] : '0;

  pt_plru_tree #(
      .N(HALF)
  ) u_left (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .touch_valid_i(touch_valid_i && !touch_right),
      .touch_index_i(left_index),
      .victim_o     (left_victim)
  );

  pt_plru_tree #(
      .N(RIGHT)
  ) u_right (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .touch_valid_i(touch_valid_i && touch_right),
      .touch_index_i(right_index),
      .victim_o     (right_victim)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= 1'b0;
    end else if (touch_valid_i) begin
      root_q <= !touch_right;
    end
  end

  // ---------------------------------------------------------------------------
  // Victim
  // ---------------------------------------------------------------------------
  // A touch turns the root away from the touched half and leaves the other
  // half as it was, so the half that the root selects has the victim it had
  // in the last cycle. The halves' victims are registered from their trees
  // alone, and no touch reaches these registers.
  always_comb begin
    left_onehot                = '0;
    right_onehot               = '0;
    left_onehot[left_victim]   = 1'b1;
    right_onehot[right_victim] = 1'b1;
  end

  assign left_full  = INDEX_W'(left_victim);
  assign right_full = INDEX_W'(HALF) | INDEX_W'(right_victim);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_full_q    <= '0;
      right_full_q   <= INDEX_W'(HALF);
      left_onehot_q  <= HALF'(1);
      right_onehot_q <= RIGHT'(1);
    end else begin
      left_full_q    <= left_full;
      right_full_q   <= right_full;
      left_onehot_q  <= left_onehot;
      right_onehot_q <= right_onehot;
    end
  end

  assign victim_o        = root_q ? right_full_q : left_full_q;
  assign victim_onehot_o = root_q ? {right_onehot_q, HALF'(0)} : {RIGHT'(0), left_onehot_q};

  `PT_STATIC_ASSERT(plru_reg_size, N > 1)
  `PT_ASSERT(plru_reg_victim_now, victim_o == (root_q ? right_full : left_full))
  `PT_ASSERT(plru_reg_onehot_index, victim_onehot_o == N'(1) << victim_o)
  `PT_ASSERT(plru_reg_touch_in_range, touch_valid_i |-> int'(touch_index_i) < N)

endmodule
