// =============================================================================
// chip_signals.h : port list of one cluster with widths
// =============================================================================

#pragma once

#include <type_traits>

#include "verilated.h"

#ifndef TB_NUM_HARTS
#define TB_NUM_HARTS 2
#endif

namespace chip {

constexpr int kHarts = TB_NUM_HARTS;

// Verilator's C++ type for a signal of width bits
template <int Width>
using SignalType = typename std::conditional<
    (Width <= 8), CData,
    typename std::conditional<
        (Width <= 16), SData,
        typename std::conditional<(Width <= 32), IData,
                                  typename std::conditional<(Width <= 64), QData,
                                                            VlWide<(Width + 31) / 32>>::type>::type>::type>::type;

}  // namespace chip

// -----------------------------------------------------------------------------
// Inputs of pt_top other than clock, reset and cluster strap: name, width
// -----------------------------------------------------------------------------
#define CHIP_INPUTS(X)                                                          \
  X(itlb_req_valid_i, chip::kHarts)                                             \
  X(itlb_req_tag_i, 3 * chip::kHarts)                                           \
  X(itlb_req_vaddr_i, 64 * chip::kHarts)                                        \
  X(itlb_req_priv_u_i, chip::kHarts)                                            \
  X(itlb_req_virt_i, chip::kHarts)                                              \
  X(dtlb_req_valid_i, chip::kHarts)                                             \
  X(dtlb_req_tag_i, 3 * chip::kHarts)                                           \
  X(dtlb_req_vaddr_i, 64 * chip::kHarts)                                        \
  X(dtlb_req_store_i, chip::kHarts)                                             \
  X(dtlb_req_priv_u_i, chip::kHarts)                                            \
  X(dtlb_req_virt_i, chip::kHarts)                                              \
  X(dtlb_req_hlvx_i, chip::kHarts)                                              \
  X(hart_satp_i, 64 * chip::kHarts)                                             \
  X(hart_vsatp_i, 64 * chip::kHarts)                                            \
  X(hart_hgatp_i, 64 * chip::kHarts)                                            \
  X(hart_sum_i, chip::kHarts)                                                   \
  X(hart_mxr_i, chip::kHarts)                                                   \
  X(hart_vsum_i, chip::kHarts)                                                  \
  X(hart_vmxr_i, chip::kHarts)                                                  \
  X(hart_adue_i, chip::kHarts)                                                  \
  X(hart_hadue_i, chip::kHarts)                                                 \
  X(axi_awready_i, 1)                                                           \
  X(axi_wready_i, 1)                                                            \
  X(axi_bvalid_i, 1)                                                            \
  X(axi_bid_i, 4)                                                               \
  X(axi_bresp_i, 2)                                                             \
  X(axi_arready_i, 1)                                                           \
  X(axi_rvalid_i, 1)                                                            \
  X(axi_rid_i, 4)                                                               \
  X(axi_rdata_i, 128)                                                           \
  X(axi_rresp_i, 2)                                                             \
  X(axi_rlast_i, 1)                                                             \
  X(apb_psel_i, 1)                                                              \
  X(apb_penable_i, 1)                                                           \
  X(apb_pwrite_i, 1)                                                            \
  X(apb_paddr_i, 16)                                                            \
  X(apb_pwdata_i, 32)                                                           \
  X(apb_pstrb_i, 4)                                                             \
  X(apb_pprot_i, 3)

// -----------------------------------------------------------------------------
// Outputs of pt_top: name, width
// -----------------------------------------------------------------------------
#define CHIP_OUTPUTS(X)                                                         \
  X(itlb_req_ready_o, chip::kHarts)                                             \
  X(itlb_rsp_valid_o, chip::kHarts)                                             \
  X(itlb_rsp_tag_o, 3 * chip::kHarts)                                           \
  X(itlb_rsp_fault_o, chip::kHarts)                                             \
  X(itlb_rsp_paddr_o, 56 * chip::kHarts)                                        \
  X(itlb_rsp_cause_o, 5 * chip::kHarts)                                         \
  X(itlb_rsp_tval_o, 64 * chip::kHarts)                                         \
  X(itlb_rsp_tval2_o, 64 * chip::kHarts)                                        \
  X(itlb_rsp_implicit_o, chip::kHarts)                                          \
  X(dtlb_req_ready_o, chip::kHarts)                                             \
  X(dtlb_rsp_valid_o, chip::kHarts)                                             \
  X(dtlb_rsp_tag_o, 3 * chip::kHarts)                                           \
  X(dtlb_rsp_fault_o, chip::kHarts)                                             \
  X(dtlb_rsp_paddr_o, 56 * chip::kHarts)                                        \
  X(dtlb_rsp_cause_o, 5 * chip::kHarts)                                         \
  X(dtlb_rsp_tval_o, 64 * chip::kHarts)                                         \
  X(dtlb_rsp_tval2_o, 64 * chip::kHarts)                                        \
  X(dtlb_rsp_implicit_o, chip::kHarts)                                          \
  X(axi_awvalid_o, 1)                                                           \
  X(axi_awid_o, 4)                                                              \
  X(axi_awaddr_o, 56)                                                           \
  X(axi_awlen_o, 8)                                                             \
  X(axi_awsize_o, 3)                                                            \
  X(axi_awburst_o, 2)                                                           \
  X(axi_awlock_o, 1)                                                            \
  X(axi_awcache_o, 4)                                                           \
  X(axi_awprot_o, 3)                                                            \
  X(axi_awqos_o, 4)                                                             \
  X(axi_awatop_o, 6)                                                            \
  X(axi_wvalid_o, 1)                                                            \
  X(axi_wdata_o, 128)                                                           \
  X(axi_wstrb_o, 16)                                                            \
  X(axi_wlast_o, 1)                                                             \
  X(axi_bready_o, 1)                                                            \
  X(axi_arvalid_o, 1)                                                           \
  X(axi_arid_o, 4)                                                              \
  X(axi_araddr_o, 56)                                                           \
  X(axi_arlen_o, 8)                                                             \
  X(axi_arsize_o, 3)                                                            \
  X(axi_arburst_o, 2)                                                           \
  X(axi_arlock_o, 1)                                                            \
  X(axi_arcache_o, 4)                                                           \
  X(axi_arprot_o, 3)                                                            \
  X(axi_arqos_o, 4)                                                             \
  X(axi_rready_o, 1)                                                            \
  X(apb_pready_o, 1)                                                            \
  X(apb_prdata_o, 32)                                                           \
  X(apb_pslverr_o, 1)                                                           \
  X(irq_o, 1)
