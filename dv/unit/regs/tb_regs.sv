// =============================================================================
// tb_regs.sv : unit testbench of the register block
// =============================================================================

module tb_regs;

  import pt_cfg_pkg::*;
  import pt_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned NUM_HARTS   = 4;
  localparam int unsigned NUM_ERR     = ERR_SRCS;
  localparam logic [2:0]  CLUSTER     = 3'd5;
  localparam int unsigned PAGE_WORDS  = 9;
  localparam int unsigned APB_TIMEOUT = 100;
  localparam int unsigned LOST_W      = 5;
  localparam int unsigned DRAIN       = 10;
  // verilog_format: on

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                            clk;
  bit                              running;

  // Reset is sampled in the disable clause of every assertion, which lint
  // reports as a synchronous use of an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  logic                            rst_n;
  // verilator lint_on SYNCASYNCNET

  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic [APB_ADDR_W-1:0]           paddr;
  logic [APB_DATA_W-1:0]           pwdata;
  logic [APB_DATA_W/8-1:0]         pstrb;
  logic                            pready;
  logic [APB_DATA_W-1:0]           prdata;
  logic                            pslverr;
  logic                            cmd_valid;
  pt_cmd_req_t                     cmd;
  logic                            cmd_ready;
  logic [31:0]                     cmd_rdata;
  logic                            cmd_err;
  logic [NUM_HARTS-1:0]            online;
  logic [31:0]                     sd_timeout;
  pt_part_cfg_t                    part;
  logic [NUM_ERR-1:0]              err_valid;
  logic [NUM_ERR-1:0]              err_ready;
  pt_err_t [NUM_ERR-1:0]           err;
  logic [LOST_W-1:0]               err_lost;
  logic                            irq;
  pt_hart_event_t [NUM_HARTS-1:0]  hart_event;
  logic                            ev_restart;
  logic                            ev_request;
  logic                            ev_timeout;
  logic                            ev_dropped;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // The cluster sum is also checked at a hart count that is not a multiple
  // of its group of four, where the last group is only partly filled.
  tb_event_sum #(
    .N(3),
    .W(2)
  ) u_event_sum (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  pt_regs #(
    .NUM_HARTS(NUM_HARTS),
    .NUM_ERR  (NUM_ERR),
    .LOST_W   (LOST_W)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cluster_id_i(CLUSTER),
    .psel_i      (psel),
    .penable_i   (penable),
    .pwrite_i    (pwrite),
    .paddr_i     (paddr),
    .pwdata_i    (pwdata),
    .pstrb_i     (pstrb),
    .pprot_i     (3'b001),
    .pready_o    (pready),
    .prdata_o    (prdata),
    .pslverr_o   (pslverr),
    .cmd_valid_o (cmd_valid),
    .cmd_o       (cmd),
    .cmd_ready_i (cmd_ready),
    .cmd_rdata_i (cmd_rdata),
    .cmd_err_i   (cmd_err),
    .online_o    (online),
    .sd_timeout_o(sd_timeout),
    .part_o      (part),
    .err_valid_i (err_valid),
    .err_ready_o (err_ready),
    .err_i       (err),
    .err_lost_i  (err_lost),
    .irq_o       (irq),
    .hart_event_i  (hart_event),
    .walk_restart_i(ev_restart),
    .sd_request_i  (ev_request),
    .sd_timeout_i  (ev_timeout),
    .ack_dropped_i (ev_dropped)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int unsigned phase_errors;
  int unsigned tests_passed;
  int unsigned tests_failed;

  function automatic void fail(input string what);
    phase_errors++;
    if (phase_errors <= 20) begin
      $display("[%0t] FAIL %s", $time, what);
    end
  endfunction

  task automatic score(input string name);
    if (phase_errors == 0) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, phase_errors);
    end
    phase_errors = 0;
  endtask

  // ===========================================================================
  // APB requester
  // ===========================================================================
  int unsigned last_wait_states;
  bit          back_to_back;
  time         access_end;

  // A chained access starts its setup phase in the cycle after the previous
  // access phase ends, with no idle cycle between them.
  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata,
                            output logic slverr);
    int unsigned waited;
    if (!(back_to_back && access_end == $time)) begin
      @(posedge clk);
      #1;
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strobe : 4'h0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    waited  = 0;
    @(posedge clk);
    while (!pready && waited < APB_TIMEOUT) begin
      waited++;
      @(posedge clk);
    end
    if (!pready) begin
      fail($sformatf("APB access to %h never completed (cycle watchdog)", addr));
    end
    last_wait_states = waited;
    rdata            = prdata;
    slverr           = pslverr;
    #1;
    psel       = 1'b0;
    penable    = 1'b0;
    paddr      = 'x;
    pwdata     = 'x;
    pwrite     = 1'bx;
    access_end = $time;
  endtask

  // Wait states of an access: none for a global write, one for any other
  // read and two for a command page of a present hart
  function automatic int unsigned expected_waits(input logic write, input logic [15:0] addr);
    if (addr[15:10] == 6'b0001_00 && 32'(addr[9:6]) < NUM_HARTS) begin
      return 2;
    end
    return write ? 0 : 1;
  endfunction

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe, input logic expect_err);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(1'b1, addr, data, strobe, rdata, slverr);
    if (slverr !== expect_err) begin
      fail($sformatf("write %h: PSLVERR %b, expected %b", addr, slverr, expect_err));
    end
    if (rdata !== '0) begin
      fail($sformatf("write %h returned read data %h", addr, rdata));
    end
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic expect_err);
    logic slverr;
    apb_access(1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr !== expect_err) begin
      fail($sformatf("read %h: PSLVERR %b, expected %b", addr, slverr, expect_err));
    end
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] data;
    apb_read(addr, data, 1'b0);
    if (data !== value) begin
      fail($sformatf("read %h = %h, expected %h", addr, data, value));
    end
    if (addr < 16'h1000 && last_wait_states != 1) begin
      fail($sformatf("read %h took %0d wait states", addr, last_wait_states));
    end
  endtask

  // ===========================================================================
  // Command port model
  // ===========================================================================
  // Answers one cycle after it takes a command, as the initiator does. Words
  // above the page and writes to STATUS or WERR answer with an error, and a
  // doorbell of zero is refused.
  logic [31:0] page[16][16];
  int unsigned cmd_taken;

  initial begin
    cmd_taken = 0;
    forever begin
      @(posedge clk);
      command_step();
    end
  end

  task automatic command_step();
    if (!running) begin
      cmd_ready <= 1'b0;
    end else begin
      cmd_ready <= 1'b0;
      if (cmd_valid && !cmd_ready) begin
        cmd_taken++;
        cmd_ready <= 1'b1;
        cmd_err   <= 32'(cmd.word) >= PAGE_WORDS || (cmd.write && cmd.word inside {4'd7, 4'd8})
                     || (cmd.write && cmd.word == 4'd6 && cmd.wdata == '0);
        cmd_rdata <= cmd.write ? '0 : page[cmd.hart][cmd.word];
        if (cmd.write) begin
          for (int b = 0; b < 4; b++) begin
            if (cmd.strb[b]) begin
              page[cmd.hart][cmd.word][8*b+:8] = cmd.wdata[8*b+:8];
            end
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Error sources
  // ===========================================================================
  pt_err_t source_queue[NUM_ERR][$];
  pt_err_t taken_log[$];
  bit      hold_sources;

  initial begin
    forever begin
      @(posedge clk);
      source_step();
    end
  end

  task automatic source_step();
    if (!running) begin
      err_valid <= '0;
    end else begin
      for (int i = 0; i < NUM_ERR; i++) begin
        if (err_valid[i] && err_ready[i]) begin
          taken_log.push_back(err[i]);
          void'(source_queue[i].pop_front());
        end
      end
      if ($countones(err_valid & err_ready) > 1) begin
        fail("two error entries taken in one cycle");
      end
      for (int i = 0; i < NUM_ERR; i++) begin
        logic still_pending;
        still_pending = err_valid[i] && !err_ready[i];
        if (!still_pending) begin
          err_valid[i] <= !hold_sources && source_queue[i].size() != 0;
          if (source_queue[i].size() != 0) begin
            err[i] <= source_queue[i][0];
          end
        end
      end
    end
  endtask

  function automatic pt_err_t make_entry(input int source, input int unsigned serial);
    pt_err_t entry;
    entry.kind = pt_err_kind_e'(4'(1 + source));
    entry.hart = 4'(serial);
    entry.info = {serial, 24'($urandom)};
    return entry;
  endfunction

  task automatic wait_sources_empty();
    int unsigned waited;
    waited = 0;
    while (waited < 1000) begin
      bit empty;
      empty = 1'b1;
      for (int i = 0; i < NUM_ERR; i++) begin
        empty &= source_queue[i].size() == 0;
      end
      if (empty && err_valid == '0) begin
        break;
      end
      @(posedge clk);
      waited++;
    end
    repeat (2) @(posedge clk);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_reset_values();
    expect_read(16'h000, 32'h5054_4C42);
    expect_read(16'h004, {4'd1, 4'd1, 5'd0, CLUSTER, 8'(NUM_HARTS), 5'd0, HYP, 1'b1, HYP});
    expect_read(16'h008, 32'(NUM_HARTS'('1)));
    expect_read(16'h00C, 32'h0001_0000);
    expect_read(16'h010, 32'h0);
    expect_read(16'h014, 32'h0);
    expect_read(16'h018, 32'h0);
    expect_read(16'h01C, 32'h0);
    for (int i = 0; i < PARTITIONS; i++) begin
      for (int w = 0; w < 4; w++) begin
        expect_read(16'(32'h040 + 16 * i + 4 * w), 32'h0);
      end
    end
    expect_read(16'h080, 32'hFFFF_FFFF);
    expect_read(16'h084, 32'hFFFF_FFFF);
    expect_read(16'h088, 32'h0000_FFFF);
    if (online != '1 || sd_timeout != 32'h0001_0000 || irq) begin
      fail("configuration outputs after reset");
    end
  endtask

  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
  } rw_reg_t;

  // Byte-wise writes and read-back of every writable register
  task automatic test_read_write();
    rw_reg_t     regs[$];
    logic [31:0] shadow[logic [15:0]];
    regs.push_back('{16'h008, 32'(NUM_HARTS'('1))});
    regs.push_back('{16'h00C, 32'hFFFF_FFFF});
    for (int i = 0; i < PARTITIONS; i++) begin
      regs.push_back('{16'(16'h040 + 16 * i), 32'h8000_3FFF});
      regs.push_back('{16'(16'h044 + 16 * i), 32'hFFFF_FFFF});
      regs.push_back('{16'(16'h048 + 16 * i), HYP ? 32'hFFFF_FFFF : 32'h0});
      regs.push_back('{16'(16'h04C + 16 * i), HYP ? 32'h0000_FFFF : 32'h0});
    end
    regs.push_back('{16'h080, 32'hFFFF_FFFF});
    regs.push_back('{16'h084, 32'hFFFF_FFFF});
    regs.push_back('{16'h088, 32'h0000_FFFF});
    foreach (regs[r]) begin
      logic [31:0] data;
      apb_read(regs[r].addr, data, 1'b0);
      shadow[regs[r].addr] = data;
    end
    repeat (300) begin
      int          r;
      logic [31:0] data;
      logic [3:0]  strobe;
      logic [31:0] byte_mask;
      r      = $urandom % regs.size();
      data   = $urandom;
      strobe = 4'($urandom);
      apb_write(regs[r].addr, data, strobe, 1'b0);
      if (last_wait_states != 0) begin
        fail($sformatf("write %h took %0d wait states", regs[r].addr, last_wait_states));
      end
      byte_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      shadow[regs[r].addr] = (shadow[regs[r].addr] & ~(byte_mask & regs[r].mask))
                             | (data & byte_mask & regs[r].mask);
      r = $urandom % regs.size();
      expect_read(regs[r].addr, shadow[regs[r].addr]);
    end
    if (online != NUM_HARTS'(shadow[16'h008]) || sd_timeout != shadow[16'h00C]) begin
      fail("ONLINE or SD_TIMEOUT output differs from the register");
    end
  endtask

  // Partition outputs, with the fallback of a zero mask to the default
  task automatic test_partitions();
    apb_write(16'h080, 32'h0000_00F0, 4'hF, 1'b0);
    apb_write(16'h084, 32'h0000_0F00, 4'hF, 1'b0);
    apb_write(16'h088, 32'h0000_000C, 4'hF, 1'b0);
    apb_write(16'h040, 32'h8000_1234, 4'hF, 1'b0);
    apb_write(16'h044, 32'h0000_0000, 4'hF, 1'b0);
    apb_write(16'h048, 32'h0000_0000, 4'hF, 1'b0);
    apb_write(16'h04C, 32'h0000_0000, 4'hF, 1'b0);
    apb_write(16'h050, 32'h0000_0077, 4'hF, 1'b0);
    apb_write(16'h054, 32'h1111_0000, 4'hF, 1'b0);
    apb_write(16'h058, 32'h2222_0000, 4'hF, 1'b0);
    apb_write(16'h05C, 32'h0000_3000, 4'hF, 1'b0);
    @(posedge clk);
    if (!part.part[0].valid || part.part[0].vmid != VMID_W'(14'h1234)
        || part.part[0].vs_mask != 32'h0000_00F0
        || part.part[0].g_mask != (HYP ? 32'h0000_0F00 : 32'h0000_0F00)
        || part.part[0].nest_mask != 16'h000C) begin
      fail("partition 0 with zero masks does not take the defaults");
    end
    if (part.part[1].valid || part.part[1].vs_mask != 32'h1111_0000
        || part.part[1].g_mask != (HYP ? 32'h2222_0000 : 32'h0000_0F00)
        || part.part[1].nest_mask != (HYP ? 16'h3000 : 16'h000C)) begin
      fail("partition 1 masks");
    end
    if (part.vs_default != 32'h0000_00F0 || part.g_default != 32'h0000_0F00
        || part.nest_default != 16'h000C) begin
      fail("default masks");
    end
  endtask

  // Unmapped addresses and writes to read-only registers
  task automatic test_errors();
    logic [15:0] unmapped[$];
    logic [31:0] data;
    unmapped = '{
        16'h020,
        16'h03C,
        16'h08C,
        16'h090,
        16'h0FC,
        16'h800,
        16'h1000 + 16'h40 * 16'(NUM_HARTS),
        16'h13FC,
        16'h1400,
        16'h2000,
        16'h8000,
        16'hFFFC
    };
    foreach (unmapped[i]) begin
      int unsigned taken_before;
      taken_before = cmd_taken;
      apb_read(unmapped[i], data, 1'b1);
      if (data !== '0) begin
        fail($sformatf("unmapped read %h returned %h", unmapped[i], data));
      end
      if (last_wait_states != 1) begin
        fail($sformatf("unmapped read %h took %0d wait states", unmapped[i], last_wait_states));
      end
      apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
      if (cmd_taken != taken_before) begin
        fail($sformatf("unmapped address %h reached the command port", unmapped[i]));
      end
      if (last_wait_states != 0) begin
        fail($sformatf("unmapped address %h took wait states", unmapped[i]));
      end
    end
    apb_write(16'h000, 32'h0, 4'hF, 1'b1);
    apb_write(16'h004, 32'h0, 4'hF, 1'b1);
    apb_write(16'h010, 32'h0, 4'hF, 1'b1);
    apb_write(16'h014, 32'h0, 4'hF, 1'b1);
    apb_write(16'h018, 32'h0, 4'hF, 1'b1);
    expect_read(16'h000, 32'h5054_4C42);
    expect_read(16'h01C, 32'h0);
  endtask

  // Command pages: forwarding, strobes, wait states and errors
  task automatic test_command_pages();
    logic [31:0] data;
    logic [31:0] expected[NUM_HARTS][PAGE_WORDS];
    for (int h = 0; h < NUM_HARTS; h++) begin
      for (int w = 0; w < 16; w++) begin
        page[h][w] = 32'hA000_0000 | 32'(16 * h + w);
      end
      for (int w = 0; w < PAGE_WORDS; w++) begin
        expected[h][w] = page[h][w];
      end
    end
    repeat (200) begin
      int          h;
      int          w;
      logic [3:0]  strobe;
      logic [31:0] value;
      h      = $urandom % NUM_HARTS;
      w      = $urandom % 6;
      strobe = 4'($urandom);
      value  = $urandom;
      apb_write(16'(32'h1000 + 32'h40 * h + 4 * w), value, strobe, 1'b0);
      if (last_wait_states != 2) begin
        fail($sformatf("command page write took %0d wait states", last_wait_states));
      end
      for (int b = 0; b < 4; b++) begin
        if (strobe[b]) begin
          expected[h][w][8*b+:8] = value[8*b+:8];
        end
      end
      h = $urandom % NUM_HARTS;
      w = $urandom % 6;
      apb_read(16'(32'h1000 + 32'h40 * h + 4 * w), data, 1'b0);
      if (last_wait_states != 2) begin
        fail($sformatf("command page read took %0d wait states", last_wait_states));
      end
      if (data !== expected[h][w]) begin
        fail($sformatf(
             "command page hart %0d word %0d = %h, expected %h", h, w, data, expected[h][w]));
      end
    end
    apb_write(16'h1000 + 16'h18, 32'h0, 4'hF, 1'b1);
    apb_write(16'h1040 + 16'h18, 32'h1, 4'hF, 1'b0);
    apb_write(16'h1000 + 16'h1C, 32'h1, 4'hF, 1'b1);
    apb_read(16'h1000 + 16'h24, data, 1'b1);
    apb_read(16'h1000 + 16'h3C, data, 1'b1);
  endtask

  // Error log order, count, interrupt, overflow and lost-entry count
  task automatic test_error_log();
    logic [31:0] data;
    logic [31:0] low;
    int unsigned serial;
    int unsigned expected_lost;
    pt_err_t     entry;

    // Fill beyond the depth from every source at once
    serial = 0;
    hold_sources = 1'b1;
    for (int i = 0; i < NUM_ERR; i++) begin
      repeat (6) begin
        source_queue[i].push_back(make_entry(i, serial));
        serial++;
      end
    end
    @(posedge clk);
    hold_sources = 1'b0;
    wait_sources_empty();
    if (taken_log.size() != 6 * NUM_ERR) begin
      fail($sformatf("%0d entries taken, expected %0d", taken_log.size(), 6 * NUM_ERR));
    end
    expected_lost = 6 * NUM_ERR - ERRLOG_DEPTH;
    expect_read(16'h010, {15'd0, 1'b1, 8'(expected_lost), 3'd0, 5'(ERRLOG_DEPTH)});
    if (!irq) begin
      fail("interrupt low with a full log");
    end

    // Pop every stored entry in arrival order
    for (int n = 0; n < ERRLOG_DEPTH; n++) begin
      entry = taken_log.pop_front();
      apb_read(16'h014, low, 1'b0);
      apb_read(16'h018, data, 1'b0);
      if ({data, low} !== entry) begin
        fail($sformatf("log entry %0d = %h, expected %h", n, {data, low}, entry));
      end
    end
    taken_log.delete();
    expect_read(16'h010, {15'd0, 1'b0, 8'(expected_lost), 3'd0, 5'd0});
    expect_read(16'h014, 32'h0);
    expect_read(16'h018, 32'h0);
    if (irq) begin
      fail("interrupt high with an empty log");
    end

    // Lost pulses count, saturate and clear
    repeat (3) begin
      @(posedge clk);
      #1 err_lost = 1;
      @(posedge clk);
      #1 err_lost = 0;
    end
    expected_lost += 3;
    @(posedge clk);
    #1 err_lost = 17;
    @(posedge clk);
    #1 err_lost = 0;
    expected_lost += 17;
    expect_read(16'h010, {15'd0, 1'b0, 8'(expected_lost), 3'd0, 5'd0});
    @(posedge clk);
    #1 err_lost = 1;
    repeat (300) @(posedge clk);
    #1 err_lost = 0;
    expect_read(16'h010, {15'd0, 1'b0, 8'hFF, 3'd0, 5'd0});
    apb_write(16'h01C, 32'h0, 4'hF, 1'b0);
    expect_read(16'h010, {15'd0, 1'b0, 8'hFF, 3'd0, 5'd0});
    apb_write(16'h01C, 32'h1, 4'hF, 1'b0);
    expect_read(16'h010, 32'h0);

    // One entry, popped while another arrives. The first is an L2 multiple hit.
    entry      = make_entry(2, 100);
    entry.kind = ERR_L2_MULTIHIT;
    source_queue[2].push_back(entry);
    wait_sources_empty();
    expect_read(16'h010, {15'd0, 1'b1, 8'd0, 3'd0, 5'd1});
    entry = taken_log.pop_front();
    apb_read(16'h014, low, 1'b0);
    source_queue[0].push_back(make_entry(0, 101));
    apb_read(16'h018, data, 1'b0);
    if ({data, low} !== entry) begin
      fail("log entry popped while another arrived");
    end
    wait_sources_empty();
    entry = taken_log.pop_front();
    apb_read(16'h014, low, 1'b0);
    apb_read(16'h018, data, 1'b0);
    if ({data, low} !== entry) begin
      fail("second log entry");
    end
    expect_read(16'h010, 32'h0);
  endtask

  // ===========================================================================
  // Event counters
  // ===========================================================================
  localparam logic [15:0] CNT_CTRL = 16'h180;

  function automatic logic [15:0] cnt_sel(input int unsigned n);
    return 16'(16'h100 + 16 * n);
  endfunction

  function automatic logic [15:0] cnt_lo(input int unsigned n);
    return 16'(16'h104 + 16 * n);
  endfunction

  function automatic logic [15:0] cnt_hi(input int unsigned n);
    return 16'(16'h108 + 16 * n);
  endfunction

  // Value of an event for one hart, from the event list
  function automatic int unsigned hart_count(input pt_hart_event_t events, input int unsigned code);
    unique case (code)
      1:       return events.itlb_lookup;
      2:       return events.itlb_miss;
      3:       return events.dtlb_lookup;
      4:       return events.dtlb_miss;
      5:       return events.l2_lookup;
      6:       return events.l2_miss;
      7:       return events.merged_miss;
      8:       return events.walk;
      11:      return events.stale_fill;
      13:      return events.sd_action;
      14:      return events.hold;
      15:      return events.purged;
      16:      return events.overpurged;
      17:      return events.array_error;
      21:      return events.walk_stale;
      default: return 0;
    endcase
  endfunction

  // Counter settings mirrored by the testbench, and expected counts
  int unsigned    sel_event  [COUNTERS];
  int unsigned    sel_hart   [COUNTERS];
  bit             sel_cluster[COUNTERS];
  longint unsigned expected  [COUNTERS];
  bit             driving;
  bit             manual;
  int unsigned    walks_in_flight;

  task automatic program_counter(input int unsigned n, input int unsigned code,
                                 input int unsigned hart, input bit cluster);
    sel_event[n]   = code;
    sel_hart[n]    = hart;
    sel_cluster[n] = cluster;
    apb_write(cnt_sel(n), {19'd0, cluster, 4'(hart), 3'd0, 5'(code)}, 4'hF, 1'b0);
  endtask

  task automatic read_counter(input int unsigned n, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(cnt_lo(n), low, 1'b0);
    apb_read(cnt_hi(n), high, 1'b0);
    if (high[31:16] != '0) begin
      fail($sformatf("CNT_HI[%0d] upper bits %h", n, high));
    end
    value = {16'(high), low};
  endtask

  task automatic check_counters(input string what);
    longint unsigned value;
    for (int unsigned n = 0; n < COUNTERS; n++) begin
      read_counter(n, value);
      if (value != expected[n]) begin
        fail($sformatf("%s: counter %0d (event %0d hart %0d cluster %0b) = %0d, expected %0d",
                       what, n, sel_event[n], sel_hart[n], sel_cluster[n], value, expected[n]));
      end
    end
  endtask

  task automatic clear_expected();
    for (int unsigned n = 0; n < COUNTERS; n++) begin
      expected[n] = 0;
    end
  endtask

  // Random events of every hart while driving is set. Walks complete in
  // order so the count in flight stays consistent.
  task automatic event_step();
    pt_hart_event_t [NUM_HARTS-1:0] next;
    logic                           restart;
    logic                           request;
    logic                           timeout;
    logic                           dropped;
    int unsigned                    flight;
    next    = '0;
    restart = 1'b0;
    request = 1'b0;
    timeout = 1'b0;
    dropped = 1'b0;
    if (driving) begin
      for (int unsigned h = 0; h < NUM_HARTS; h++) begin
        next[h].itlb_lookup = 1'($urandom_range(1));
        next[h].itlb_miss   = 1'($urandom_range(1));
        next[h].dtlb_lookup = 1'($urandom_range(1));
        next[h].dtlb_miss   = 1'($urandom_range(1));
        next[h].l2_lookup   = 2'($urandom_range(2));
        next[h].l2_miss     = 1'($urandom_range(1));
        next[h].merged_miss = 1'($urandom_range(1));
        next[h].stale_fill  = 1'($urandom_range(1));
        next[h].sd_action   = 1'($urandom_range(1));
        next[h].hold        = 1'($urandom_range(1));
        next[h].walk_stale  = 1'($urandom_range(1));
        next[h].array_error = 2'($urandom_range(3));
        next[h].purged      = PURGE_CNT_W'($urandom_range(2384));
        next[h].overpurged  = PURGE_CNT_W'($urandom_range(int'(next[h].purged)));
        if (walks_in_flight < 8 && $urandom_range(3) == 0) begin
          next[h].walk = 1'b1;
          walks_in_flight++;
        end
      end
      for (int unsigned h = 0; h < NUM_HARTS; h++) begin
        if (walks_in_flight != 0 && !next[h].walk && $urandom_range(3) == 0) begin
          next[h].walk_done = 1'b1;
          walks_in_flight--;
        end
      end
      restart = 1'($urandom_range(1));
      request = 1'($urandom_range(1));
      timeout = 1'($urandom_range(1));
      dropped = 1'($urandom_range(1));
    end else begin
      // Finish the walks in flight
      for (int unsigned h = 0; h < NUM_HARTS; h++) begin
        if (walks_in_flight != 0) begin
          next[h].walk_done = 1'b1;
          walks_in_flight--;
        end
      end
    end
    hart_event   <= next;
    ev_restart   <= restart;
    ev_request   <= request;
    ev_timeout   <= timeout;
    ev_dropped   <= dropped;

    // Walk cycles count the walks in flight after each cycle's change
    flight = walks_in_flight;
    for (int unsigned n = 0; n < COUNTERS; n++) begin
      unique case (sel_event[n])
        9:  expected[n] += flight;
        10: expected[n] += restart;
        12: expected[n] += request;
        18: expected[n] += timeout;
        19: expected[n] += dropped;
        20: expected[n] += driving;
        default: begin
          for (int unsigned h = 0; h < NUM_HARTS; h++) begin
            if (sel_cluster[n] || sel_hart[n] == h) begin
              expected[n] += hart_count(next[h], sel_event[n]);
            end
          end
        end
      endcase
    end
  endtask

  // Selects, controls, reset values and the upper-half latch
  task automatic test_counter_registers();
    for (int unsigned n = 0; n < COUNTERS; n++) begin
      expect_read(cnt_sel(n), 32'h0);
      expect_read(cnt_lo(n), 32'h0);
      expect_read(cnt_hi(n), 32'h0);
    end
    expect_read(CNT_CTRL, 32'h0);
    apb_write(cnt_sel(3), 32'hFFFF_FFFF, 4'hF, 1'b0);
    expect_read(cnt_sel(3), 32'h0000_1F1F);
    apb_write(cnt_sel(3), 32'h0000_0A05, 4'h1, 1'b0);
    expect_read(cnt_sel(3), 32'h0000_1F05);
    apb_write(cnt_sel(3), 32'h0000_0000, 4'hF, 1'b0);
    expect_read(cnt_sel(3), 32'h0);
    apb_write(CNT_CTRL, 32'h3, 4'hF, 1'b0);
    expect_read(CNT_CTRL, 32'h1);
    apb_write(CNT_CTRL, 32'h0, 4'hF, 1'b0);
    expect_read(CNT_CTRL, 32'h0);
    apb_write(cnt_lo(0), 32'h1, 4'hF, 1'b1);
    apb_write(cnt_hi(0), 32'h1, 4'hF, 1'b1);
    apb_write(16'h190, 32'h0, 4'hF, 1'b1);
  endtask

  // Random events against the event list, with hart filters, cluster sums,
  // freeze and clear
  task automatic test_counter_events();
    int unsigned rounds;
    rounds = 0;
    repeat (6) begin
      // A new selection for every counter, one of them on a hart that is absent
      for (int unsigned n = 0; n < COUNTERS; n++) begin
        int unsigned code;
        code = n == 0 ? 20 : $urandom_range(23);
        program_counter(n, code, n == 7 && NUM_HARTS < 16 ? NUM_HARTS : $urandom_range(NUM_HARTS - 1),
                        1'($urandom_range(1)));
      end
      repeat (DRAIN) @(posedge clk);
      apb_write(CNT_CTRL, 32'h2, 4'hF, 1'b0);
      repeat (DRAIN) @(posedge clk);
      apb_write(CNT_CTRL, 32'h1, 4'hF, 1'b0);
      repeat (DRAIN) @(posedge clk);
      apb_write(CNT_CTRL, 32'h3, 4'hF, 1'b0);
      repeat (DRAIN) @(posedge clk);
      check_counters("after clear");

      // Count while running, with CYCLES on counter 0 only
      for (int unsigned n = 1; n < COUNTERS; n++) begin
        if (sel_event[n] == 20) begin
          program_counter(n, 0, 0, 1'b0);
        end
      end
      apb_write(CNT_CTRL, 32'h0, 4'hF, 1'b0);
      clear_expected();
      @(posedge clk);
      driving = 1'b1;
      repeat (200 + $urandom_range(300)) @(posedge clk);
      driving = 1'b0;
      repeat (DRAIN) @(posedge clk);
      apb_write(CNT_CTRL, 32'h1, 4'hF, 1'b0);

      // Every cycle counted between the two control writes, within a few cycles
      begin
        longint unsigned cycles;
        read_counter(0, cycles);
        if (cycles < expected[0] || cycles > expected[0] + 2 * DRAIN + 10) begin
          fail($sformatf("CYCLES %0d outside %0d to %0d", cycles, expected[0],
                         expected[0] + 2 * DRAIN + 10));
        end
        expected[0] = cycles;
      end
      check_counters("after events");

      // Frozen counters ignore events
      driving = 1'b1;
      repeat (100) @(posedge clk);
      driving = 1'b0;
      for (int unsigned n = 1; n < COUNTERS; n++) begin
        expected[n] = 0;
      end
      repeat (DRAIN) @(posedge clk);
      apb_write(CNT_CTRL, 32'h3, 4'hF, 1'b0);
      repeat (DRAIN) @(posedge clk);
      clear_expected();
      check_counters("frozen and cleared");
      rounds++;
    end
    if (rounds != 6) begin
      fail("event rounds not run");
    end
  endtask

  // WALK_STALE of one hart, of the cluster and of an absent hart, beside WALK
  task automatic test_walk_stale();
    int unsigned     stale[NUM_HARTS];
    int unsigned     walks[NUM_HARTS];
    int unsigned     stale_sum;
    int unsigned     walk_sum;
    longint unsigned value;
    longint unsigned expected_stale[COUNTERS];
    apb_write(CNT_CTRL, 32'h3, 4'hF, 1'b0);
    program_counter(0, 21, 0, 1'b0);
    program_counter(1, 21, NUM_HARTS - 1, 1'b0);
    program_counter(2, 21, 0, 1'b1);
    program_counter(3, 21, NUM_HARTS < 16 ? NUM_HARTS : 0, 1'b0);
    program_counter(4, 8, 0, 1'b0);
    program_counter(5, 8, 0, 1'b1);
    program_counter(6, 11, 0, 1'b1);
    program_counter(7, 22, 0, 1'b1);
    repeat (DRAIN) @(posedge clk);
    apb_write(CNT_CTRL, 32'h2, 4'hF, 1'b0);
    repeat (DRAIN) @(posedge clk);

    // A walk is answered in the next cycle, and half of the walks are stale
    manual = 1'b1;
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      stale[h] = 0;
      walks[h] = 0;
    end
    repeat (400) begin
      pt_hart_event_t [NUM_HARTS-1:0] next;
      @(posedge clk);
      next = '0;
      for (int unsigned h = 0; h < NUM_HARTS; h++) begin
        next[h].walk_done = hart_event[h].walk;
        if ($urandom_range(1) == 1) begin
          next[h].walk = 1'b1;
          walks[h]++;
          if ($urandom_range(1) == 1) begin
            next[h].walk_stale = 1'b1;
            stale[h]++;
          end
        end
      end
      hart_event <= next;
    end
    begin
      pt_hart_event_t [NUM_HARTS-1:0] last;
      @(posedge clk);
      last = '0;
      for (int unsigned h = 0; h < NUM_HARTS; h++) begin
        last[h].walk_done = hart_event[h].walk;
      end
      hart_event <= last;
    end
    @(posedge clk);
    hart_event <= '0;
    manual = 1'b0;
    repeat (DRAIN) @(posedge clk);

    stale_sum = 0;
    walk_sum  = 0;
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      stale_sum += stale[h];
      walk_sum += walks[h];
    end
    expected_stale = '{stale[0], stale[NUM_HARTS-1], stale_sum, NUM_HARTS < 16 ? 0 : stale[0],
                       walks[0], walk_sum, 0, 0};
    for (int unsigned n = 0; n < COUNTERS; n++) begin
      read_counter(n, value);
      if (value != expected_stale[n]) begin
        fail($sformatf("counter %0d (event %0d hart %0d cluster %0b) = %0d, expected %0d", n,
                       sel_event[n], sel_hart[n], sel_cluster[n], value, expected_stale[n]));
      end
    end
    if (stale[0] == 0 || stale[0] == walks[0]) begin
      fail("no mix of stale and other walks on hart 0");
    end
    for (int unsigned n = 0; n < COUNTERS; n++) begin
      program_counter(n, 0, 0, 1'b0);
    end
  endtask

  // Accesses with no idle cycle between them: wait states, data, the error log
  // pop and the counter latch
  task automatic test_back_to_back();
    rw_reg_t     regs[$];
    logic [31:0] shadow[logic [15:0]];
    logic [31:0] command[NUM_HARTS][6];
    logic [31:0] data;
    logic [31:0] low;
    logic        slverr;
    pt_err_t     entry;

    back_to_back = 1'b1;
    regs.push_back('{16'h00C, 32'hFFFF_FFFF});
    regs.push_back('{16'h044, 32'hFFFF_FFFF});
    regs.push_back('{16'h074, 32'hFFFF_FFFF});
    regs.push_back('{16'h080, 32'hFFFF_FFFF});
    regs.push_back('{16'h088, 32'h0000_FFFF});
    foreach (regs[r]) begin
      apb_write(regs[r].addr, 32'h0, 4'hF, 1'b0);
      shadow[regs[r].addr] = 32'h0;
    end
    for (int h = 0; h < NUM_HARTS; h++) begin
      for (int w = 0; w < 6; w++) begin
        command[h][w] = page[h][w];
      end
    end

    repeat (400) begin
      logic        write;
      logic [15:0] addr;
      logic [31:0] value;
      int          r;
      int          h;
      int          w;
      write = 1'($urandom_range(1));
      value = $urandom;
      unique case ($urandom_range(3))
        0: begin
          r    = $urandom % regs.size();
          addr = regs[r].addr;
          apb_access(write, addr, value, 4'hF, data, slverr);
          if (write) begin
            shadow[addr] = value & regs[r].mask;
          end else if (data !== shadow[addr]) begin
            fail($sformatf("chained read %h = %h, expected %h", addr, data, shadow[addr]));
          end
        end
        1: begin
          h    = $urandom % NUM_HARTS;
          w    = $urandom % 6;
          addr = 16'(32'h1000 + 32'h40 * h + 4 * w);
          apb_access(write, addr, value, 4'hF, data, slverr);
          if (write) begin
            command[h][w] = value;
          end else if (data !== command[h][w]) begin
            fail($sformatf("chained command read %h = %h, expected %h", addr, data, command[h][w]));
          end
        end
        2: begin
          addr = 16'h000;
          apb_access(1'b0, addr, '0, 4'h0, data, slverr);
          write = 1'b0;
          if (data !== 32'h5054_4C42) begin
            fail($sformatf("chained ID read %h", data));
          end
        end
        default: begin
          addr = 16'h0F00;
          apb_access(write, addr, value, 4'hF, data, slverr);
          if (slverr !== 1'b1 || data !== '0) begin
            fail($sformatf("chained unmapped access: PSLVERR %b data %h", slverr, data));
          end
        end
      endcase
      if (addr != 16'h0F00 && slverr !== 1'b0) begin
        fail($sformatf("chained access %h completed with PSLVERR", addr));
      end
      if (last_wait_states != expected_waits(write, addr)) begin
        fail($sformatf("chained %s %h took %0d wait states, expected %0d", write ? "write" : "read",
                       addr, last_wait_states, expected_waits(write, addr)));
      end
    end

    // Each chained ERR_HI read pops exactly the entry it returns
    for (int n = 0; n < 3; n++) begin
      source_queue[n].push_back(make_entry(n, 200 + n));
    end
    wait_sources_empty();
    apb_read(16'h010, data, 1'b0);
    if (data[4:0] != 5'd3) begin
      fail($sformatf("ERR_STATUS %h before the chained pops", data));
    end
    for (int n = 0; n < 3; n++) begin
      entry = taken_log.pop_front();
      apb_read(16'h014, low, 1'b0);
      apb_read(16'h018, data, 1'b0);
      if ({data, low} !== entry) begin
        fail($sformatf("chained log entry %0d = %h, expected %h", n, {data, low}, entry));
      end
    end
    apb_read(16'h010, data, 1'b0);
    if (data[4:0] != 5'd0) begin
      fail($sformatf("ERR_STATUS %h after the chained pops", data));
    end
    back_to_back = 1'b0;
  endtask

  // Chained pair reads at a constant rate of events: every pair is exactly the
  // events of the cycles since the last one, also when the lower half has
  // just carried into the upper one
  task automatic test_counter_pairs();
    longint unsigned value;
    longint unsigned previous;
    longint unsigned step;
    int unsigned     wraps;
    apb_write(CNT_CTRL, 32'h3, 4'hF, 1'b0);
    program_counter(0, 15, 0, 1'b1);
    for (int unsigned n = 1; n < COUNTERS; n++) begin
      program_counter(n, 0, 0, 1'b0);
    end
    repeat (DRAIN) @(posedge clk);
    manual = 1'b1;
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      hart_event[h] <= '0;
      hart_event[h].purged <= PURGE_CNT_W'('1);
    end
    apb_write(CNT_CTRL, 32'h2, 4'hF, 1'b0);
    repeat (DRAIN) @(posedge clk);

    // A chained read takes three cycles, so CNT_LO samples every six
    step         = 64'd6 * 64'(NUM_HARTS) * 64'(PURGE_CNT_W'('1));
    wraps        = 0;
    back_to_back = 1'b1;
    read_counter(0, previous);
    repeat (4000) begin
      read_counter(0, value);
      if (value - previous != step) begin
        fail($sformatf("pair read %h after %h, expected a step of %0d", value, previous, step));
      end
      wraps += value[47:24] != previous[47:24];
      previous = value;
    end
    back_to_back = 1'b0;
    hart_event <= '0;
    manual = 1'b0;
    repeat (DRAIN) @(posedge clk);
    if (wraps < 10) begin
      fail($sformatf("only %0d carries into the upper half", wraps));
    end
  endtask

  // Carry into the upper half and a consistent pair read while counting
  task automatic test_counter_wide();
    longint unsigned first;
    longint unsigned second;
    longint unsigned total;
    int unsigned     cycles;
    apb_write(CNT_CTRL, 32'h3, 4'hF, 1'b0);
    program_counter(0, 15, 0, 1'b1);
    program_counter(1, 15, 1, 1'b0);
    for (int unsigned n = 2; n < COUNTERS; n++) begin
      program_counter(n, 0, 0, 1'b0);
    end
    apb_write(CNT_CTRL, 32'h2, 4'hF, 1'b0);
    repeat (DRAIN) @(posedge clk);
    apb_write(CNT_CTRL, 32'h0, 4'hF, 1'b0);

    cycles = 270_000;
    manual = 1'b1;
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      hart_event[h].purged <= PURGE_CNT_W'('1);
    end
    repeat (cycles - 1000) @(posedge clk);
    read_counter(0, first);
    read_counter(0, second);
    if (second <= first || second - first > 64'd20 * 64'(NUM_HARTS) * 64'(4095)) begin
      fail($sformatf("pair reads %h then %h while counting", first, second));
    end
    repeat (1000 - 8) @(posedge clk);
    hart_event <= '0;
    manual = 1'b0;
    repeat (DRAIN) @(posedge clk);

    total = 64'(cycles) * 64'(NUM_HARTS) * 64'(4095);
    read_counter(0, first);
    if (first < total - 64'(2 * 20 * NUM_HARTS * 4095) || first > total + 64'(2 * 20 * NUM_HARTS * 4095)) begin
      fail($sformatf("cluster count %0d, expected about %0d", first, total));
    end
    if (first[47:32] == '0) begin
      fail("no carry into the upper half");
    end
    read_counter(1, second);
    if (second * NUM_HARTS != first) begin
      fail($sformatf("hart count %0d is not a quarter of %0d", second, first));
    end
    apb_write(CNT_CTRL, 32'h2, 4'hF, 1'b0);
    expect_read(cnt_hi(0), 32'h0);
    expect_read(cnt_lo(0), 32'h0);
  endtask

  initial begin
    driving         = 1'b0;
    manual          = 1'b0;
    walks_in_flight = 0;
    for (int unsigned n = 0; n < COUNTERS; n++) begin
      sel_event[n]   = 0;
      sel_hart[n]    = 0;
      sel_cluster[n] = 1'b0;
      expected[n]    = 0;
    end
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      if (!manual) begin
        event_step();
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    phase_errors = 0;
    tests_passed = 0;
    tests_failed = 0;
    hold_sources = 1'b0;
    back_to_back = 1'b0;
    access_end   = 0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    err          = '0;
    err_lost     = '0;
    hart_event   = '0;
    ev_restart   = 1'b0;
    ev_request   = 1'b0;
    ev_timeout   = 1'b0;
    ev_dropped   = 1'b0;
    cmd_rdata    = '0;
    cmd_err      = 1'b0;

    rst_n        = 1'b0;
    running      = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n   = 1'b1;
    running = 1'b1;
    repeat (2) @(posedge clk);

    test_reset_values();
    score("reset_values");
    test_read_write();
    score("read_write_strobes");
    test_partitions();
    score("partition_fallback");
    test_errors();
    score("unmapped_and_read_only");
    test_command_pages();
    score("command_pages");
    test_error_log();
    score("error_log");
    test_counter_registers();
    score("counter_registers");
    test_counter_events();
    score("counter_events");
    test_walk_stale();
    score("walk_stale");
    test_back_to_back();
    score("back_to_back");
    test_counter_pairs();
    score("counter_pairs");
    test_counter_wide();
    score("counter_48_bits");

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "%0d passed, %0d failed", tests_passed, tests_failed);
    end
    $finish(0);
  end

endmodule
