// =============================================================================
// Vpt_top.h : one cluster's ports as the single-cluster harness sees them
// =============================================================================

#pragma once

// The single-cluster components (behavioral cores, AXI subordinate, APB
// manager) drive a model class of this name. Here it is a plain set of port
// values, copied to and from one pt_top instance of tb_chip every cycle.

#include "chip_signals.h"

class Vpt_top {
 public:
  Vpt_top(VerilatedContext*, const char*) {}

  void eval() {}
  void final() {}

  CData clk_i = 0;
  CData rst_ni = 0;
  CData cold_rst_ni = 0;
  CData cluster_id_i = 0;

#define CHIP_DECLARE(name, width) chip::SignalType<(width)> name{};
  CHIP_INPUTS(CHIP_DECLARE)
  CHIP_OUTPUTS(CHIP_DECLARE)
#undef CHIP_DECLARE

  // Link ports belong to the fabric model; these only take the harness's reset values
  CData xc_tx_credit_i = 0;
  CData xc_rx_valid_i = 0;
  QData xc_rx_flit_i = 0;
  CData xc_rx_vc_i = 0;
  CData xc_rx_head_i = 0;
  CData xc_rx_tail_i = 0;
};
