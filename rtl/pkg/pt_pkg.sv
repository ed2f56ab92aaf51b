// =============================================================================
// pt_pkg.sv : shared types, formats and helper functions
// =============================================================================

package pt_pkg;

  import pt_cfg_pkg::*;

  // ===========================================================================
  // Translation
  // ===========================================================================

  typedef enum logic [1:0] {
    ACC_FETCH = 2'd0,
    ACC_LOAD  = 2'd1,
    ACC_STORE = 2'd2
  } pt_access_e;

  typedef enum logic [2:0] {
    PG_4K   = 3'd0,
    PG_2M   = 3'd1,
    PG_1G   = 3'd2,
    PG_512G = 3'd3,
    PG_256T = 3'd4
  } pt_pgsize_e;

  // First stage: Sv39, Sv48, Sv57; G-stage: Sv39x4, Sv48x4, Sv57x4
  typedef enum logic [1:0] {
    MODE_BARE = 2'd0,
    MODE_SV39 = 2'd1,
    MODE_SV48 = 2'd2,
    MODE_SV57 = 2'd3
  } pt_mode_e;

  typedef enum logic [4:0] {
    EXC_NONE         = 5'd0,
    EXC_INST_ACCESS  = 5'd1,
    EXC_LOAD_ACCESS  = 5'd5,
    EXC_STORE_ACCESS = 5'd7,
    EXC_INST_PAGE    = 5'd12,
    EXC_LOAD_PAGE    = 5'd13,
    EXC_STORE_PAGE   = 5'd15,
    EXC_INST_GUEST   = 5'd20,
    EXC_LOAD_GUEST   = 5'd21,
    EXC_STORE_GUEST  = 5'd23
  } pt_exc_e;

  typedef enum logic [1:0] {
    RES_LEAF  = 2'd0,
    RES_FAULT = 2'd1,
    RES_RETRY = 2'd2
  } pt_result_e;

  typedef enum logic [1:0] {
    FLT_PAGE   = 2'd0,
    FLT_GUEST  = 2'd1,
    FLT_ACCESS = 2'd2
  } pt_fault_e;

  // satp, vsatp and hgatp MODE field values
  localparam logic [3:0] SATP_SV39 = 4'd8;
  localparam logic [3:0] SATP_SV48 = 4'd9;
  localparam logic [3:0] SATP_SV57 = 4'd10;

  // ---------------------------------------------------------------------------
  // Hart port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [XLEN-1:0]  vaddr;
    pt_access_e       access;
    logic             priv_u;
    logic             virt;
    logic             hlvx;
  } pt_xlate_req_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             fault;
    logic [PA_W-1:0]  paddr;
    pt_exc_e          cause;
    logic [XLEN-1:0]  tval;
    logic [XLEN-1:0]  tval2;
    logic             implicit;
  } pt_xlate_rsp_t;

  // CSR view of one hart, as driven on the top's context ports
  typedef struct packed {
    logic [XLEN-1:0] satp;
    logic [XLEN-1:0] vsatp;
    logic [XLEN-1:0] hgatp;
    logic            sum;
    logic            mxr;
    logic            vsum;
    logic            vmxr;
    logic            adue;
    logic            hadue;
  } pt_hart_ctx_t;

  // ---------------------------------------------------------------------------
  // Walk context, sampled when a request is accepted
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              virt;
    pt_mode_e          s_mode;
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0]  s_root;
    pt_mode_e          g_mode;
    logic [VMID_W-1:0] vmid;
    logic [PPN_W-1:0]  g_root;
    logic              sum;
    logic              mxr;
    logic              g_mxr;
    logic              adue;
    logic              g_adue;
  } pt_wctx_t;

  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic d;
  } pt_perm_t;

  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic d;
  } pt_gperm_t;

  // ---------------------------------------------------------------------------
  // TLB entry, as filled into L1 and L2
  // ---------------------------------------------------------------------------
  // A vs_bare entry comes from a V=1 walk with vsatp Bare. It carries no
  // VS-stage permissions and hits only requests whose vsatp is Bare too.
  typedef struct packed {
    logic [VPN_W-1:0]   vpn;
    pt_pgsize_e         size;
    logic [ASID_W-1:0]  asid;
    logic [VMID_W-1:0]  vmid;
    logic               glb;
    logic               virt;
    logic               vs_bare;
    logic [PPN_W-1:0]   ppn;
    pt_perm_t           perm;
    pt_gperm_t          gperm;
    logic               frag;
    logic               gbig;
    logic [GHASH_W-1:0] ghash;
  } pt_tlb_entry_t;

  // ---------------------------------------------------------------------------
  // Misses, walks and their answers
  // ---------------------------------------------------------------------------
  localparam int unsigned MISS_ID_W = $clog2(L1_MISSES);
  localparam int unsigned MSHR_ID_W = $clog2(L2_MSHRS);
  localparam int unsigned FILL_ID_W = MSHR_ID_W;

  typedef struct packed {
    logic [MISS_ID_W-1:0]  id;
    logic [FULL_VPN_W-1:0] vpn;
    pt_access_e            access;
    logic                  priv_u;
    logic                  hlvx;
    logic                  must_walk;
    pt_wctx_t              ctx;
  } pt_miss_req_t;

  typedef struct packed {
    logic [MSHR_ID_W-1:0]  id;
    logic [EPOCH_W-1:0]    epoch;
    logic [FULL_VPN_W-1:0] vpn;
    pt_access_e            access;
    logic                  priv_u;
    logic                  hlvx;
    pt_wctx_t              ctx;
  } pt_walk_req_t;

  // A guest-page fault reports the whole guest physical address, which a VS
  // leaf can set above the G-stage width, and which is the whole virtual
  // address under vsatp Bare
  typedef struct packed {
    pt_fault_e       kind;
    logic            dep;
    logic            implicit;
    logic [XLEN-1:0] gpa;
    pt_access_e      access;
    logic            priv_u;
    logic            hlvx;
  } pt_fault_info_t;

  // Walker to L2 (id is the MSHR) and L2 to L1 (id is the miss entry)
  typedef struct packed {
    logic [FILL_ID_W-1:0] id;
    pt_result_e           result;
    pt_tlb_entry_t        entry;
    pt_fault_info_t       fault;
  } pt_fill_t;

  // ---------------------------------------------------------------------------
  // Walker memory port
  // ---------------------------------------------------------------------------
  localparam int unsigned SLOT_ID_W = $clog2(WALK_SLOTS);

  typedef struct packed {
    logic [SLOT_ID_W-1:0] slot;
    logic [PA_W-1:0]      addr;
    logic                 atomic;
    logic [XLEN-1:0]      compare;
    logic [XLEN-1:0]      swap;
  } pt_walk_mem_req_t;

  typedef struct packed {
    logic [SLOT_ID_W-1:0] slot;
    logic [XLEN-1:0]      data;
    logic                 err;
  } pt_walk_mem_rsp_t;

  // ===========================================================================
  // Shootdown
  // ===========================================================================

  typedef enum logic [2:0] {
    SD_ADDR = 3'd0,
    SD_ASID = 3'd1,
    SD_GPA  = 3'd2,
    SD_VMID = 3'd3,
    SD_ALL  = 3'd4
  } pt_sd_kind_e;

  // Payload action as stored in memory, 16 bytes
  typedef struct packed {
    logic [63:0] addr;
    logic [1:0]  rsvd_hi;
    logic [13:0] vmid;
    logic [15:0] asid;
    logic [5:0]  rsvd_mid;
    logic [9:0]  pages;
    logic [9:0]  rsvd_lo;
    logic        every;
    logic        use_asid;
    logic        scope_vs;
    logic [2:0]  kind;
  } pt_sd_raw_action_t;

  // Decoded action; a malformed action is already rewritten as ALL
  typedef struct packed {
    pt_sd_kind_e           kind;
    logic                  scope_vs;
    logic                  use_asid;
    logic                  every;
    logic [9:0]            pages;
    logic [ASID_W-1:0]     asid;
    logic [VMID_W-1:0]     vmid;
    logic [FULL_VPN_W-1:0] vpn;
  } pt_action_t;

  localparam int unsigned SLOT_W   = $clog2(SLOTS);
  localparam int unsigned ACT_IX_W = $clog2(MAX_ACTIONS);
  localparam int unsigned PTAG_W   = $clog2(AGENT_FIFO);

  // Dispatch bus from pt_sd_dist to the agents and the walker's purge port
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [DSEQ_W-1:0] dseq;
    pt_action_t        action;
    logic              first;
    logic              last;
  } pt_sd_disp_t;

  // Agent to the ITLB, DTLB and L2 slice
  typedef struct packed {
    logic [PTAG_W-1:0] tag;
    pt_action_t        action;
  } pt_purge_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [DSEQ_W-1:0] dseq;
    logic              skipped;
  } pt_sd_ack_t;

  typedef enum logic [1:0] {
    ST_NONE     = 2'd0,
    ST_DONE     = 2'd1,
    ST_SKIPPED  = 2'd2,
    ST_TIMEOUT  = 2'd3
  } pt_sd_status_e;

  // Request handed from pt_sd_init to pt_sd_dist once its payload is decoded
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [SEQ_W-1:0]    seq;
    logic [3:0]          origin;
    logic [ACT_IX_W:0]   count;
    logic [TARGETS-1:0]  targets;
    logic [PA_W-1:0]     base;
    logic                substituted;
    logic                payload_err;
  } pt_sd_req_t;

  // Payload burst read
  typedef struct packed {
    logic [PA_W-1:0]     addr;
    logic [ACT_IX_W-1:0] beats_m1;
    logic [SLOT_W-1:0]   tag;
  } pt_pl_req_t;

  typedef struct packed {
    logic [SLOT_W-1:0]     tag;
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  err;
  } pt_pl_rsp_t;

  // Status vector and completion record writes
  localparam int unsigned SD_WR_TAG_W = SLOT_W + 1;

  typedef struct packed {
    logic [PA_W-1:0]         addr;
    logic                    beats_m1;
    logic [2*AXI_DATA_W-1:0] data;
    logic [SD_WR_TAG_W-1:0]  tag;
  } pt_sd_wr_t;

  typedef struct packed {
    logic [SD_WR_TAG_W-1:0] tag;
    logic                   err;
  } pt_sd_wr_rsp_t;

  // Offsets from the payload base
  localparam int unsigned SD_STATUS_OFS = 128;
  localparam int unsigned SD_COMPL_OFS  = 160;

  // ===========================================================================
  // Inter-cluster messages
  // ===========================================================================

  typedef enum logic {
    XC_VC_REQ = 1'b0,
    XC_VC_ACK = 1'b1
  } pt_xc_vc_e;

  typedef enum logic [3:0] {
    XC_MSG_REQ       = 4'd1,
    XC_MSG_ACK       = 4'd2,
    XC_MSG_HELLO     = 4'd3,
    XC_MSG_HELLO_ACK = 4'd4
  } pt_xc_msg_e;

  // Fields every head flit starts with
  typedef struct packed {
    logic [53:0] body;
    logic [2:0]  dst;
    logic [2:0]  src;
    pt_xc_msg_e  msg;
  } pt_xc_head_t;

  // HELLO and HELLO_ACK, one flit each, with the link generation
  localparam int unsigned XC_GEN_W = 4;

  typedef struct packed {
    logic [48:0]         rsvd;
    logic [XC_GEN_W-1:0] gen;
    logic                pad;
    logic [2:0]          dst;
    logic [2:0]          src;
    pt_xc_msg_e          msg;
  } pt_xc_hello_t;

  // REQ head flit, followed by two flits per action in payload format
  typedef struct packed {
    logic [12:0]             rsvd;
    logic [HARTS_PER_CL-1:0] harts;
    logic [3:0]              origin;
    logic [3:0]              count;
    logic [SEQ_W-1:0]        seq;
    logic                    tracker;
    logic [2:0]              dst;
    logic [2:0]              src;
    pt_xc_msg_e              msg;
  } pt_xc_req_head_t;

  // ACK, one flit; two status bits per hart of the sending cluster
  typedef struct packed {
    logic [4:0]                rsvd;
    logic [2*HARTS_PER_CL-1:0] status;
    logic [SEQ_W-1:0]          seq;
    logic                      tracker;
    logic [2:0]                dst;
    logic [2:0]                src;
    pt_xc_msg_e                msg;
  } pt_xc_ack_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  typedef struct packed {
    logic              valid;
    logic [VMID_W-1:0] vmid;
    logic [31:0]       vs_mask;
    logic [31:0]       g_mask;
    logic [15:0]       nest_mask;
  } pt_part_t;

  typedef struct packed {
    pt_part_t [PARTITIONS-1:0] part;
    logic [31:0]               vs_default;
    logic [31:0]               g_default;
    logic [15:0]               nest_default;
  } pt_part_cfg_t;

  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_L1_PARITY   = 4'd1,
    ERR_L1_MULTIHIT = 4'd2,
    ERR_L2_PARITY   = 4'd3,
    ERR_SD_TIMEOUT  = 4'd4,
    ERR_SD_MALFORM  = 4'd5,
    ERR_SD_PAYLOAD  = 4'd6,
    ERR_SD_WRITE    = 4'd7,
    ERR_XC_LATE_ACK = 4'd8,
    ERR_L2_MULTIHIT = 4'd9
  } pt_err_kind_e;

  typedef struct packed {
    pt_err_kind_e kind;
    logic [3:0]   hart;
    logic [55:0]  info;
  } pt_err_t;

  // Event counter selects
  typedef enum logic [4:0] {
    EV_NONE         = 5'd0,
    EV_ITLB_LOOKUP  = 5'd1,
    EV_ITLB_MISS    = 5'd2,
    EV_DTLB_LOOKUP  = 5'd3,
    EV_DTLB_MISS    = 5'd4,
    EV_L2_LOOKUP    = 5'd5,
    EV_L2_MISS      = 5'd6,
    EV_MERGED_MISS  = 5'd7,
    EV_WALK         = 5'd8,
    EV_WALK_CYCLES  = 5'd9,
    EV_WALK_RESTART = 5'd10,
    EV_STALE_FILL   = 5'd11,
    EV_SD_REQUEST   = 5'd12,
    EV_SD_ACTION    = 5'd13,
    EV_HOLD_CYCLES  = 5'd14,
    EV_PURGED       = 5'd15,
    EV_OVERPURGED   = 5'd16,
    EV_ARRAY_ERROR  = 5'd17,
    EV_SD_TIMEOUT   = 5'd18,
    EV_ACK_DROPPED  = 5'd19,
    EV_CYCLES       = 5'd20,
    EV_WALK_STALE   = 5'd21
  } pt_event_e;

  localparam int unsigned COUNTERS    = 8;
  localparam int unsigned COUNTER_W   = 48;
  localparam int unsigned PURGE_CNT_W = 12;

  // Events of one hart in one cycle, registered at their source
  typedef struct packed {
    logic                   itlb_lookup;
    logic                   itlb_miss;
    logic                   dtlb_lookup;
    logic                   dtlb_miss;
    logic [1:0]             l2_lookup;
    logic                   l2_miss;
    logic                   merged_miss;
    logic                   walk;
    logic                   walk_done;
    logic                   walk_stale;
    logic                   stale_fill;
    logic                   sd_action;
    logic                   hold;
    logic [1:0]             array_error;
    logic [PURGE_CNT_W-1:0] purged;
    logic [PURGE_CNT_W-1:0] overpurged;
  } pt_hart_event_t;

  // Entries removed by one purge step, and how many of them are overpurges
  typedef struct packed {
    logic [PURGE_CNT_W-1:0] purged;
    logic [PURGE_CNT_W-1:0] overpurged;
  } pt_purge_count_t;

  localparam int unsigned ERR_SRCS    = 4;
  localparam int unsigned ERR_SRC_INIT = 0;
  localparam int unsigned ERR_SRC_DIST = 1;
  localparam int unsigned ERR_SRC_TLB  = 2;
  localparam int unsigned ERR_SRC_XC   = 3;

  // Command page request from pt_regs to pt_sd_init
  typedef struct packed {
    logic       write;
    logic [3:0] hart;
    logic [3:0] word;
    logic [31:0] wdata;
    logic [3:0] strb;
  } pt_cmd_req_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic pt_mode_e pt_satp_mode(input logic [3:0] field, input logic guest_stage);
    unique case (field)
      SATP_SV39: return MODE_SV39;
      SATP_SV48: return MODE_SV48;
      SATP_SV57: return (guest_stage && !HYP) ? MODE_BARE : MODE_SV57;
      default:   return MODE_BARE;
    endcase
  endfunction

  // Build the walk context of one request from the hart's CSR view
  function automatic pt_wctx_t pt_make_wctx(input pt_hart_ctx_t csr, input logic virt);
    pt_wctx_t ctx;
    ctx        = '0;
    ctx.virt   = HYP && virt;
    ctx.g_mxr  = csr.mxr;
    ctx.g_adue = csr.adue;
    if (ctx.virt) begin
      ctx.s_mode = pt_satp_mode(csr.vsatp[63:60], 1'b0);
      ctx.asid   = csr.vsatp[59:44];
      ctx.s_root = csr.vsatp[43:0];
      ctx.g_mode = pt_satp_mode(csr.hgatp[63:60], 1'b1);
      ctx.vmid   = VMID_W'(csr.hgatp[57:44]);
      ctx.g_root = {csr.hgatp[43:2], 2'b00};
      ctx.sum    = csr.vsum;
      ctx.mxr    = csr.vmxr | csr.mxr;
      ctx.adue   = csr.hadue;
    end else begin
      ctx.s_mode = pt_satp_mode(csr.satp[63:60], 1'b0);
      ctx.asid   = csr.satp[59:44];
      ctx.s_root = csr.satp[43:0];
      ctx.sum    = csr.sum;
      ctx.mxr    = csr.mxr;
      ctx.adue   = csr.adue;
    end
    return ctx;
  endfunction

  // A request may still fill: its sampled mode, ASID or VMID and root of each
  // register that its translation uses equal the hart's live ones. The access
  // flags (SUM, MXR, ADUE) are checked on every hit, so they take no part.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pt_ctx_live(input pt_wctx_t ctx, input pt_hart_ctx_t csr);
    pt_wctx_t live;
    logic     same;
    live = pt_make_wctx(csr, ctx.virt);
    same = ctx.s_mode == live.s_mode && ctx.asid == live.asid && ctx.s_root == live.s_root;
    if (ctx.virt) begin
      same &= ctx.g_mode == live.g_mode && ctx.vmid == live.vmid && ctx.g_root == live.g_root;
    end
    return same;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The address bits above the translated width must extend its top bit, or
  // be clear for a guest physical address under vsatp Bare, or the walker
  // faults. A TLB lookup that fails this check never hits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pt_vpn_in_range(input logic [FULL_VPN_W-1:0] vpn, input pt_wctx_t ctx);
    if (ctx.s_mode != MODE_BARE) begin
      unique case (ctx.s_mode)
        MODE_SV39: return &vpn[FULL_VPN_W-1:26] || ~|vpn[FULL_VPN_W-1:26];
        MODE_SV48: return &vpn[FULL_VPN_W-1:35] || ~|vpn[FULL_VPN_W-1:35];
        default:   return &vpn[FULL_VPN_W-1:44] || ~|vpn[FULL_VPN_W-1:44];
      endcase
    end else if (ctx.virt && ctx.g_mode == MODE_SV39) begin
      return ~|vpn[FULL_VPN_W-1:29];
    end else if (ctx.virt && ctx.g_mode == MODE_SV48) begin
      return ~|vpn[FULL_VPN_W-1:38];
    end else if (ctx.virt && ctx.g_mode == MODE_SV57) begin
      return ~|vpn[FULL_VPN_W-1:47];
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // L1 tags compare in 9-bit chunks, one per page level. The HYP tag ends in
  // a 2-bit chunk, which reads as if padded with zeros.
  localparam int unsigned VPN_CHUNKS = (VPN_W + 8) / 9;

  function automatic logic [8:0] pt_vpn_chunk(input logic [VPN_W-1:0] vpn,
                                              input int unsigned chunk);
    logic [9*VPN_CHUNKS-1:0] padded;
    padded = (9 * VPN_CHUNKS)'(vpn);
    return padded[9*chunk+:9];
  endfunction

  // Dispatch sequence order, wrap safe: a is at or before b
  function automatic logic pt_dseq_le(input logic [DSEQ_W-1:0] a, input logic [DSEQ_W-1:0] b);
    logic [DSEQ_W-1:0] diff;
    diff = b - a;
    return !diff[DSEQ_W-1];
  endfunction

  // Number of 4 KiB pages in a page of the given size, as a shift
  function automatic int unsigned pt_size_shift(input pt_pgsize_e size);
    unique case (size)
      PG_4K:   return 0;
      PG_2M:   return 9;
      PG_1G:   return 18;
      PG_512G: return 27;
      default: return 36;
    endcase
  endfunction

  // Guest 2 MiB frame hash kept beside every V=1 entry
  function automatic logic [GHASH_W-1:0] pt_ghash(input logic [FULL_VPN_W-1:0] gppn);
    logic [GHASH_W-1:0] hash;
    hash = '0;
    for (int unsigned i = 9; i + GHASH_W <= FULL_VPN_W; i += GHASH_W) begin
      hash ^= gppn[i+:GHASH_W];
    end
    return hash;
  endfunction

  // Payload action decode; the second result marks a rewritten action.
  // Reserved payload bits are ignored, so they are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pt_action_t pt_decode_action(input pt_sd_raw_action_t raw,
                                                  output logic substituted);
    pt_action_t act;
    logic       bad;
    act          = '0;
    act.kind     = pt_sd_kind_e'(raw.kind);
    act.scope_vs = raw.scope_vs;
    act.use_asid = raw.use_asid;
    act.every    = raw.every;
    act.pages    = raw.pages;
    act.asid     = raw.asid;
    act.vmid     = VMID_W'(raw.vmid);
    act.vpn      = raw.addr[XLEN-1:12];

    bad = raw.kind > 3'd4;
    if (raw.kind == 3'd0 || raw.kind == 3'd2) begin
      bad |= raw.pages == '0 || raw.pages > 10'(MAX_PAGES);
    end
    if (!HYP) begin
      bad |= raw.kind == 3'd2 || raw.kind == 3'd3 || raw.scope_vs;
    end

    substituted = bad;
    if (bad) begin
      act       = '0;
      act.kind  = SD_ALL;
      act.every = 1'b1;
    end
    return act;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
