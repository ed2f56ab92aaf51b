// =============================================================================
// pt_axi.sv : AXI5 manager for walks and shootdown traffic
// =============================================================================

`include "pt_assert.svh"

module pt_axi
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Walker
  input  logic             walk_valid_i,
  output logic             walk_ready_o,
  input  pt_walk_mem_req_t walk_i,
  output logic             walk_rsp_valid_o,
  output pt_walk_mem_rsp_t walk_rsp_o,

  // Payload reads
  input  logic       pl_valid_i,
  output logic       pl_ready_o,
  input  pt_pl_req_t pl_i,
  output logic       pl_rsp_valid_o,
  input  logic       pl_rsp_ready_i,
  output pt_pl_rsp_t pl_rsp_o,

  // Status and completion writes
  input  logic          wr_valid_i,
  output logic          wr_ready_o,
  input  pt_sd_wr_t     wr_i,
  output logic          wr_rsp_valid_o,
  output pt_sd_wr_rsp_t wr_rsp_o,

  // AXI5 manager
  output logic                  axi_awvalid_o,
  input  logic                  axi_awready_i,
  output logic [  AXI_ID_W-1:0] axi_awid_o,
  output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
  output logic [           7:0] axi_awlen_o,
  output logic [           2:0] axi_awsize_o,
  output logic [           1:0] axi_awburst_o,
  output logic                  axi_awlock_o,
  output logic [           3:0] axi_awcache_o,
  output logic [           2:0] axi_awprot_o,
  output logic [           3:0] axi_awqos_o,
  output logic [           5:0] axi_awatop_o,
  output logic                  axi_wvalid_o,
  input  logic                  axi_wready_i,
  output logic [AXI_DATA_W-1:0] axi_wdata_o,
  output logic [AXI_STRB_W-1:0] axi_wstrb_o,
  output logic                  axi_wlast_o,
  input  logic                  axi_bvalid_i,
  output logic                  axi_bready_o,
  input  logic [  AXI_ID_W-1:0] axi_bid_i,
  input  logic [           1:0] axi_bresp_i,
  output logic                  axi_arvalid_o,
  input  logic                  axi_arready_i,
  output logic [  AXI_ID_W-1:0] axi_arid_o,
  output logic [AXI_ADDR_W-1:0] axi_araddr_o,
  output logic [           7:0] axi_arlen_o,
  output logic [           2:0] axi_arsize_o,
  output logic [           1:0] axi_arburst_o,
  output logic                  axi_arlock_o,
  output logic [           3:0] axi_arcache_o,
  output logic [           2:0] axi_arprot_o,
  output logic [           3:0] axi_arqos_o,
  input  logic                  axi_rvalid_i,
  output logic                  axi_rready_o,
  input  logic [  AXI_ID_W-1:0] axi_rid_i,
  input  logic [AXI_DATA_W-1:0] axi_rdata_i,
  input  logic [           1:0] axi_rresp_i,
  input  logic                  axi_rlast_i
);

  // ===========================================================================
  // Encodings
  // ===========================================================================
  // verilog_format: off
  localparam logic [5:0]  ATOP_NONE      = 6'b000000;
  localparam logic [5:0]  ATOP_COMPARE   = 6'b110001;
  localparam logic [3:0]  CACHE_WB_ALLOC = 4'b1111;
  localparam logic [3:0]  CACHE_NORMAL   = 4'b0011;
  localparam logic [2:0]  PROT_PRIV      = 3'b001;
  localparam logic [3:0]  QOS_WALK       = 4'h0;
  localparam logic [3:0]  QOS_SD         = 4'hF;
  localparam logic [1:0]  BURST_INCR     = 2'b01;
  localparam logic [1:0]  BURST_WRAP     = 2'b10;
  localparam logic [2:0]  SIZE_8B        = 3'd3;
  localparam logic [2:0]  SIZE_16B       = 3'd4;

  localparam int unsigned PL_ID_W        = SD_RD_CREDITS > 1 ? $clog2(SD_RD_CREDITS) : 1;
  localparam int unsigned PL_BUF_DEPTH   = SD_RD_CREDITS * MAX_ACTIONS;
  localparam int unsigned PL_CNT_W       = $clog2(PL_BUF_DEPTH + 1);
  localparam int unsigned W_DEPTH        = 2;
  localparam int unsigned W_CNT_W        = $clog2(W_DEPTH + 1);
  localparam int unsigned WR_CNT_W       = $clog2(SD_WR_BUDGET + 1);
  localparam int unsigned LANE_W         = AXI_DATA_W / 2;
  // verilog_format: on

  typedef logic [SD_WR_TAG_W-1:0] wr_tag_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [3:0]            qos;
  } ar_cmd_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [1:0]            burst;
    logic [3:0]            cache;
    logic [3:0]            qos;
    logic [5:0]            atop;
  } aw_cmd_t;

  typedef struct packed {
    logic [2*AXI_DATA_W-1:0] data;
    logic                    two_beats;
  } w_cmd_t;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic                     active_q;

  logic                     walk_take;
  logic                     walk_read;
  logic                     walk_skid_valid_q;
  pt_walk_mem_req_t         walk_skid_q;
  // Only AtomicCompare requests pass through the skid register
  // verilator lint_off UNUSEDSIGNAL
  pt_walk_mem_req_t         walk_cand;
  // verilator lint_on UNUSEDSIGNAL
  logic                     walk_cand_atomic;

  logic                     pl_take;
  logic                     pl_id_free;
  logic [PL_ID_W-1:0]       pl_free_index;
  logic                     pl_room;
  logic [PL_CNT_W-1:0]      pl_reserved_q;
  logic                     pl_skid_valid_q;
  ar_cmd_t                  pl_skid_q;
  ar_cmd_t                  pl_in_cmd;
  ar_cmd_t                  pl_cand;
  logic                     pl_cand_valid;

  logic                     sd_wr_take;
  logic                     wr_skid_valid_q;
  pt_sd_wr_t                wr_skid_q;
  pt_sd_wr_t                wr_cand;
  logic                     wr_cand_valid;
  logic                     wr_cand_go;

  logic                     ar_valid_q;
  ar_cmd_t                  ar_q;
  logic                     ar_from_pl;
  logic                     ar_walk_show;
  logic                     ar_walk_hold_q;
  ar_cmd_t                  walk_ar_cmd;
  ar_cmd_t                  ar_out;

  logic                     aw_valid_q;
  aw_cmd_t                  aw_q;
  logic                     aw_load;
  logic                     aw_from_sd;
  logic                     aw_from_walk;
  aw_cmd_t                  aw_next;
  w_cmd_t                   w_next;

  logic                     w_push_ready;
  w_cmd_t                   w_head;
  logic                     w_pop;
  logic                     w_beat_q;
  logic [W_CNT_W-1:0]       w_count;

  logic [SD_RD_CREDITS-1:0] pl_busy_q;
  logic [SD_RD_CREDITS-1:0] pl_err_q;
  logic [SLOT_W-1:0]        pl_tag_q           [SD_RD_CREDITS];

  logic [WALK_SLOTS-1:0]    slot_busy_q;
  logic [WALK_SLOTS-1:0]    slot_atomic_q;
  logic [WALK_SLOTS-1:0]    slot_lane_q;
  logic [WALK_SLOTS-1:0]    slot_got_r_q;
  logic [WALK_SLOTS-1:0]    slot_got_b_q;
  logic [WALK_SLOTS-1:0]    slot_err_q;
  logic [XLEN-1:0]          slot_data_q        [WALK_SLOTS];

  logic                     wr_tag_push_ready;
  wr_tag_t                  wr_tag_head;
  logic                     wr_tag_valid;
  logic [WR_CNT_W-1:0]      wr_tag_count;
  logic                     wr_rsp_valid_q;
  pt_sd_wr_rsp_t            wr_rsp_q;

  logic                     r_fire;
  logic                     r_walk;
  logic                     r_pl;
  logic [SLOT_ID_W-1:0]     r_slot;
  logic [PL_ID_W-1:0]       r_pl_index;
  logic [XLEN-1:0]          r_lane_data;
  logic                     b_fire;
  logic                     b_walk;
  logic                     b_sd;
  logic [SLOT_ID_W-1:0]     b_slot;

  logic [WALK_SLOTS-1:0]    r_hit;
  logic [WALK_SLOTS-1:0]    b_hit;
  logic [WALK_SLOTS-1:0]    slot_done;
  logic [WALK_SLOTS-1:0]    rsp_grant;
  logic [SLOT_ID_W-1:0]     rsp_index;
  logic                     rsp_any;

  pt_pl_rsp_t               pl_beat;
  logic                     pl_buf_push_ready;
  logic [PL_CNT_W-1:0]      pl_buf_count;

  // ===========================================================================
  // Reset release
  // ===========================================================================
  // Every ready of the block is gated with this flop, so nothing is taken
  // while reset is asserted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Request intake
  // ===========================================================================
  // Payload reads, shootdown writes and AtomicCompare requests each have one
  // skid register, so their ready comes from flops only. A request goes
  // straight to the channel register when that register is free and no
  // higher-priority request waits. A PTE read bypasses both registers and is
  // shown on AR in the cycle the walker presents it, so its ready follows
  // ARREADY.
  always_comb begin
    pl_free_index = '0;
    for (int i = SD_RD_CREDITS - 1; i >= 0; i--) begin
      if (!pl_busy_q[i]) begin
        pl_free_index = PL_ID_W'(i);
      end
    end
  end

  assign pl_id_free   = !(&pl_busy_q);
  assign pl_room      = pl_reserved_q <= PL_CNT_W'(PL_BUF_DEPTH - MAX_ACTIONS);
  assign pl_ready_o   = active_q && !pl_skid_valid_q && pl_id_free && pl_room;
  assign pl_take      = pl_valid_i && pl_ready_o;

  assign wr_ready_o   = active_q && !wr_skid_valid_q;
  assign sd_wr_take   = wr_valid_i && wr_ready_o;

  assign walk_read    = walk_valid_i && !walk_i.atomic;
  assign walk_ready_o = walk_i.atomic ? active_q && !walk_skid_valid_q
                                      : ar_walk_show && axi_arready_i;
  assign walk_take    = walk_valid_i && walk_ready_o;

  always_comb begin
    pl_in_cmd      = '0;
    pl_in_cmd.id   = AXI_ID_W'(SD_RD_ID0) + AXI_ID_W'(pl_free_index);
    pl_in_cmd.addr = pl_i.addr;
    pl_in_cmd.len  = 8'(pl_i.beats_m1);
    pl_in_cmd.size = SIZE_16B;
    pl_in_cmd.qos  = QOS_SD;
  end

  assign pl_cand          = pl_skid_valid_q ? pl_skid_q : pl_in_cmd;
  assign pl_cand_valid    = pl_skid_valid_q || pl_take;
  assign wr_cand          = wr_skid_valid_q ? wr_skid_q : wr_i;
  assign wr_cand_valid    = wr_skid_valid_q || sd_wr_take;
  assign walk_cand        = walk_skid_valid_q ? walk_skid_q : walk_i;
  assign walk_cand_atomic = walk_skid_valid_q || (walk_take && walk_i.atomic);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pl_skid_valid_q   <= 1'b0;
      wr_skid_valid_q   <= 1'b0;
      walk_skid_valid_q <= 1'b0;
    end else begin
      pl_skid_valid_q <= pl_cand_valid && !ar_from_pl;
      wr_skid_valid_q <= wr_cand_valid && !aw_from_sd;
      walk_skid_valid_q <= walk_cand_atomic && !aw_from_walk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pl_take) begin
      pl_skid_q <= pl_in_cmd;
    end
    if (sd_wr_take) begin
      wr_skid_q <= wr_i;
    end
    if (walk_take && walk_i.atomic) begin
      walk_skid_q <= walk_i;
    end
  end

  // ===========================================================================
  // AR channel
  // ===========================================================================
  // Payload reads win, so a flood of PTE reads delays one by at most the PTE
  // read already shown. A payload read goes through the channel register and
  // a PTE read is shown only while that register is empty. A PTE read shown
  // without ARREADY keeps the channel until it is taken.
  always_comb begin
    walk_ar_cmd      = '0;
    walk_ar_cmd.id   = AXI_ID_W'(walk_i.slot);
    walk_ar_cmd.addr = walk_i.addr;
    walk_ar_cmd.size = SIZE_8B;
    walk_ar_cmd.qos  = QOS_WALK;
  end

  assign ar_walk_show = active_q && !ar_valid_q && walk_read && (ar_walk_hold_q || !pl_cand_valid);
  assign ar_from_pl   = pl_cand_valid && !ar_walk_hold_q && (!ar_valid_q || axi_arready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q     <= 1'b0;
      ar_q           <= '0;
      ar_walk_hold_q <= 1'b0;
    end else begin
      ar_walk_hold_q <= ar_walk_show && !axi_arready_i;
      if (axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
      if (ar_from_pl) begin
        ar_valid_q <= 1'b1;
        ar_q       <= pl_cand;
      end
    end
  end

  assign ar_out        = ar_valid_q ? ar_q : walk_ar_cmd;
  assign axi_arvalid_o = ar_valid_q || ar_walk_show;
  assign axi_arid_o    = ar_out.id;
  assign axi_araddr_o  = ar_out.addr;
  assign axi_arlen_o   = ar_out.len;
  assign axi_arsize_o  = ar_out.size;
  assign axi_arburst_o = BURST_INCR;
  assign axi_arlock_o  = 1'b0;
  assign axi_arcache_o = CACHE_WB_ALLOC;
  assign axi_arprot_o  = PROT_PRIV;
  assign axi_arqos_o   = ar_out.qos;

  // ===========================================================================
  // AW channel
  // ===========================================================================
  // AtomicCompare sends 16 bytes: the compare value in the PTE's own lane and
  // the swap value in the other lane of the aligned window. A PTE in the upper
  // lane is only half aligned to the outbound size, and the protocol then
  // requires a WRAP burst.
  always_comb begin
    aw_next = '0;
    w_next  = '0;
    if (wr_cand_go) begin
      aw_next.id       = AXI_ID_W'(SD_WR_ID);
      aw_next.addr     = wr_cand.addr;
      aw_next.len      = 8'(wr_cand.beats_m1);
      aw_next.burst    = BURST_INCR;
      aw_next.cache    = CACHE_NORMAL;
      aw_next.qos      = QOS_SD;
      aw_next.atop     = ATOP_NONE;
      w_next.data      = wr_cand.data;
      w_next.two_beats = wr_cand.beats_m1;
    end else begin
      aw_next.id    = AXI_ID_W'(walk_cand.slot);
      aw_next.addr  = walk_cand.addr;
      aw_next.burst = walk_cand.addr[3] ? BURST_WRAP : BURST_INCR;
      aw_next.cache = CACHE_WB_ALLOC;
      aw_next.qos   = QOS_WALK;
      aw_next.atop  = ATOP_COMPARE;
      if (walk_cand.addr[3]) begin
        w_next.data[AXI_DATA_W-1:0] = {walk_cand.compare, walk_cand.swap};
      end else begin
        w_next.data[AXI_DATA_W-1:0] = {walk_cand.swap, walk_cand.compare};
      end
    end
  end

  assign aw_load      = (!aw_valid_q || axi_awready_i) && w_push_ready;
  assign wr_cand_go   = wr_cand_valid && wr_tag_push_ready;
  assign aw_from_sd   = aw_load && wr_cand_go;
  assign aw_from_walk = aw_load && !wr_cand_go && walk_cand_atomic;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
    end else begin
      if (axi_awready_i) begin
        aw_valid_q <= 1'b0;
      end
      if (aw_from_sd || aw_from_walk) begin
        aw_valid_q <= 1'b1;
        aw_q       <= aw_next;
      end
    end
  end

  assign axi_awvalid_o = aw_valid_q;
  assign axi_awid_o    = aw_q.id;
  assign axi_awaddr_o  = aw_q.addr;
  assign axi_awlen_o   = aw_q.len;
  assign axi_awsize_o  = SIZE_16B;
  assign axi_awburst_o = aw_q.burst;
  assign axi_awlock_o  = 1'b0;
  assign axi_awcache_o = aw_q.cache;
  assign axi_awprot_o  = PROT_PRIV;
  assign axi_awqos_o   = aw_q.qos;
  assign axi_awatop_o  = aw_q.atop;

  // ===========================================================================
  // W channel
  // ===========================================================================
  // W data is queued when its AW is loaded, so beats always follow AW order
  pt_fifo #(
    .DEPTH(W_DEPTH),
    .T    (w_cmd_t)
  ) u_w_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(aw_from_sd || aw_from_walk),
    .push_ready_o(w_push_ready),
    .push_i      (w_next),
    .pop_valid_o (axi_wvalid_o),
    .pop_ready_i (w_pop),
    .pop_o       (w_head),
    .count_o     (w_count)
  );

  assign axi_wdata_o = w_beat_q ? w_head.data[2*AXI_DATA_W-1:AXI_DATA_W]
                                : w_head.data[AXI_DATA_W-1:0];
  assign axi_wstrb_o = '1;
  assign axi_wlast_o = w_beat_q == w_head.two_beats;
  assign w_pop = axi_wvalid_o && axi_wready_i && axi_wlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= 1'b0;
    end else if (axi_wvalid_o && axi_wready_i) begin
      w_beat_q <= !axi_wlast_o;
    end
  end

  // ===========================================================================
  // Shootdown write responses
  // ===========================================================================
  // B responses on the shootdown ID return in issue order. A tag is pushed
  // when its AW is loaded, so the FIFO depth is the write budget.
  pt_fifo #(
    .DEPTH(SD_WR_BUDGET),
    .T    (wr_tag_t)
  ) u_wr_tag_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(aw_from_sd),
    .push_ready_o(wr_tag_push_ready),
    .push_i      (wr_cand.tag),
    .pop_valid_o (wr_tag_valid),
    .pop_ready_i (b_sd),
    .pop_o       (wr_tag_head),
    .count_o     (wr_tag_count)
  );

  assign axi_bready_o = active_q;
  assign b_fire       = axi_bvalid_i && axi_bready_o;
  assign b_sd         = b_fire && axi_bid_i == AXI_ID_W'(SD_WR_ID);
  assign b_walk       = b_fire && axi_bid_i < AXI_ID_W'(WALK_SLOTS);
  assign b_slot       = SLOT_ID_W'(axi_bid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_rsp_valid_q <= 1'b0;
      wr_rsp_q       <= '0;
    end else begin
      wr_rsp_valid_q <= b_sd;
      if (b_sd) begin
        wr_rsp_q.tag <= wr_tag_head;
        wr_rsp_q.err <= axi_bresp_i[1];
      end
    end
  end

  assign wr_rsp_valid_o = wr_rsp_valid_q;
  assign wr_rsp_o = wr_rsp_q;

  // ===========================================================================
  // R channel
  // ===========================================================================
  // RREADY stays high. Every payload beat has room reserved in the buffer,
  // and each walker beat lands in its slot.
  assign axi_rready_o = active_q;
  assign r_fire = axi_rvalid_i && axi_rready_o;
  assign r_walk = r_fire && axi_rid_i < AXI_ID_W'(WALK_SLOTS);
  assign r_slot = SLOT_ID_W'(axi_rid_i);
  assign r_pl_index = PL_ID_W'(axi_rid_i - AXI_ID_W'(SD_RD_ID0));

  assign r_pl = r_fire && axi_rid_i >= AXI_ID_W'(SD_RD_ID0)
                && axi_rid_i < AXI_ID_W'(SD_RD_ID0 + SD_RD_CREDITS);

  assign r_lane_data = slot_lane_q[r_slot] ? axi_rdata_i[AXI_DATA_W-1:LANE_W]
                                           : axi_rdata_i[LANE_W-1:0];

  // ===========================================================================
  // Walker slots
  // ===========================================================================
  // A slot answers once its R beat, and for AtomicCompare also its B, has
  // arrived. A beat arriving this cycle bypasses the slot storage.
  always_comb begin
    for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
      r_hit[s] = r_walk && r_slot == SLOT_ID_W'(s);
      b_hit[s] = b_walk && b_slot == SLOT_ID_W'(s);
      slot_done[s] = slot_busy_q[s] && (slot_got_r_q[s] || r_hit[s])
                     && (slot_got_b_q[s] || b_hit[s] || !slot_atomic_q[s]);
    end
  end

  pt_rr_arb #(
    .N(WALK_SLOTS)
  ) u_rsp_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (slot_done),
    .advance_i    (1'b1),
    .grant_o      (rsp_grant),
    .grant_index_o(rsp_index)
  );

  assign rsp_any = slot_done != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q   <= '0;
      slot_atomic_q <= '0;
      slot_lane_q   <= '0;
      slot_got_r_q  <= '0;
      slot_got_b_q  <= '0;
      slot_err_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
        if (walk_take && walk_i.slot == SLOT_ID_W'(s)) begin
          slot_busy_q[s]   <= 1'b1;
          slot_atomic_q[s] <= walk_i.atomic;
          slot_lane_q[s]   <= walk_i.addr[3];
        end else if (rsp_grant[s]) begin
          slot_busy_q[s]  <= 1'b0;
          slot_got_r_q[s] <= 1'b0;
          slot_got_b_q[s] <= 1'b0;
          slot_err_q[s]   <= 1'b0;
        end else begin
          if (r_hit[s]) begin
            slot_got_r_q[s] <= 1'b1;
          end
          if (b_hit[s]) begin
            slot_got_b_q[s] <= 1'b1;
          end
          if ((r_hit[s] && axi_rresp_i[1]) || (b_hit[s] && axi_bresp_i[1])) begin
            slot_err_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
      if (r_hit[s]) begin
        slot_data_q[s] <= r_lane_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walker answer
  // ---------------------------------------------------------------------------
  // The answer is not registered here: the walker registers it on entry to
  // its check stage, so an R beat reaches the check in the next cycle.
  assign walk_rsp_valid_o = rsp_any;
  assign walk_rsp_o.slot  = rsp_index;
  assign walk_rsp_o.data  = r_hit[rsp_index] ? r_lane_data : slot_data_q[rsp_index];
  assign walk_rsp_o.err   = slot_err_q[rsp_index]
                            || (r_hit[rsp_index] && axi_rresp_i[1])
                            || (b_hit[rsp_index] && axi_bresp_i[1]);

  // ===========================================================================
  // Payload read credits
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pl_busy_q <= '0;
      pl_err_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < SD_RD_CREDITS; i++) begin
        if (pl_take && pl_free_index == PL_ID_W'(i)) begin
          pl_busy_q[i] <= 1'b1;
          pl_err_q[i]  <= 1'b0;
        end else if (r_pl && r_pl_index == PL_ID_W'(i)) begin
          pl_busy_q[i] <= !axi_rlast_i;
          pl_err_q[i]  <= pl_err_q[i] || axi_rresp_i[1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < SD_RD_CREDITS; i++) begin
      if (pl_take && pl_free_index == PL_ID_W'(i)) begin
        pl_tag_q[i] <= pl_i.tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Payload beat buffer
  // ---------------------------------------------------------------------------
  // A payload read reserves buffer room for its whole burst when it is taken
  // and returns it beat by beat as the consumer drains the buffer. RREADY can
  // then stay high whatever the consumer does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pl_reserved_q <= '0;
    end else begin
      pl_reserved_q <= pl_reserved_q + (pl_take ? PL_CNT_W'(pl_i.beats_m1) + 1'b1 : '0)
                       - PL_CNT_W'(pl_rsp_valid_o && pl_rsp_ready_i);
    end
  end

  // The error flag is sticky over the burst, so the last beat carries it
  assign pl_beat.tag  = pl_tag_q[r_pl_index];
  assign pl_beat.data = axi_rdata_i;
  assign pl_beat.last = axi_rlast_i;
  assign pl_beat.err  = pl_err_q[r_pl_index] || axi_rresp_i[1];

  pt_fifo #(
    .DEPTH(PL_BUF_DEPTH),
    .T    (pt_pl_rsp_t)
  ) u_pl_buf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(r_pl),
    .push_ready_o(pl_buf_push_ready),
    .push_i      (pl_beat),
    .pop_valid_o (pl_rsp_valid_o),
    .pop_ready_i (pl_rsp_ready_i),
    .pop_o       (pl_rsp_o),
    .count_o     (pl_buf_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(axi_valid_known, {axi_awvalid_o, axi_wvalid_o, axi_arvalid_o})
  `PT_ASSERT_KNOWN(axi_ready_known, {axi_bready_o, axi_rready_o})
  `PT_ASSERT_KNOWN(axi_rsp_valid_known, {walk_rsp_valid_o, pl_rsp_valid_o, wr_rsp_valid_o})

  // Handshake stability on every channel
  `PT_ASSERT_STABLE(axi_aw_stable, axi_awvalid_o, axi_awready_i, {
                    axi_awid_o, axi_awaddr_o, axi_awlen_o, axi_awsize_o, axi_awburst_o,
                    axi_awlock_o, axi_awcache_o, axi_awprot_o, axi_awqos_o, axi_awatop_o})
  `PT_ASSERT_STABLE(axi_w_stable, axi_wvalid_o, axi_wready_i, {
                    axi_wdata_o, axi_wstrb_o, axi_wlast_o})
  `PT_ASSERT_STABLE(axi_ar_stable, axi_arvalid_o, axi_arready_i, {
                    axi_arid_o, axi_araddr_o, axi_arlen_o, axi_arsize_o, axi_arburst_o,
                    axi_arlock_o, axi_arcache_o, axi_arprot_o, axi_arqos_o})
  `PT_ASSERT_STABLE(axi_r_stable, axi_rvalid_i, axi_rready_o, {axi_rid_i, axi_rdata_i, axi_rresp_i,
                                                               axi_rlast_i})
  `PT_ASSERT_STABLE(axi_b_stable, axi_bvalid_i, axi_bready_o, {axi_bid_i, axi_bresp_i})
  `PT_ASSERT_STABLE(axi_walk_stable, walk_valid_i, walk_ready_o, walk_i)
  `PT_ASSERT_STABLE(axi_pl_stable, pl_valid_i, pl_ready_o, pl_i)
  `PT_ASSERT_STABLE(axi_wr_stable, wr_valid_i, wr_ready_o, wr_i)
  `PT_ASSERT_STABLE(axi_pl_rsp_stable, pl_rsp_valid_o, pl_rsp_ready_i, pl_rsp_o)

  // Requests as the walker and the shootdown units issue them
  `PT_ASSERT(axi_walk_one_per_slot, walk_take |-> !slot_busy_q[walk_i.slot])
  `PT_ASSERT(axi_walk_aligned, walk_take |-> walk_i.addr[2:0] == '0)
  `PT_ASSERT(axi_pl_aligned, pl_take |-> pl_i.addr[3:0] == '0)
  `PT_ASSERT(axi_wr_aligned, sd_wr_take |-> wr_i.addr[3:0] == '0)

  // Credits, budget and buffers
  `PT_ASSERT(axi_walk_credits, $countones(slot_busy_q) <= WALK_CREDITS)
  `PT_ASSERT(axi_pl_credits, $countones(pl_busy_q) <= SD_RD_CREDITS)
  `PT_ASSERT(axi_wr_budget, wr_tag_count <= WR_CNT_W'(SD_WR_BUDGET))
  `PT_ASSERT(axi_w_bound, w_count <= W_CNT_W'(W_DEPTH))
  `PT_ASSERT(axi_pl_buf_room, r_pl |-> pl_buf_push_ready)
  `PT_ASSERT(axi_pl_buf_bound, pl_buf_count <= pl_reserved_q)
  `PT_ASSERT(axi_pl_reserved_bound, pl_reserved_q <= PL_CNT_W'(PL_BUF_DEPTH))
  `PT_ASSERT(
      axi_ar_pl_owned,
      axi_arvalid_o && axi_arid_o >= AXI_ID_W'(SD_RD_ID0) |-> pl_busy_q[PL_ID_W'(axi_arid_o-AXI_ID_W'(SD_RD_ID0))])

  // Every response belongs to an outstanding transaction
  `PT_ASSERT(axi_rid_known, r_fire |-> r_walk || r_pl)
  `PT_ASSERT(axi_r_walk_owner, r_walk |-> slot_busy_q[r_slot] && !slot_got_r_q[r_slot])
  `PT_ASSERT(axi_r_walk_single, r_walk |-> axi_rlast_i)
  `PT_ASSERT(axi_r_pl_owner, r_pl |-> pl_busy_q[r_pl_index])
  `PT_ASSERT(axi_bid_known, b_fire |-> b_walk || b_sd)
  `PT_ASSERT(axi_b_walk_owner,
             b_walk |-> slot_busy_q[b_slot] && slot_atomic_q[b_slot] && !slot_got_b_q[b_slot])
  `PT_ASSERT(axi_b_fifo_underflow, b_sd |-> wr_tag_valid)

endmodule
