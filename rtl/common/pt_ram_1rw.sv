// =============================================================================
// pt_ram_1rw.sv : single-port RAM wrapper, one-cycle read
// =============================================================================

`include "pt_assert.svh"

module pt_ram_1rw #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 128
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     req_i,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] addr_i,
  input  logic [WIDTH-1:0]         wdata_i,
  output logic [WIDTH-1:0]         rdata_o
);

`ifdef PT_ASAP7_MACROS
  // ---------------------------------------------------------------------------
  // ASAP7 fakeram macros, ganged across the width
  // ---------------------------------------------------------------------------
  localparam int unsigned MACRO_W = DEPTH == 256 ? (WIDTH <= 32 ? 32 : 128) : 28;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;

  logic [COLUMNS*MACRO_W-1:0] wide_wdata;
  logic [COLUMNS*MACRO_W-1:0] wide_rdata;

  assign wide_wdata = {{(COLUMNS * MACRO_W - WIDTH){1'b0}}, wdata_i};
  assign rdata_o    = wide_rdata[WIDTH-1:0];

  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    if (DEPTH == 256 && MACRO_W == 128) begin : g_256x128
      fakeram_256x128 u_macro (
        .clk     (clk_i),
        .ce_in   (req_i),
        .we_in   (we_i),
        .addr_in (addr_i),
        .wd_in   (wide_wdata[column*MACRO_W+:MACRO_W]),
        .rd_out  (wide_rdata[column*MACRO_W+:MACRO_W])
      );
    end else if (DEPTH == 256) begin : g_256x32
      fakeram7_256x32 u_macro (
        .clk     (clk_i),
        .ce_in   (req_i),
        .we_in   (we_i),
        .addr_in (addr_i),
        .wd_in   (wide_wdata[column*MACRO_W+:MACRO_W]),
        .rd_out  (wide_rdata[column*MACRO_W+:MACRO_W])
      );
    end else begin : g_64x28
      fakeram7_64x28 u_macro (
        .clk     (clk_i),
        .ce_in   (req_i),
        .we_in   (we_i),
        .addr_in (addr_i),
        .wd_in   (wide_wdata[column*MACRO_W+:MACRO_W]),
        .rd_out  (wide_rdata[column*MACRO_W+:MACRO_W])
      );
    end
  end

  `PT_STATIC_ASSERT(ram_macro_depth, DEPTH == 256 || DEPTH == 64)
`else
  // ---------------------------------------------------------------------------
  // Simulation model
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        storage_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= storage_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

  `PT_ASSERT_KNOWN(ram_req_known, req_i)
  `PT_ASSERT(ram_addr_known, req_i |-> !$isunknown(addr_i) && !$isunknown(we_i))

  // rst_ni only qualifies the assertions
  logic unused_rst;
  assign unused_rst = rst_ni;

endmodule
