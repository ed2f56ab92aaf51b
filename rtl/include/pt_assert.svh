// =============================================================================
// pt_assert.svh : assertion macros used in every module
// =============================================================================

`ifndef PT_ASSERT_SVH
`define PT_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef PT_NO_ASSERT
`define PT_ASSERTIONS_ON
`endif
`endif

`ifdef PT_ASSERTIONS_ON

// Property holds on every clock outside reset
`define PT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("[%m] %s failed", `"name`");

// Signal is never X or Z outside reset
`define PT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `PT_ASSERT(name, !$isunknown(sig), clk, rst_n)

// A valid held without ready keeps its payload and stays asserted
`define PT_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `PT_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

// At most one bit set
`define PT_ASSERT_ONEHOT0(name, vec, clk = clk_i, rst_n = rst_ni) \
  `PT_ASSERT(name, $onehot0(vec), clk, rst_n)

// Event seen by simulation coverage
`define PT_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

// Elaboration-time check on parameters
`define PT_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error("[%m] static assertion %s failed", `"name`"); \
  end

`else

`define PT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define PT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define PT_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define PT_ASSERT_ONEHOT0(name, vec, clk = clk_i, rst_n = rst_ni)
`define PT_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define PT_STATIC_ASSERT(name, cond)

`endif

`endif
