module alk_ram_sp_macro #(
    parameter SHAPE = 0
) (
    // each shape uses only the low address and data bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         clk,
    input  wire         ce,
    input  wire         we,
    input  wire [ 10:0] addr,
    input  wire [255:0] wdata,
    output wire [255:0] rdata
    /* verilator lint_on UNUSEDSIGNAL */
);

  // shape numbers follow alk_ram_sp_tiles
  generate
    if (SHAPE == 0) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[7:0]),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (SHAPE == 1) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[5:0]),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (SHAPE == 2) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[10:0]),
          .wd_in  (wdata[38:0]),
          .rd_out (rdata[38:0])
      );
      assign rdata[255:39] = {217{1'b0}};
    end else if (SHAPE == 3) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[7:0]),
          .wd_in  (wdata[31:0]),
          .rd_out (rdata[31:0])
      );
      assign rdata[255:32] = {224{1'b0}};
    end else if (SHAPE == 4) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[7:0]),
          .wd_in  (wdata[33:0]),
          .rd_out (rdata[33:0])
      );
      assign rdata[255:34] = {222{1'b0}};
    end else if (SHAPE == 5) begin : g_256x128
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[7:0]),
          .wd_in  (wdata[127:0]),
          .rd_out (rdata[127:0])
      );
      assign rdata[255:128] = {128{1'b0}};
    end else if (SHAPE == 6) begin : g_256x64
      fakeram_256x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[7:0]),
          .wd_in  (wdata[63:0]),
          .rd_out (rdata[63:0])
      );
      assign rdata[255:64] = {192{1'b0}};
    end else if (SHAPE == 7) begin : g_512x8
      fakeram_512x8 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[8:0]),
          .wd_in  (wdata[7:0]),
          .rd_out (rdata[7:0])
      );
      assign rdata[255:8] = {248{1'b0}};
    end else begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[6:0]),
          .wd_in  (wdata[63:0]),
          .rd_out (rdata[63:0])
      );
      assign rdata[255:64] = {192{1'b0}};
    end
  endgenerate

endmodule
