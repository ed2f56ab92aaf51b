// =============================================================================
// pt_cfg_pkg.sv : build parameters for the HYP and NATIVE builds
// =============================================================================

package pt_cfg_pkg;

  // ---------------------------------------------------------------------------
  // Build selection
  // ---------------------------------------------------------------------------
`ifdef PT_NATIVE
  localparam bit          HYP          = 1'b0;
`else
  localparam bit          HYP          = 1'b1;
`endif

  // ---------------------------------------------------------------------------
  // Address and tag widths
  // ---------------------------------------------------------------------------
  localparam int unsigned XLEN         = 64;
  localparam int unsigned PA_W         = 56;
  localparam int unsigned PPN_W        = 44;
  localparam int unsigned GPA_W        = HYP ? 59 : 1;
  localparam int unsigned ASID_W       = 16;
  localparam int unsigned VMID_W       = HYP ? 14 : 1;

  // VPN bits held in a TLB tag: VA[58:12] covers a guest physical address of
  // Sv57x4 when vsatp is Bare, VA[56:12] covers Sv57
  localparam int unsigned VPN_W        = HYP ? 47 : 45;

  // Full VPN as carried by a miss: VA[63:12]
  localparam int unsigned FULL_VPN_W   = XLEN - 12;

  // ---------------------------------------------------------------------------
  // Translation path sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned ITLB_ENTRIES = 32;
  localparam int unsigned DTLB_ENTRIES = 48;
  localparam int unsigned L1_MISSES    = 4;
  localparam int unsigned TAG_W        = 3;
  localparam int unsigned L1_TAGS      = 1 << TAG_W;

  localparam int unsigned L2_SETS      = 256;
  localparam int unsigned L2_WAYS      = 8;
  localparam int unsigned L2_SP_SETS   = 64;
  localparam int unsigned L2_SP_WAYS   = 4;
  localparam int unsigned L2_MSHRS     = 8;

  // Guest 2 MiB frame hash kept in flops beside every V=1 entry
  localparam int unsigned GHASH_W      = HYP ? 4 : 1;

  // A miss made stale this many times holds off the next quiesce window
  localparam int unsigned STALE_LIMIT  = 2;

  // ---------------------------------------------------------------------------
  // Walker and walk caches
  // ---------------------------------------------------------------------------
  localparam int unsigned WALK_SLOTS   = 8;
  localparam int unsigned PWC_VS       = 32;
  localparam int unsigned PWC_G        = HYP ? 32 : 0;
  localparam int unsigned PWC_NEST     = HYP ? 16 : 0;
  localparam int unsigned PARTITIONS   = 4;

  // ---------------------------------------------------------------------------
  // Cluster-wide buses
  // ---------------------------------------------------------------------------
  localparam int unsigned EPOCH_W      = 2;
  localparam int unsigned WALK_SKID    = 2;
  localparam int unsigned WALK_RSP_BUF = 2;
  localparam int unsigned WALK_PURGE_Q = 4;

  // ---------------------------------------------------------------------------
  // Shootdown sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_CLUSTERS = 8;
  localparam int unsigned HARTS_PER_CL = 16;
  localparam int unsigned TARGETS      = MAX_CLUSTERS * HARTS_PER_CL;
  localparam int unsigned SLOTS        = 32;
  localparam int unsigned MAX_ACTIONS  = 8;
  localparam int unsigned MAX_PAGES    = 512;
  localparam int unsigned SEQ_W        = 16;
  localparam int unsigned DSEQ_W       = 8;
  localparam int unsigned AGENT_FIFO   = 8;
  localparam int unsigned SWEEP_SLOTS  = 4;
  localparam int unsigned WINDOW_LIMIT = 64;
  localparam int unsigned ERRLOG_DEPTH = 16;

  // ---------------------------------------------------------------------------
  // Inter-cluster link
  // ---------------------------------------------------------------------------
  localparam int unsigned XC_TRACKERS  = 2;
  localparam int unsigned XC_RX_DEPTH  = 4;

  // ---------------------------------------------------------------------------
  // Bus widths
  // ---------------------------------------------------------------------------
  localparam int unsigned AXI_ID_W     = 4;
  localparam int unsigned AXI_ADDR_W   = PA_W;
  localparam int unsigned AXI_DATA_W   = 128;
  localparam int unsigned AXI_STRB_W   = AXI_DATA_W / 8;
  localparam int unsigned APB_ADDR_W   = 16;
  localparam int unsigned APB_DATA_W   = 32;
  localparam int unsigned XC_FLIT_W    = 64;

  // ---------------------------------------------------------------------------
  // AXI credits and IDs
  // ---------------------------------------------------------------------------
  localparam int unsigned WALK_CREDITS = WALK_SLOTS;
  localparam int unsigned SD_RD_CREDITS = 2;
  localparam int unsigned SD_WR_BUDGET = 4;
  localparam int unsigned SD_RD_ID0    = 8;
  localparam int unsigned SD_WR_ID     = 8;

endpackage
