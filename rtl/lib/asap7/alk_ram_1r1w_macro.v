module alk_ram_1r1w_macro #(
    parameter SHAPE = 0
) (
    // each shape uses only the low address and data bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        clk,
    input  wire        ren,
    input  wire [ 6:0] raddr,
    output wire [63:0] rdata,
    input  wire        wen,
    input  wire [ 6:0] waddr,
    input  wire [63:0] wdata
    /* verilator lint_on UNUSEDSIGNAL */
);

  // shape numbers follow alk_ram_1r1w_tiles
  generate
    if (SHAPE == 0) begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({64{1'b1}})
      );
    end else if (SHAPE == 1) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (raddr[5:0]),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (waddr[5:0]),
          .wdata_in (wdata),
          .wmask_in ({64{1'b1}})
      );
    end else begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (raddr[4:0]),
          .rdata_out(rdata[45:0]),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (waddr[4:0]),
          .wdata_in (wdata[45:0]),
          .wmask_in ({46{1'b1}})
      );
      assign rdata[63:46] = {18{1'b0}};
    end
  endgenerate

endmodule
