`include "dkt_assert.svh"

module dkt_ram_sp #(
  parameter  int DATA_W = 32,
  parameter  int DEPTH  = 64,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              en_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [DATA_W-1:0] wdata_i,
  output logic [DATA_W-1:0] rdata_o
);

  if (DEPTH < 2) begin : g_depth_check
    $error("dkt_ram_sp needs DEPTH >= 2");
  end

`ifdef DKT_ASAP7_MACROS
  // the asap7 flow refuses flop arrays above 4096 bits
  localparam bit USE_MACRO = DATA_W * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    dkt_ram_sp_model #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
    ) u_model (
      .clk_i  (clk_i),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
    );
  end

`ifdef DKT_ASAP7_MACROS
  if (USE_MACRO) begin : g_macros
    // macro shape by depth, tiled by width
    localparam int MACRO_DEPTH = DEPTH <= 64 ? 64 : DEPTH <= 128 ? 128 : DEPTH <= 256 ? 256 : 2048;
    localparam int MACRO_W = MACRO_DEPTH == 64 ? 256 :
                             MACRO_DEPTH == 128 ? 64 :
                             MACRO_DEPTH == 256 ? (DATA_W > 64 ? 256 : 32) : 39;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int TILES = (DATA_W + MACRO_W - 1) / MACRO_W;

    logic [ MACRO_ADDR_W-1:0] macro_addr;
    logic [TILES*MACRO_W-1:0] wide_wdata;
    logic [TILES*MACRO_W-1:0] wide_rdata;

    if (DEPTH > 2048) begin : g_depth_check
      $error("dkt_ram_sp has no asap7 macro deeper than 2048 words");
    end

    assign macro_addr = MACRO_ADDR_W'(addr_i);
    assign wide_wdata = (TILES * MACRO_W)'(wdata_i);

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      logic [MACRO_W-1:0] wdata;
      logic [MACRO_W-1:0] rdata;

      assign wdata = wide_wdata[tile*MACRO_W+:MACRO_W];
      assign wide_rdata[tile*MACRO_W+:MACRO_W] = rdata;

      if (MACRO_DEPTH == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata),
          .rd_out (rdata)
        );
      end else if (MACRO_DEPTH == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata),
          .rd_out (rdata)
        );
      end else if (MACRO_DEPTH == 256 && MACRO_W == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata),
          .rd_out (rdata)
        );
      end else if (MACRO_DEPTH == 256) begin : g_256x32
        fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata),
          .rd_out (rdata)
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata),
          .rd_out (rdata)
        );
      end
    end

    assign rdata_o = wide_rdata[DATA_W-1:0];
  end
`endif

`ifndef SYNTHESIS
  // the ram has no reset, so its assertions are armed from time zero
  logic rst_ni;
  assign rst_ni = 1'b1;

  `DKT_ASSERT(AddressInRange, en_i |-> int'(addr_i) < DEPTH)
  `DKT_ASSERT(WriteDataKnown, en_i && we_i |-> !$isunknown({addr_i, wdata_i}))
`endif

endmodule
