// =============================================================================
// pt_l1tlb_purge.sv : two-stage shootdown action compare
// =============================================================================

`include "pt_assert.svh"

module pt_l1tlb_purge
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
    parameter int unsigned ENTRIES = 48
) (
    input logic clk_i,
    input logic rst_ni,

    // Agent port
    input  logic                       purge_valid_i,
    output logic                       purge_ready_o,
    input  pt_purge_t                  purge_i,
    output logic      [AGENT_FIFO-1:0] purge_done_o,

    // Array
    input  logic          [ENTRIES-1:0] valid_i,
    input  pt_tlb_entry_t [ENTRIES-1:0] entries_i,
    output logic          [ENTRIES-1:0] clear_o,
    output logic                        busy_o,

    // Entries removed, for the event counters
    output pt_purge_count_t count_o
);

  localparam int unsigned CHUNKS = VPN_CHUNKS;

  // ---------------------------------------------------------------------------
  // Stage A: accept and form the last page of the range
  // ---------------------------------------------------------------------------
  logic                       accept;
  logic      [           9:0] low_sum;
  logic                       crosses;
  logic                       a_valid_q;
  pt_purge_t                  a_purge_q;
  logic      [    VPN_W-10:0] a_next_frame_q;
  logic      [           8:0] a_last_low_q;
  logic                       a_crosses_q;
  logic      [   GHASH_W-1:0] a_first_hash_q;

  assign purge_ready_o = 1'b1;
  assign accept        = purge_valid_i && purge_ready_o;

  // Pages is 1 to 512 in a decoded ADDR or GPA action, so the range touches at
  // most two 2 MiB frames: the first page's and the last page's. The low nine
  // bits of the last page are summed apart and their carry is the crossing,
  // so its upper bits are the first frame's or the next one's and no wide add
  // is needed. The next frame is registered apart from the crossing, and
  // stage B reads it only for a range that crosses, so the low sum and the
  // increment stay two separate paths. The increment wraps at the tag width.
  // The hashes take the tag bits of the address alone, as the page compares
  // do. The last frame's hash is formed in stage B, which keeps it off the
  // increment.
  logic [ VPN_W-10:0] next_frame;
  logic [GHASH_W-1:0] first_hash;

  assign next_frame = purge_i.action.vpn[VPN_W-1:9] + 1'b1;
  assign low_sum    = {1'b0, purge_i.action.vpn[8:0]} + {1'b0, 9'(purge_i.action.pages - 1'b1)};
  assign crosses    = low_sum[9];
  assign first_hash = pt_ghash(FULL_VPN_W'(purge_i.action.vpn[VPN_W-1:0]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      a_purge_q      <= purge_i;
      a_next_frame_q <= next_frame;
      a_last_low_q   <= low_sum[8:0];
      a_crosses_q    <= crosses;
      a_first_hash_q <= first_hash;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: compare every entry and clear
  // ---------------------------------------------------------------------------
  // Pages was used in stage A
  /* verilator lint_off UNUSEDSIGNAL */
  pt_action_t               action;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [  VPN_W-1:0] first_vpn;
  logic       [  VPN_W-1:0] cross_vpn;
  logic       [GHASH_W-1:0] last_hash;
  logic       [ENTRIES-1:0] covered;

  assign action    = a_purge_q.action;
  assign first_vpn = action.vpn[VPN_W-1:0];
  assign cross_vpn = {a_next_frame_q, a_last_low_q};
  assign last_hash = pt_ghash(FULL_VPN_W'(cross_vpn));

  always_comb begin
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      // The translation fields take no part in coverage
      /* verilator lint_off UNUSEDSIGNAL */
      pt_tlb_entry_t              entry;
      /* verilator lint_on UNUSEDSIGNAL */
      logic          [CHUNKS-1:1] first_eq;
      logic          [CHUNKS-1:1] last_eq;
      logic                       first_frame;
      logic                       last_frame;
      logic                       in_range;
      logic                       vmid_eq;
      logic                       asid_eq;
      logic                       scope;

      entry = entries_i[index];

      // Chunk j compares VA bits 12 + 9j and up, a frame of size index j
      for (int unsigned chunk = 1; chunk < CHUNKS; chunk++) begin
        first_eq[chunk] = pt_vpn_chunk(entry.vpn, chunk) == pt_vpn_chunk(first_vpn, chunk) ||
            int'(entry.size) > int'(chunk);
        last_eq[chunk] = pt_vpn_chunk(entry.vpn, chunk) == pt_vpn_chunk(cross_vpn, chunk) ||
            int'(entry.size) > int'(chunk);
      end
      first_frame = &first_eq[CHUNKS-1:1];
      last_frame  = &last_eq[CHUNKS-1:1];

      // Range overlap at the entry's own size. The last frame counts only for
      // a range that crosses into it.
      if (entry.size == PG_4K) begin
        in_range = (first_frame && entry.vpn[8:0] >= first_vpn[8:0]
                    && (a_crosses_q || entry.vpn[8:0] <= a_last_low_q))
                || (a_crosses_q && last_frame && entry.vpn[8:0] <= a_last_low_q);
      end else begin
        in_range = first_frame || (a_crosses_q && last_frame);
      end

      vmid_eq = entry.vmid == action.vmid;
      asid_eq = entry.asid == action.asid;
      scope   = action.scope_vs ? entry.virt && vmid_eq : !entry.virt;

      unique case (action.kind)
        SD_ADDR: begin
          covered[index] = scope && (entry.frag || in_range)
                        && (!action.use_asid || (!entry.glb && asid_eq));
        end
        SD_ASID: begin
          covered[index] = scope && !entry.glb && asid_eq;
        end
        SD_GPA: begin
          covered[index] = entry.virt && (action.every || vmid_eq)
                        && (entry.gbig || entry.ghash == a_first_hash_q
                            || (a_crosses_q && entry.ghash == last_hash));
        end
        SD_VMID: begin
          covered[index] = entry.virt && vmid_eq;
        end
        default: begin
          covered[index] = action.every || scope;
        end
      endcase
    end
  end

  assign clear_o = a_valid_q ? covered & valid_i : '0;
  assign busy_o  = a_valid_q;

  // ---------------------------------------------------------------------------
  // Removal counts
  // ---------------------------------------------------------------------------
  // A fragment removed by ADDR and any entry removed by GPA count as overpurges.
  // The clear vectors are registered before they are counted, which keeps the
  // population count off the compare.
  logic            [ENTRIES-1:0] frag;
  logic            [ENTRIES-1:0] over;
  logic            [ENTRIES-1:0] cleared_q;
  logic            [ENTRIES-1:0] over_q;
  pt_purge_count_t               count_q;

  always_comb begin
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      frag[index] = entries_i[index].frag;
    end
    unique case (action.kind)
      SD_ADDR: over = clear_o & frag;
      SD_GPA:  over = clear_o;
      default: over = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= '0;
      over_q    <= '0;
      count_q   <= '0;
    end else begin
      cleared_q          <= clear_o;
      over_q             <= over;
      count_q.purged     <= PURGE_CNT_W'($countones(cleared_q));
      count_q.overpurged <= PURGE_CNT_W'($countones(over_q));
    end
  end

  assign count_o = count_q;

  // ---------------------------------------------------------------------------
  // Done pulse, once the clear has been written
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_done_o <= '0;
    end else begin
      purge_done_o <= '0;
      if (a_valid_q) begin
        purge_done_o[a_purge_q.tag] <= 1'b1;
      end
    end
  end

  `PT_ASSERT_STABLE(purge_handshake_stable, purge_valid_i, purge_ready_o, purge_i)
  `PT_ASSERT(purge_last_page, accept && (purge_i.action.kind inside {SD_ADDR, SD_GPA})
             |-> {crosses ? next_frame : purge_i.action.vpn[VPN_W-1:9], low_sum[8:0]}
                 == VPN_W'(purge_i.action.vpn + FULL_VPN_W'(purge_i.action.pages) - 1'b1))
  `PT_ASSERT(
      purge_range_pages,
      accept && (purge_i.action.kind inside {SD_ADDR, SD_GPA}) |-> purge_i.action.pages != '0 && purge_i.action.pages <= 10'(MAX_PAGES))

endmodule
