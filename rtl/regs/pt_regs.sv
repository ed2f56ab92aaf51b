// =============================================================================
// pt_regs.sv : APB4 register block
// =============================================================================

`include "pt_assert.svh"

module pt_regs
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter int unsigned NUM_HARTS = 16,
  parameter int unsigned NUM_ERR   = ERR_SRCS,
  parameter int unsigned LOST_W    = 7
) (
  input logic       clk_i,
  input logic       rst_ni,
  input logic [2:0] cluster_id_i,

  // APB4 slave
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [  APB_ADDR_W-1:0] paddr_i,
  input  logic [  APB_DATA_W-1:0] pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  input  logic [             2:0] pprot_i,
  output logic                    pready_o,
  output logic [  APB_DATA_W-1:0] prdata_o,
  output logic                    pslverr_o,

  // Command pages, served by pt_sd_init
  output logic               cmd_valid_o,
  output pt_cmd_req_t        cmd_o,
  input  logic               cmd_ready_i,
  input  logic        [31:0] cmd_rdata_i,
  input  logic               cmd_err_i,

  // Configuration
  output logic         [NUM_HARTS-1:0] online_o,
  output logic         [         31:0] sd_timeout_o,
  output pt_part_cfg_t                 part_o,

  // Error log sources
  input  logic    [NUM_ERR-1:0] err_valid_i,
  output logic    [NUM_ERR-1:0] err_ready_o,
  input  pt_err_t [NUM_ERR-1:0] err_i,
  input  logic    [ LOST_W-1:0] err_lost_i,
  output logic                  irq_o,

  // Events, registered at their source
  input pt_hart_event_t [NUM_HARTS-1:0] hart_event_i,
  input logic                           walk_restart_i,
  input logic                           sd_request_i,
  input logic                           sd_timeout_i,
  input logic                           ack_dropped_i
);

  // ===========================================================================
  // Map
  // ===========================================================================
  // verilog_format: off
  localparam logic [31:0] ID_VALUE       = 32'h5054_4C42;
  localparam logic [3:0]  VERSION_MAJOR  = 4'd1;
  localparam logic [3:0]  VERSION_MINOR  = 4'd1;
  localparam logic [31:0] TIMEOUT_RESET  = 32'h0001_0000;
  localparam int unsigned ERR_CNT_W      = $clog2(ERRLOG_DEPTH + 1);
  localparam int unsigned PART_IX_W      = $clog2(PARTITIONS);
  localparam int unsigned CNT_IX_W       = $clog2(COUNTERS);
  localparam int unsigned CNT_HI_W       = COUNTER_W - 32;

  // Global registers by word offset
  localparam logic [11:0] OFS_ID           = 12'h000;
  localparam logic [11:0] OFS_BUILD        = 12'h004;
  localparam logic [11:0] OFS_ONLINE       = 12'h008;
  localparam logic [11:0] OFS_SD_TIMEOUT   = 12'h00C;
  localparam logic [11:0] OFS_ERR_STATUS   = 12'h010;
  localparam logic [11:0] OFS_ERR_LO       = 12'h014;
  localparam logic [11:0] OFS_ERR_HI       = 12'h018;
  localparam logic [11:0] OFS_ERR_CLEAR    = 12'h01C;
  localparam logic [11:0] OFS_VS_DEFAULT   = 12'h080;
  localparam logic [11:0] OFS_G_DEFAULT    = 12'h084;
  localparam logic [11:0] OFS_NEST_DEFAULT = 12'h088;
  localparam logic [11:0] OFS_CNT_CTRL     = 12'h180;
  localparam logic [3:0]  PAGE_GLOBAL      = 4'h0;
  localparam logic [5:0]  PAGE_CMD         = 6'b0001_00;
  // verilog_format: on

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_ONLINE,
    REG_SD_TIMEOUT,
    REG_ERR_STATUS,
    REG_ERR_LO,
    REG_ERR_HI,
    REG_ERR_CLEAR,
    REG_PART_CTRL,
    REG_PART_VS,
    REG_PART_G,
    REG_PART_NEST,
    REG_VS_DEFAULT,
    REG_G_DEFAULT,
    REG_NEST_DEFAULT,
    REG_CNT_SEL,
    REG_CNT_LO,
    REG_CNT_HI,
    REG_CNT_CTRL
  } reg_e;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic                         setup;
  logic [11:0]                  word_offset;
  logic                         access_done;
  logic                         write_done;
  logic                         read_sample;
  reg_e                         decode_reg;
  logic [PART_IX_W-1:0]         decode_part;
  logic [CNT_IX_W-1:0]          decode_counter;
  logic                         decode_cmd;
  logic                         decode_read_only;
  logic [31:0]                  read_data;
  logic [31:0]                  write_mask;

  logic                         pready_q;
  logic                         pslverr_q;
  logic [31:0]                  prdata_q;
  reg_e                         sel_q;
  logic [PART_IX_W-1:0]         sel_part_q;
  logic [CNT_IX_W-1:0]          sel_counter_q;
  logic                         write_q;
  logic                         read_wait_q;
  logic                         cmd_valid_q;
  pt_cmd_req_t                  cmd_q;

  logic [NUM_HARTS-1:0]         online_q;
  logic [31:0]                  timeout_q;
  logic [PARTITIONS-1:0]        part_valid_q;
  logic [13:0]                  part_vmid_q      [PARTITIONS];
  logic [31:0]                  part_vs_q        [PARTITIONS];
  logic [31:0]                  part_g_q         [PARTITIONS];
  logic [15:0]                  part_nest_q      [PARTITIONS];
  logic [31:0]                  vs_default_q;
  logic [31:0]                  g_default_q;
  logic [15:0]                  nest_default_q;

  logic                         log_pop;
  logic                         log_lost_clear;
  logic                         log_valid;
  pt_err_t                      log_head;
  logic [ERR_CNT_W-1:0]         log_count;
  logic [7:0]                   log_lost;

  pt_event_e [COUNTERS-1:0]                cnt_event_q;
  logic      [COUNTERS-1:0][          3:0] cnt_hart_q;
  logic      [COUNTERS-1:0]                cnt_cluster_q;
  logic                                    cnt_freeze_q;
  logic                                    cnt_freeze_next;
  logic      [CNT_HI_W-1:0]                cnt_hi_q;
  logic                                    cnt_clear;
  logic      [COUNTERS-1:0][COUNTER_W-1:0] cnt_value;

  // ===========================================================================
  // Decode
  // ===========================================================================
  // Only the decode is taken from the address in the setup phase. A read
  // selects its data from the registered decode in the first access cycle,
  // so no path runs from PADDR to PRDATA within a cycle.
  assign setup       = psel_i && !penable_i;
  assign access_done = psel_i && penable_i && pready_o;
  assign write_done  = access_done && write_q;
  assign read_sample = read_wait_q;

  assign word_offset = {paddr_i[11:2], 2'b00};

  always_comb begin
    decode_reg     = REG_NONE;
    decode_part    = PART_IX_W'(paddr_i[5:4]);
    decode_counter = CNT_IX_W'(paddr_i[6:4]);
    decode_cmd     = paddr_i[15:10] == PAGE_CMD && 32'(paddr_i[9:6]) < NUM_HARTS;
    if (paddr_i[15:12] == PAGE_GLOBAL) begin
      unique casez (word_offset)
        OFS_ID:             decode_reg = REG_ID;
        OFS_BUILD:          decode_reg = REG_BUILD;
        OFS_ONLINE:         decode_reg = REG_ONLINE;
        OFS_SD_TIMEOUT:     decode_reg = REG_SD_TIMEOUT;
        OFS_ERR_STATUS:     decode_reg = REG_ERR_STATUS;
        OFS_ERR_LO:         decode_reg = REG_ERR_LO;
        OFS_ERR_HI:         decode_reg = REG_ERR_HI;
        OFS_ERR_CLEAR:      decode_reg = REG_ERR_CLEAR;
        12'b0000_01??_0000: decode_reg = REG_PART_CTRL;
        12'b0000_01??_0100: decode_reg = REG_PART_VS;
        12'b0000_01??_1000: decode_reg = REG_PART_G;
        12'b0000_01??_1100: decode_reg = REG_PART_NEST;
        OFS_VS_DEFAULT:     decode_reg = REG_VS_DEFAULT;
        OFS_G_DEFAULT:      decode_reg = REG_G_DEFAULT;
        OFS_NEST_DEFAULT:   decode_reg = REG_NEST_DEFAULT;
        12'b0001_0???_0000: decode_reg = REG_CNT_SEL;
        12'b0001_0???_0100: decode_reg = REG_CNT_LO;
        12'b0001_0???_1000: decode_reg = REG_CNT_HI;
        OFS_CNT_CTRL:       decode_reg = REG_CNT_CTRL;
        default:            decode_reg = REG_NONE;
      endcase
    end
  end

  assign decode_read_only = decode_reg inside {REG_ID, REG_BUILD, REG_ERR_STATUS, REG_ERR_LO,
                                               REG_ERR_HI, REG_CNT_LO, REG_CNT_HI};

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    read_data = '0;
    unique case (sel_q)
      REG_ID:           read_data = ID_VALUE;
      REG_BUILD:        read_data = {VERSION_MAJOR, VERSION_MINOR, 5'd0, cluster_id_i, 8'(NUM_HARTS), 5'd0, HYP, 1'b1, HYP};
      REG_ONLINE:       read_data = 32'(online_q);
      REG_SD_TIMEOUT:   read_data = timeout_q;
      REG_ERR_STATUS:   read_data = {15'd0, log_valid, log_lost, 3'd0, 5'(log_count)};
      REG_ERR_LO:       read_data = log_valid ? log_head[31:0] : '0;
      REG_ERR_HI:       read_data = log_valid ? log_head[63:32] : '0;
      REG_PART_CTRL:    read_data = {part_valid_q[sel_part_q], 17'd0, part_vmid_q[sel_part_q]};
      REG_PART_VS:      read_data = part_vs_q[sel_part_q];
      REG_PART_G:       read_data = part_g_q[sel_part_q];
      REG_PART_NEST:    read_data = 32'(part_nest_q[sel_part_q]);
      REG_VS_DEFAULT:   read_data = vs_default_q;
      REG_G_DEFAULT:    read_data = g_default_q;
      REG_NEST_DEFAULT: read_data = 32'(nest_default_q);
      REG_CNT_SEL: begin
        read_data = {19'd0, cnt_cluster_q[sel_counter_q], cnt_hart_q[sel_counter_q], 3'd0,
                     cnt_event_q[sel_counter_q]};
      end
      REG_CNT_LO:       read_data = cnt_value[sel_counter_q][31:0];
      REG_CNT_HI:       read_data = 32'(cnt_hi_q);
      REG_CNT_CTRL:     read_data = 32'(cnt_freeze_q);
      default:          read_data = '0;
    endcase
  end

  // ===========================================================================
  // APB response
  // ===========================================================================
  // A global write completes in its first access cycle and a global read in
  // its second. A command page access is forwarded in its first access cycle
  // and completes the cycle after the command port answers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q      <= 1'b0;
      pslverr_q     <= 1'b0;
      prdata_q      <= '0;
      sel_q         <= REG_NONE;
      sel_part_q    <= '0;
      sel_counter_q <= '0;
      write_q       <= 1'b0;
      read_wait_q   <= 1'b0;
      cmd_valid_q   <= 1'b0;
      cmd_q         <= '0;
    end else begin
      read_wait_q <= 1'b0;
      if (access_done) begin
        pready_q <= 1'b0;
      end

      if (setup) begin
        sel_q         <= decode_reg;
        sel_part_q    <= decode_part;
        sel_counter_q <= decode_counter;
        write_q       <= pwrite_i;
        if (decode_cmd) begin
          cmd_valid_q <= 1'b1;
          cmd_q.write <= pwrite_i;
          cmd_q.hart  <= paddr_i[9:6];
          cmd_q.word  <= paddr_i[5:2];
          cmd_q.wdata <= pwdata_i;
          cmd_q.strb  <= pwrite_i ? pstrb_i : '0;
        end else if (pwrite_i) begin
          pready_q  <= 1'b1;
          pslverr_q <= decode_reg == REG_NONE || decode_read_only;
          prdata_q  <= '0;
        end else begin
          read_wait_q <= 1'b1;
        end
      end

      if (read_sample) begin
        pready_q  <= 1'b1;
        pslverr_q <= sel_q == REG_NONE;
        prdata_q  <= read_data;
      end

      if (cmd_valid_q && cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
        pready_q    <= 1'b1;
        pslverr_q   <= cmd_err_i;
        prdata_q    <= cmd_q.write ? '0 : cmd_rdata_i;
      end
    end
  end

  assign pready_o    = pready_q;
  assign pslverr_o   = pslverr_q;
  assign prdata_o    = prdata_q;
  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o       = cmd_q;

  // ===========================================================================
  // Register writes
  // ===========================================================================
  always_comb begin
    for (int unsigned b = 0; b < APB_DATA_W / 8; b++) begin
      write_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      online_q       <= '1;
      timeout_q      <= TIMEOUT_RESET;
      part_valid_q   <= '0;
      vs_default_q   <= '1;
      g_default_q    <= '1;
      nest_default_q <= '1;
      for (int unsigned i = 0; i < PARTITIONS; i++) begin
        part_vmid_q[i] <= '0;
        part_vs_q[i]   <= '0;
        part_g_q[i]    <= '0;
        part_nest_q[i] <= '0;
      end
    end else if (write_done) begin
      unique case (sel_q)
        REG_ONLINE: begin
          online_q <= NUM_HARTS'(merge(32'(online_q), pwdata_i, write_mask));
        end
        REG_SD_TIMEOUT: timeout_q <= merge(timeout_q, pwdata_i, write_mask);
        REG_PART_CTRL: begin
          if (pstrb_i[3]) begin
            part_valid_q[sel_part_q] <= pwdata_i[31];
          end
          part_vmid_q[sel_part_q] <= 14'(merge(32'(part_vmid_q[sel_part_q]), pwdata_i, write_mask));
        end
        REG_PART_VS:    part_vs_q[sel_part_q] <= merge(part_vs_q[sel_part_q], pwdata_i, write_mask);
        REG_PART_G: begin
          if (HYP) begin
            part_g_q[sel_part_q] <= merge(part_g_q[sel_part_q], pwdata_i, write_mask);
          end
        end
        REG_PART_NEST: begin
          if (HYP) begin
            part_nest_q[sel_part_q] <=
                16'(merge(32'(part_nest_q[sel_part_q]), pwdata_i, write_mask));
          end
        end
        REG_VS_DEFAULT: vs_default_q <= merge(vs_default_q, pwdata_i, write_mask);
        REG_G_DEFAULT:  g_default_q <= merge(g_default_q, pwdata_i, write_mask);
        REG_NEST_DEFAULT: begin
          nest_default_q <= 16'(merge(32'(nest_default_q), pwdata_i, write_mask));
        end
        default:        ;
      endcase
    end
  end

  // ===========================================================================
  // Configuration outputs
  // ===========================================================================
  // A partition mask of zero falls back to the default mask, so a valid
  // partition never leaves its VMID without walk-cache entries.
  assign online_o     = online_q;
  assign sd_timeout_o = timeout_q;

  always_comb begin
    for (int unsigned i = 0; i < PARTITIONS; i++) begin
      part_o.part[i].valid     = part_valid_q[i];
      part_o.part[i].vmid      = VMID_W'(part_vmid_q[i]);
      part_o.part[i].vs_mask   = part_vs_q[i] != '0 ? part_vs_q[i] : vs_default_q;
      part_o.part[i].g_mask    = part_g_q[i] != '0 ? part_g_q[i] : g_default_q;
      part_o.part[i].nest_mask = part_nest_q[i] != '0 ? part_nest_q[i] : nest_default_q;
    end
    part_o.vs_default   = vs_default_q;
    part_o.g_default    = g_default_q;
    part_o.nest_default = nest_default_q;
  end

  // ===========================================================================
  // Event counters
  // ===========================================================================
  // The CNT_LO read and the latch of the upper bits sample the counter in the
  // same cycle, so the two halves always belong together.
  assign cnt_clear = write_done && sel_q == REG_CNT_CTRL && pstrb_i[0] && pwdata_i[1];

  // The counters take the freeze a cycle early, as the register's next value
  assign cnt_freeze_next = write_done && sel_q == REG_CNT_CTRL && pstrb_i[0] ? pwdata_i[0] :
                                                                              cnt_freeze_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_event_q   <= '{default: EV_NONE};
      cnt_hart_q    <= '0;
      cnt_cluster_q <= '0;
      cnt_freeze_q  <= 1'b0;
      cnt_hi_q      <= '0;
    end else begin
      if (write_done && sel_q == REG_CNT_SEL) begin
        if (pstrb_i[0]) begin
          cnt_event_q[sel_counter_q] <= pt_event_e'(pwdata_i[4:0]);
        end
        if (pstrb_i[1]) begin
          cnt_hart_q[sel_counter_q]    <= pwdata_i[11:8];
          cnt_cluster_q[sel_counter_q] <= pwdata_i[12];
        end
      end
      cnt_freeze_q <= cnt_freeze_next;

      if (cnt_clear) begin
        cnt_hi_q <= '0;
      end else if (read_sample && sel_q == REG_CNT_LO) begin
        cnt_hi_q <= cnt_value[sel_counter_q][COUNTER_W-1:32];
      end
    end
  end

  pt_counters #(
    .NUM_HARTS(NUM_HARTS)
  ) u_counters (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hart_event_i  (hart_event_i),
    .walk_restart_i(walk_restart_i),
    .sd_request_i  (sd_request_i),
    .sd_timeout_i  (sd_timeout_i),
    .ack_dropped_i (ack_dropped_i),
    .event_i       (cnt_event_q),
    .hart_i        (cnt_hart_q),
    .cluster_i     (cnt_cluster_q),
    .freeze_i      (cnt_freeze_next),
    .clear_i       (cnt_clear),
    .count_o       (cnt_value)
  );

  // ===========================================================================
  // Error log
  // ===========================================================================
  // ERR_HI pops the entry whose upper word it returns, in the cycle it
  // samples it, and nothing from an empty log.
  assign log_pop        = read_sample && sel_q == REG_ERR_HI && log_valid;
  assign log_lost_clear = write_done && sel_q == REG_ERR_CLEAR && pstrb_i[0] && pwdata_i[0];

  pt_errlog #(
    .N     (NUM_ERR),
    .DEPTH (ERRLOG_DEPTH),
    .LOST_W(LOST_W)
  ) u_errlog (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .err_valid_i (err_valid_i),
    .err_ready_o (err_ready_o),
    .err_i       (err_i),
    .err_lost_i  (err_lost_i),
    .pop_i       (log_pop),
    .lost_clear_i(log_lost_clear),
    .head_valid_o(log_valid),
    .head_o      (log_head),
    .count_o     (log_count),
    .lost_o      (log_lost)
  );

  assign irq_o = log_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(regs_pready_known, pready_o)
  `PT_ASSERT_KNOWN(regs_cmd_valid_known, cmd_valid_o)
  `PT_ASSERT_KNOWN(regs_irq_known, irq_o)

  // APB4 requester rules
  `PT_ASSERT(regs_apb_enable_in_select, penable_i |-> psel_i)
  `PT_ASSERT(regs_apb_setup_then_access, setup |=> psel_i && penable_i)
  `PT_ASSERT(regs_apb_enable_after_setup, psel_i && penable_i |-> $past(psel_i))
  `PT_ASSERT(regs_apb_enable_drops, access_done |=> !penable_i)
  `PT_ASSERT(regs_apb_stable, psel_i && !access_done |=> $stable({paddr_i, pwrite_i, pprot_i}))
  `PT_ASSERT(regs_apb_wdata_stable, psel_i && pwrite_i && !access_done |=> $stable({pwdata_i,
                                                                                    pstrb_i}))
  `PT_ASSERT(regs_apb_read_strobe, psel_i && !pwrite_i |-> pstrb_i == '0)

  // Responses
  `PT_ASSERT(regs_ready_in_access, pready_o |-> psel_i && penable_i)
  `PT_ASSERT(regs_ready_one_cycle, access_done |=> !pready_o)
  `PT_ASSERT(regs_write_no_wait, setup && pwrite_i && !decode_cmd |=> pready_o)
  `PT_ASSERT(regs_read_one_wait, setup && !pwrite_i && !decode_cmd |=> !pready_o ##1 pready_o)
  `PT_ASSERT(regs_read_sample_in_access, read_sample |-> psel_i && penable_i && !pready_o)
  `PT_ASSERT(regs_rdata_registered, $changed(prdata_o) |-> $rose(pready_o))
  `PT_ASSERT(regs_write_rdata_zero, access_done && write_q |-> prdata_o == '0)
  `PT_ASSERT_STABLE(regs_cmd_stable, cmd_valid_o, cmd_ready_i, cmd_o)
  `PT_ASSERT(regs_cmd_ready_when_valid, cmd_ready_i |-> cmd_valid_o)
  `PT_ASSERT(regs_cmd_hart_present, cmd_valid_o |-> 32'(cmd_o.hart) < NUM_HARTS)
  `PT_ASSERT(regs_cmd_in_access, cmd_valid_o |-> psel_i && penable_i && !pready_o)

  // Side effects: at most one per transfer, inside its access phase
`ifdef PT_ASSERTIONS_ON
  logic effect;
  logic effect_seen_q;

  assign effect = (write_done && sel_q != REG_NONE) || log_pop
                  || (read_sample && sel_q == REG_CNT_LO) || (cmd_valid_o && cmd_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      effect_seen_q <= 1'b0;
    end else if (access_done) begin
      effect_seen_q <= 1'b0;
    end else if (effect) begin
      effect_seen_q <= 1'b1;
    end
  end

  `PT_ASSERT(regs_effect_once, effect |-> !effect_seen_q)
  `PT_ASSERT(regs_effect_in_access, effect |-> psel_i && penable_i)
  `PT_ASSERT(regs_effect_before_done, effect_seen_q |-> psel_i && penable_i)
`endif

  // Error log
  `PT_ASSERT(regs_log_bound, log_count <= ERR_CNT_W'(ERRLOG_DEPTH))
  `PT_ASSERT(regs_log_pop_valid, log_pop |-> log_valid)
  `PT_STATIC_ASSERT(regs_harts_fit, NUM_HARTS <= HARTS_PER_CL)

endmodule
