// =============================================================================
// pt_prefix_or.sv : OR of the bits below each bit
// =============================================================================

`include "pt_assert.svh"

module pt_prefix_or #(
    parameter int unsigned N = 4
) (
    input  logic [N-1:0] bits_i,
    output logic [N-1:0] below_o
);

  `PT_STATIC_ASSERT(prefix_or_width, N >= 1)

  // Bit i is set when any bit below i is set, in log2(N) steps with no carry
  // chain
  always_comb begin
    below_o = bits_i << 1;
    for (int unsigned step = 1; step < N; step *= 2) begin
      below_o |= below_o << step;
    end
  end

endmodule
