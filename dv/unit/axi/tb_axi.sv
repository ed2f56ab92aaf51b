// =============================================================================
// tb_axi.sv : unit testbench of the AXI manager
// =============================================================================

module tb_axi;

  import pt_cfg_pkg::*;
  import pt_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned  DRAIN_LIMIT = 20000;
  localparam logic [55:0]  PTE_BASE    = 56'h10_0000_0000;
  localparam logic [55:0]  PL_BASE     = 56'h20_0000_0000;
  localparam logic [55:0]  WR_BASE     = 56'h30_0000_0000;
  localparam int unsigned  PL_ID_LAST  = SD_RD_ID0 + SD_RD_CREDITS - 1;
  // verilog_format: on

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                  clk;
  // Reset is sampled in the disable clause of every assertion, which lint
  // reports as a synchronous use of an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  logic                  rst_n;
  // verilator lint_on SYNCASYNCNET

  logic                  walk_valid;
  logic                  walk_ready;
  pt_walk_mem_req_t      walk_req;
  logic                  walk_rsp_valid;
  pt_walk_mem_rsp_t      walk_rsp;
  logic                  pl_valid;
  logic                  pl_ready;
  pt_pl_req_t            pl_req;
  logic                  pl_rsp_valid;
  logic                  pl_rsp_ready;
  pt_pl_rsp_t            pl_rsp;
  logic                  wr_valid;
  logic                  wr_ready;
  pt_sd_wr_t             wr_req;
  logic                  wr_rsp_valid;
  pt_sd_wr_rsp_t         wr_rsp;

  logic                  awvalid;
  logic                  awready;
  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  awlock;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic [3:0]            awqos;
  logic [5:0]            awatop;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arlock;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic [3:0]            arqos;
  logic                  rvalid;
  logic                  rready;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  pt_axi u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .walk_valid_i    (walk_valid),
    .walk_ready_o    (walk_ready),
    .walk_i          (walk_req),
    .walk_rsp_valid_o(walk_rsp_valid),
    .walk_rsp_o      (walk_rsp),
    .pl_valid_i      (pl_valid),
    .pl_ready_o      (pl_ready),
    .pl_i            (pl_req),
    .pl_rsp_valid_o  (pl_rsp_valid),
    .pl_rsp_ready_i  (pl_rsp_ready),
    .pl_rsp_o        (pl_rsp),
    .wr_valid_i      (wr_valid),
    .wr_ready_o      (wr_ready),
    .wr_i            (wr_req),
    .wr_rsp_valid_o  (wr_rsp_valid),
    .wr_rsp_o        (wr_rsp),
    .axi_awvalid_o   (awvalid),
    .axi_awready_i   (awready),
    .axi_awid_o      (awid),
    .axi_awaddr_o    (awaddr),
    .axi_awlen_o     (awlen),
    .axi_awsize_o    (awsize),
    .axi_awburst_o   (awburst),
    .axi_awlock_o    (awlock),
    .axi_awcache_o   (awcache),
    .axi_awprot_o    (awprot),
    .axi_awqos_o     (awqos),
    .axi_awatop_o    (awatop),
    .axi_wvalid_o    (wvalid),
    .axi_wready_i    (wready),
    .axi_wdata_o     (wdata),
    .axi_wstrb_o     (wstrb),
    .axi_wlast_o     (wlast),
    .axi_bvalid_i    (bvalid),
    .axi_bready_o    (bready),
    .axi_bid_i       (bid),
    .axi_bresp_i     (bresp),
    .axi_arvalid_o   (arvalid),
    .axi_arready_i   (arready),
    .axi_arid_o      (arid),
    .axi_araddr_o    (araddr),
    .axi_arlen_o     (arlen),
    .axi_arsize_o    (arsize),
    .axi_arburst_o   (arburst),
    .axi_arlock_o    (arlock),
    .axi_arcache_o   (arcache),
    .axi_arprot_o    (arprot),
    .axi_arqos_o     (arqos),
    .axi_rvalid_i    (rvalid),
    .axi_rready_o    (rready),
    .axi_rid_i       (rid),
    .axi_rdata_i     (rdata),
    .axi_rresp_i     (rresp),
    .axi_rlast_i     (rlast)
  );

  // ===========================================================================
  // Knobs, set by the test sequence
  // ===========================================================================
  bit          run_walk;
  bit          run_pl;
  bit          run_wr;
  int unsigned atomic_pct;
  int unsigned err_pct;
  int unsigned ar_ready_pct;
  int unsigned aw_ready_pct;
  int unsigned w_ready_pct;
  int unsigned pl_rsp_ready_pct;
  int unsigned pl_req_pct;
  int unsigned wr_req_pct;
  int unsigned lat_min;
  int unsigned lat_max;
  bit          hold_sd_b;
  bit          check_pl_cycles;

  // ===========================================================================
  // Results
  // ===========================================================================
  longint unsigned cycle;
  bit              running;
  int unsigned     phase_errors;
  int unsigned     tests_passed;
  int unsigned     tests_failed;

  function automatic void fail(input string what);
    phase_errors++;
    if (phase_errors <= 20) begin
      $display("[%0d] FAIL %s", cycle, what);
    end
  endfunction

  function automatic bit chance(input int unsigned percent);
    return 32'($urandom % 100) < percent;
  endfunction

  function automatic logic [1:0] error_resp();
    return chance(err_pct) ? {1'b1, 1'($urandom)} : 2'b00;
  endfunction

  function automatic bit is_walk_id(input logic [3:0] id);
    return 32'(id) < WALK_SLOTS;
  endfunction

  function automatic bit is_pl_id(input logic [3:0] id);
    return 32'(id) >= SD_RD_ID0 && 32'(id) <= PL_ID_LAST;
  endfunction

  function automatic longint unsigned latency();
    int unsigned span;
    int unsigned value;
    span  = lat_max - lat_min + 1;
    value = lat_min + $urandom % span;
    return {32'd0, value};
  endfunction

  // ===========================================================================
  // Memory
  // ===========================================================================
  logic [63:0] memory[logic [52:0]];

  function automatic logic [63:0] mem_read(input logic [52:0] word);
    if (memory.exists(word)) begin
      return memory[word];
    end
    return {word[31:0] ^ 32'h5A5A_0F0F, ~word[31:0]};
  endfunction

  function automatic logic [127:0] mem_line(input logic [51:0] line);
    return {mem_read({line, 1'b1}), mem_read({line, 1'b0})};
  endfunction

  // ===========================================================================
  // Bus-side bookkeeping
  // ===========================================================================
  typedef struct {
    logic [3:0]   id;
    logic [55:0]  addr;
    int unsigned  beats;
    int unsigned  sent;
    longint       ready_at;
    bit           atomic;
    logic [127:0] atomic_line;
    bit           err_sticky;
  } rd_txn_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    longint     ready_at;
  } b_txn_t;

  typedef struct {
    logic [3:0]  id;
    logic [55:0] addr;
    logic [7:0]  len;
    logic [5:0]  atop;
  } aw_txn_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } w_beat_t;

  rd_txn_t     reads[$];
  b_txn_t      walk_bs[$];
  b_txn_t      sd_bs[$];
  aw_txn_t     aws[$];
  w_beat_t     wbeats[$];
  int          r_current;
  bit          id_busy[16];
  int unsigned sd_outstanding;
  int unsigned sd_outstanding_max;

  // ===========================================================================
  // Requester-side bookkeeping
  // ===========================================================================
  typedef struct {
    bit               busy;
    pt_walk_mem_req_t req;
    bit               have_r;
    bit               have_b;
    logic [63:0]      data;
    bit               err;
  } slot_t;

  typedef struct {
    logic [SLOT_W-1:0] tag;
    logic [55:0]       addr;
    int unsigned       beats;
    longint            taken_at;
    int unsigned       walk_ars;
    logic [3:0]        id;
    bit                issued;
  } pl_txn_t;

  typedef struct {
    logic [SLOT_W-1:0] tag;
    logic [127:0]      data;
    logic              last;
    logic              err;
  } pl_beat_t;

  slot_t              slots[WALK_SLOTS];
  pl_txn_t            pl_open[$];
  pl_beat_t           pl_expect[$];
  pt_sd_wr_t          wr_taken[$];
  logic [2*AXI_DATA_W-1:0] wr_issued[$];
  logic [SD_WR_TAG_W-1:0] wr_tag_order[$];
  pt_sd_wr_rsp_t      wr_rsp_expect[$];
  logic [SLOT_W-1:0]  next_pl_tag;
  logic [55:0]        next_pl_addr;
  logic [SD_WR_TAG_W-1:0] next_wr_tag;
  int unsigned        walk_rsp_count;
  int unsigned        pl_done_count;
  int unsigned        wr_rsp_count;
  int unsigned        atomic_ok_count;

  function automatic bit all_idle();
    bit idle;
    idle = reads.size() == 0 && walk_bs.size() == 0 && sd_bs.size() == 0 && aws.size() == 0
           && wbeats.size() == 0 && pl_open.size() == 0 && pl_expect.size() == 0
           && wr_taken.size() == 0 && wr_issued.size() == 0 && wr_rsp_expect.size() == 0
           && !walk_valid && !pl_valid && !wr_valid && !rvalid && !bvalid;
    for (int s = 0; s < WALK_SLOTS; s++) begin
      idle &= !slots[s].busy;
    end
    return idle;
  endfunction

  // ===========================================================================
  // Subordinate: AR channel
  // ===========================================================================
  task automatic take_ar();
    rd_txn_t txn;
    int      open_reads;
    if (arprot != 3'b001 || arlock || arburst != 2'b01 || arcache != 4'b1111) begin
      fail($sformatf(
           "AR attributes prot %b lock %b burst %b cache %b", arprot, arlock, arburst, arcache));
    end
    if (is_walk_id(arid)) begin
      if (arsize != 3'd3 || arlen != 8'd0 || arqos != 4'h0 || araddr[2:0] != 3'd0) begin
        fail($sformatf("PTE read id %0d size %0d len %0d qos %h", arid, arsize, arlen, arqos));
      end
      if (!slots[SLOT_ID_W'(arid)].busy || slots[SLOT_ID_W'(arid)].req.atomic || slots[SLOT_ID_W'(arid)].req.addr != araddr) begin
        fail($sformatf("PTE read id %0d does not match its slot", arid));
      end
    end else if (is_pl_id(arid)) begin
      bit found;
      if (arsize != 3'd4 || arqos != 4'hF || araddr[3:0] != 4'd0) begin
        fail($sformatf("payload read id %0d size %0d qos %h", arid, arsize, arqos));
      end
      found = 1'b0;
      foreach (pl_open[i]) begin
        if (!found && !pl_open[i].issued && pl_open[i].addr == araddr) begin
          found             = 1'b1;
          pl_open[i].issued = 1'b1;
          pl_open[i].id     = arid;
          if (32'(arlen) + 1 != pl_open[i].beats) begin
            fail($sformatf("payload read len %0d for %0d beats", arlen, pl_open[i].beats));
          end
          if (pl_open[i].walk_ars > 1) begin
            fail($sformatf("payload read waited behind %0d PTE reads", pl_open[i].walk_ars));
          end
          if (check_pl_cycles && cycle - pl_open[i].taken_at > 2) begin
            fail($sformatf(
                 "payload read issued %0d cycles after it was taken", cycle - pl_open[i].taken_at));
          end
        end
      end
      if (!found) begin
        fail($sformatf("payload read of unknown address %h", araddr));
      end
    end else begin
      fail($sformatf("read with illegal id %0d", arid));
    end

    if (id_busy[arid]) begin
      fail($sformatf("read id %0d reused while outstanding", arid));
    end
    id_busy[arid] = 1'b1;

    open_reads = 0;
    for (int i = 0; i < 16; i++) begin
      open_reads += int'(id_busy[i]);
    end
    if (open_reads > WALK_CREDITS + SD_RD_CREDITS) begin
      fail($sformatf("%0d reads outstanding", open_reads));
    end

    txn.id          = arid;
    txn.addr        = araddr;
    txn.beats       = 32'(arlen) + 1;
    txn.sent        = 0;
    txn.ready_at    = longint'(cycle + latency());
    txn.atomic      = 1'b0;
    txn.atomic_line = '0;
    txn.err_sticky  = 1'b0;
    reads.push_back(txn);
  endtask

  // ===========================================================================
  // Subordinate: AW and W channels
  // ===========================================================================
  task automatic take_aw();
    aw_txn_t txn;
    if (awburst != (is_walk_id(awid) && awaddr[3] ? 2'b10 : 2'b01)) begin
      fail($sformatf("AW id %0d address %h burst %b", awid, awaddr, awburst));
    end
    if (awprot != 3'b001 || awlock || awsize != 3'd4) begin
      fail($sformatf("AW attributes prot %b lock %b size %0d", awprot, awlock, awsize));
    end
    if (is_walk_id(awid)) begin
      if (awatop != 6'b110001 || awlen != 8'd0 || awcache != 4'b1111 || awqos != 4'h0) begin
        fail($sformatf(
             "AtomicCompare id %0d atop %b len %0d cache %b qos %h",
             awid,
             awatop,
             awlen,
             awcache,
             awqos
             ));
      end
      if (!slots[SLOT_ID_W'(awid)].busy || !slots[SLOT_ID_W'(awid)].req.atomic || slots[SLOT_ID_W'(awid)].req.addr != awaddr) begin
        fail($sformatf("AtomicCompare id %0d does not match its slot", awid));
      end
      if (id_busy[awid]) begin
        fail($sformatf("AtomicCompare id %0d reused while outstanding", awid));
      end
      id_busy[awid] = 1'b1;
    end else if (32'(awid) == SD_WR_ID) begin
      if (awatop != 6'd0 || awcache != 4'b0011 || awqos != 4'hF || awaddr[3:0] != 4'd0) begin
        fail($sformatf("shootdown write atop %b cache %b qos %h", awatop, awcache, awqos));
      end
      if (wr_taken.size() == 0) begin
        fail("shootdown write that was never requested");
      end else begin
        pt_sd_wr_t expected;
        expected = wr_taken.pop_front();
        if (expected.addr != awaddr || 8'(expected.beats_m1) != awlen) begin
          fail($sformatf(
               "shootdown write %h len %0d, expected %h len %0d",
               awaddr,
               awlen,
               expected.addr,
               expected.beats_m1
               ));
        end
        wr_issued.push_back(expected.data);
        wr_tag_order.push_back(expected.tag);
      end
      sd_outstanding++;
      if (sd_outstanding > SD_WR_BUDGET) begin
        fail($sformatf("%0d shootdown writes outstanding", sd_outstanding));
      end
      if (sd_outstanding > sd_outstanding_max) begin
        sd_outstanding_max = sd_outstanding;
      end
    end else begin
      fail($sformatf("write with illegal id %0d", awid));
    end
    txn.id   = awid;
    txn.addr = awaddr;
    txn.len  = awlen;
    txn.atop = awatop;
    aws.push_back(txn);
  endtask

  // A write executes once its AW and every W beat have arrived
  task automatic execute_writes();
    while (aws.size() != 0 && wbeats.size() > int'(aws[0].len)) begin
      aw_txn_t txn;
      b_txn_t  b;
      txn        = aws.pop_front();
      b.id       = txn.id;
      b.resp     = error_resp();
      b.ready_at = longint'(cycle + latency());
      if (is_walk_id(txn.id)) begin
        w_beat_t     beat;
        rd_txn_t     r;
        logic [63:0] compare;
        logic [63:0] swap;
        logic [63:0] old;
        beat    = wbeats.pop_front();
        compare = txn.addr[3] ? beat.data[127:64] : beat.data[63:0];
        swap    = txn.addr[3] ? beat.data[63:0] : beat.data[127:64];
        if (beat.strb != 16'hFFFF || !beat.last) begin
          fail($sformatf("AtomicCompare strobe %h last %b", beat.strb, beat.last));
        end
        if (compare != slots[SLOT_ID_W'(txn.id)].req.compare || swap != slots[SLOT_ID_W'(txn.id)].req.swap) begin
          fail($sformatf("AtomicCompare id %0d lanes hold compare %h swap %h", txn.id, compare, swap
               ));
        end
        old = mem_read(txn.addr[55:3]);
        if (old == compare) begin
          memory[txn.addr[55:3]] = swap;
          atomic_ok_count++;
        end
        r.id = txn.id;
        r.addr = txn.addr;
        r.beats = 1;
        r.sent = 0;
        r.ready_at = longint'(cycle + latency());
        r.atomic = 1'b1;
        r.atomic_line = txn.addr[3] ? {old, 64'hDEAD_BEEF_0BAD_F00D}
                                    : {64'hDEAD_BEEF_0BAD_F00D, old};
        r.err_sticky = 1'b0;
        reads.push_back(r);
        walk_bs.push_back(b);
      end else begin
        logic [2*AXI_DATA_W-1:0] expected;
        expected = '0;
        if (wr_issued.size() != 0) begin
          expected = wr_issued.pop_front();
        end
        for (int i = 0; i <= int'(txn.len); i++) begin
          w_beat_t beat;
          beat = wbeats.pop_front();
          if (beat.strb != 16'hFFFF || beat.last != (i == int'(txn.len))) begin
            fail($sformatf("shootdown write beat %0d strobe %h last %b", i, beat.strb, beat.last));
          end
          if (beat.data != expected[128*i+:128]) begin
            fail($sformatf("shootdown write beat %0d data %h", i, beat.data));
          end
          memory[{txn.addr[55:4], 1'b0}+53'(2*i)] = beat.data[63:0];
          memory[{txn.addr[55:4], 1'b1}+53'(2*i)] = beat.data[127:64];
        end
        if (b.ready_at < (sd_bs.size() != 0 ? sd_bs[$].ready_at : 0)) begin
          b.ready_at = sd_bs[$].ready_at;
        end
        sd_bs.push_back(b);
      end
    end
  endtask

  // ===========================================================================
  // Subordinate: response channels
  // ===========================================================================
  task automatic pick_r();
    int candidates[$];
    foreach (reads[i]) begin
      if (reads[i].ready_at <= longint'(cycle)) begin
        candidates.push_back(i);
      end
    end
    r_current = -1;
    rvalid <= 1'b0;
    if (candidates.size() == 0 || !chance(80)) begin
      return;
    end
    r_current = candidates[$urandom%candidates.size()];
    begin
      rd_txn_t txn;
      logic [1:0] resp;
      txn  = reads[r_current];
      resp = error_resp();
      rvalid <= 1'b1;
      rid    <= txn.id;
      rresp  <= resp;
      rlast  <= txn.sent + 1 == txn.beats;
      if (txn.atomic) begin
        rdata <= txn.atomic_line;
      end else if (is_walk_id(txn.id)) begin
        rdata <= mem_line(txn.addr[55:4]);
      end else begin
        rdata <= mem_line(txn.addr[55:4] + 52'(txn.sent));
      end
    end
  endtask

  task automatic r_accepted();
    rd_txn_t txn;
    txn = reads[r_current];
    if (is_walk_id(txn.id)) begin
      slots[SLOT_ID_W'(txn.id)].have_r = 1'b1;
      slots[SLOT_ID_W'(txn.id)].data   = txn.addr[3] ? rdata[127:64] : rdata[63:0];
      slots[SLOT_ID_W'(txn.id)].err |= rresp[1];
    end else begin
      pl_beat_t beat;
      txn.err_sticky |= rresp[1];
      beat.tag = '0;
      foreach (pl_open[i]) begin
        if (pl_open[i].issued && pl_open[i].id == txn.id) begin
          beat.tag = pl_open[i].tag;
        end
      end
      beat.data = rdata;
      beat.last = rlast;
      beat.err  = txn.err_sticky;
      pl_expect.push_back(beat);
    end
    txn.sent++;
    if (txn.sent == txn.beats) begin
      reads.delete(r_current);
      if (!txn.atomic) begin
        id_busy[txn.id] = 1'b0;
      end else if (slots[SLOT_ID_W'(txn.id)].have_b) begin
        id_busy[txn.id] = 1'b0;
      end
      if (is_pl_id(txn.id)) begin
        foreach (pl_open[i]) begin
          if (pl_open[i].issued && pl_open[i].id == txn.id) begin
            pl_open.delete(i);
            break;
          end
        end
      end
    end else begin
      reads[r_current] = txn;
    end
  endtask

  // Shootdown B responses leave in order, walker ones in any order
  bit b_from_sd;
  int b_current;

  task automatic pick_b();
    int candidates[$];
    foreach (walk_bs[i]) begin
      if (walk_bs[i].ready_at <= longint'(cycle)) begin
        candidates.push_back(i);
      end
    end
    if (!hold_sd_b && sd_bs.size() != 0 && sd_bs[0].ready_at <= longint'(cycle)) begin
      candidates.push_back(-1);
    end
    bvalid <= 1'b0;
    if (candidates.size() == 0 || !chance(80)) begin
      return;
    end
    b_current = candidates[$urandom%candidates.size()];
    b_from_sd = b_current < 0;
    if (b_from_sd) begin
      bvalid <= 1'b1;
      bid    <= sd_bs[0].id;
      bresp  <= sd_bs[0].resp;
    end else begin
      bvalid <= 1'b1;
      bid    <= walk_bs[b_current].id;
      bresp  <= walk_bs[b_current].resp;
    end
  endtask

  task automatic b_accepted();
    if (b_from_sd) begin
      pt_sd_wr_rsp_t expected;
      void'(sd_bs.pop_front());
      sd_outstanding--;
      expected.err = bresp[1];
      expected.tag = '0;
      wr_rsp_expect.push_back(expected);
    end else begin
      walk_bs.delete(b_current);
      slots[SLOT_ID_W'(bid)].have_b = 1'b1;
      slots[SLOT_ID_W'(bid)].err |= bresp[1];
      if (slots[SLOT_ID_W'(bid)].have_r) begin
        id_busy[bid] = 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Requesters
  // ===========================================================================

  task automatic drive_walker();
    int free[$];
    if (walk_valid && !walk_ready) begin
      return;
    end
    walk_valid <= 1'b0;
    if (!run_walk) begin
      return;
    end
    for (int s = 0; s < WALK_SLOTS; s++) begin
      if (!slots[s].busy && !(walk_valid && walk_req.slot == SLOT_ID_W'(s))) begin
        free.push_back(s);
      end
    end
    if (free.size() == 0) begin
      return;
    end
    begin
      pt_walk_mem_req_t req;
      req.slot    = SLOT_ID_W'(free[$urandom % free.size()]);
      req.addr    = PTE_BASE + {40'd0, 13'($urandom % 1024), 3'd0};
      req.atomic  = chance(atomic_pct) != 0;
      req.compare = chance(50) ? mem_read(req.addr[55:3]) : {$urandom, $urandom};
      req.swap    = {$urandom, $urandom};
      walk_valid <= 1'b1;
      walk_req   <= req;
    end
  endtask

  task automatic drive_payload();
    if (pl_valid && !pl_ready) begin
      return;
    end
    pl_valid <= 1'b0;
    if (!run_pl || !chance(pl_req_pct)) begin
      return;
    end
    begin
      pt_pl_req_t req;
      req.addr     = next_pl_addr;
      req.beats_m1 = ACT_IX_W'($urandom);
      req.tag      = next_pl_tag;
      next_pl_addr = next_pl_addr + 56'h100;
      next_pl_tag  = next_pl_tag + 1'b1;
      pl_valid <= 1'b1;
      pl_req   <= req;
    end
  endtask

  task automatic drive_writes();
    if (wr_valid && !wr_ready) begin
      return;
    end
    wr_valid <= 1'b0;
    if (!run_wr || !chance(wr_req_pct)) begin
      return;
    end
    begin
      pt_sd_wr_t req;
      req.beats_m1 = 1'($urandom);
      req.addr = WR_BASE + {36'd0, 12'($urandom), 8'h00} + (req.beats_m1 ? 56'd128 : 56'd160);
      req.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      req.tag = next_wr_tag;
      next_wr_tag = next_wr_tag + 1'b1;
      wr_valid <= 1'b1;
      wr_req   <= req;
    end
  endtask

  // ===========================================================================
  // Cycle model
  // ===========================================================================
  initial begin
    forever begin
      @(posedge clk);
      model_step();
    end
  end

  task automatic model_step();
    if (!running) begin
      walk_valid   <= 1'b0;
      pl_valid     <= 1'b0;
      wr_valid     <= 1'b0;
      pl_rsp_ready <= 1'b0;
      awready      <= 1'b0;
      wready       <= 1'b0;
      arready      <= 1'b0;
      rvalid       <= 1'b0;
      bvalid       <= 1'b0;
      if (walk_ready || pl_ready || wr_ready || rready || bready || awvalid || wvalid
          || arvalid || walk_rsp_valid || pl_rsp_valid || wr_rsp_valid) begin
        fail("handshake signal high in reset");
      end
    end else begin
      cycle++;

      // Requests taken by the DUT
      if (walk_valid && walk_ready) begin
        if (slots[walk_req.slot].busy) begin
          fail("testbench reused a busy slot");
        end
        slots[walk_req.slot].busy   = 1'b1;
        slots[walk_req.slot].req    = walk_req;
        slots[walk_req.slot].have_r = 1'b0;
        slots[walk_req.slot].have_b = 1'b0;
        slots[walk_req.slot].err    = 1'b0;
      end
      if (pl_valid && pl_ready) begin
        pl_txn_t txn;
        txn.tag      = pl_req.tag;
        txn.addr     = pl_req.addr;
        txn.beats    = 32'(pl_req.beats_m1) + 1;
        txn.taken_at = longint'(cycle);
        txn.walk_ars = 0;
        txn.id       = '0;
        txn.issued   = 1'b0;
        pl_open.push_back(txn);
      end
      if (wr_valid && wr_ready) begin
        wr_taken.push_back(wr_req);
      end

      // Bus handshakes
      if (arvalid && arready) begin
        take_ar();
        if (is_walk_id(arid)) begin
          foreach (pl_open[i]) begin
            if (!pl_open[i].issued && pl_open[i].taken_at < longint'(cycle)) begin
              pl_open[i].walk_ars++;
            end
          end
        end
      end
      if (awvalid && awready) begin
        take_aw();
      end
      if (wvalid && wready) begin
        w_beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        wbeats.push_back(beat);
      end
      execute_writes();
      if (rvalid && rready) begin
        r_accepted();
      end
      if (bvalid && bready) begin
        b_accepted();
      end

      // Responses from the DUT
      if (walk_rsp_valid) begin
        slot_t slot;
        slot = slots[walk_rsp.slot];
        walk_rsp_count++;
        if (!slot.busy || !slot.have_r || (slot.req.atomic && !slot.have_b)) begin
          fail($sformatf("walker answer for slot %0d before its responses", walk_rsp.slot));
        end else if (walk_rsp.data != slot.data || walk_rsp.err != slot.err) begin
          fail($sformatf(
               "walker answer slot %0d data %h err %b, expected %h err %b",
               walk_rsp.slot,
               walk_rsp.data,
               walk_rsp.err,
               slot.data,
               slot.err
               ));
        end
        slots[walk_rsp.slot].busy = 1'b0;
      end
      if (pl_rsp_valid && pl_rsp_ready) begin
        pl_beat_t expected;
        if (pl_expect.size() == 0) begin
          fail("payload beat that was never read");
        end else begin
          expected = pl_expect.pop_front();
          if (pl_rsp.tag != expected.tag || pl_rsp.data != expected.data
              || pl_rsp.last != expected.last || pl_rsp.err != expected.err) begin
            fail($sformatf(
                 "payload beat tag %0d last %b err %b, expected tag %0d last %b err %b",
                 pl_rsp.tag,
                 pl_rsp.last,
                 pl_rsp.err,
                 expected.tag,
                 expected.last,
                 expected.err
                 ));
          end
          if (pl_rsp.last) begin
            pl_done_count++;
          end
        end
      end
      if (wr_rsp_valid) begin
        pt_sd_wr_rsp_t expected;
        wr_rsp_count++;
        if (wr_rsp_expect.size() == 0 || wr_tag_order.size() == 0) begin
          fail("write answer with no write outstanding");
        end else begin
          expected     = wr_rsp_expect.pop_front();
          expected.tag = wr_tag_order.pop_front();
          if (wr_rsp.tag != expected.tag || wr_rsp.err != expected.err) begin
            fail($sformatf(
                 "write answer tag %0d err %b, expected tag %0d err %b",
                 wr_rsp.tag,
                 wr_rsp.err,
                 expected.tag,
                 expected.err
                 ));
          end
        end
      end

      // Next cycle
      if (!(rvalid && !rready)) begin
        pick_r();
      end
      if (!(bvalid && !bready)) begin
        pick_b();
      end
      arready      <= chance(ar_ready_pct) != 0;
      awready      <= chance(aw_ready_pct) != 0;
      wready       <= chance(w_ready_pct) != 0;
      pl_rsp_ready <= chance(pl_rsp_ready_pct) != 0;
      drive_walker();
      drive_payload();
      drive_writes();
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  task automatic set_defaults();
    run_walk         = 1'b0;
    run_pl           = 1'b0;
    run_wr           = 1'b0;
    atomic_pct       = 25;
    err_pct          = 5;
    ar_ready_pct     = 70;
    aw_ready_pct     = 70;
    w_ready_pct      = 70;
    pl_rsp_ready_pct = 70;
    pl_req_pct       = 5;
    wr_req_pct       = 5;
    lat_min          = 2;
    lat_max          = 40;
    hold_sd_b        = 1'b0;
    check_pl_cycles  = 1'b0;
  endtask

  task automatic run_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain_and_score(input string name, input bit extra_ok);
    int unsigned waited;
    run_walk = 1'b0;
    run_pl   = 1'b0;
    run_wr   = 1'b0;
    waited   = 0;
    while (!all_idle() && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!all_idle()) begin
      fail($sformatf("not idle %0d cycles after the sources stopped (cycle watchdog)", DRAIN_LIMIT
           ));
    end
    if (!extra_ok) begin
      fail("test-specific check");
    end
    if (phase_errors == 0) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, phase_errors);
    end
    phase_errors = 0;
    set_defaults();
  endtask

  initial begin
    int unsigned walks_before;
    int unsigned atomics_before;

    set_defaults();
    cycle          = 0;
    phase_errors   = 0;
    tests_passed   = 0;
    tests_failed   = 0;
    next_pl_tag    = '0;
    next_pl_addr   = PL_BASE;
    next_wr_tag    = '0;
    walk_rsp_count = 0;
    pl_done_count  = 0;
    wr_rsp_count   = 0;
    walk_req       = '0;
    pl_req         = '0;
    wr_req         = '0;
    rid            = '0;
    rdata          = '0;
    rresp          = '0;
    rlast          = 1'b0;
    bid            = '0;
    bresp          = '0;
    for (int s = 0; s < WALK_SLOTS; s++) begin
      slots[s].busy = 1'b0;
    end

    // Reset: nothing handshakes
    rst_n   = 1'b0;
    running = 1'b0;
    repeat (6) @(posedge clk);
    #1;
    rst_n   = 1'b1;
    running = 1'b1;
    drain_and_score("reset", 1'b1);

    // Every source at once, random latency, backpressure and errors
    run_walk = 1'b1;
    run_pl = 1'b1;
    run_wr = 1'b1;
    walks_before = walk_rsp_count;
    run_cycles(20000);
    drain_and_score("mixed_traffic", walk_rsp_count - walks_before > 1000);

    // PTE read flood against payload reads, AR always ready
    run_walk        = 1'b1;
    run_pl          = 1'b1;
    atomic_pct      = 0;
    ar_ready_pct    = 100;
    pl_req_pct      = 20;
    lat_min         = 30;
    lat_max         = 40;
    check_pl_cycles = 1'b1;
    run_cycles(5000);
    drain_and_score("payload_priority", 1'b1);

    // The same flood with AR backpressure: at most one PTE read ahead
    run_walk     = 1'b1;
    run_pl       = 1'b1;
    atomic_pct   = 0;
    ar_ready_pct = 40;
    pl_req_pct   = 20;
    run_cycles(5000);
    drain_and_score("payload_priority_backpressure", 1'b1);

    // B responses held: the budget fills to exactly four, then drains in order
    run_wr             = 1'b1;
    wr_req_pct         = 100;
    aw_ready_pct       = 100;
    w_ready_pct        = 100;
    hold_sd_b          = 1'b1;
    sd_outstanding_max = 0;
    run_cycles(300);
    hold_sd_b = 1'b0;
    run_cycles(2000);
    drain_and_score("write_budget", sd_outstanding_max == SD_WR_BUDGET);

    // AtomicCompare only, alongside shootdown writes on the AW channel
    run_walk       = 1'b1;
    run_wr         = 1'b1;
    atomic_pct     = 100;
    err_pct        = 0;
    wr_req_pct     = 30;
    atomics_before = atomic_ok_count;
    run_cycles(5000);
    drain_and_score("atomic_compare", atomic_ok_count - atomics_before > 100);

    // Half of all responses are errors
    run_walk   = 1'b1;
    run_pl     = 1'b1;
    run_wr     = 1'b1;
    err_pct    = 50;
    pl_req_pct = 10;
    wr_req_pct = 10;
    run_cycles(5000);
    drain_and_score("error_responses", 1'b1);

    // Slow payload consumer must not hold PTE reads
    run_walk         = 1'b1;
    run_pl           = 1'b1;
    atomic_pct       = 0;
    pl_req_pct       = 50;
    pl_rsp_ready_pct = 2;
    walks_before     = walk_rsp_count;
    run_cycles(5000);
    drain_and_score("slow_payload_consumer", walk_rsp_count - walks_before > 500);

    $display("walker answers %0d, payload reads %0d, write answers %0d, AtomicCompare hits %0d",
             walk_rsp_count, pl_done_count, wr_rsp_count, atomic_ok_count);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "%0d passed, %0d failed", tests_passed, tests_failed);
    end
    $finish(0);
  end

endmodule
