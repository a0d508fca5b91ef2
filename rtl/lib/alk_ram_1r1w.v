module alk_ram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

`ifdef ALK_ASAP7
  localparam MACRO_MIN_BITS = 4096;
  localparam USE_MACRO = (DEPTH * WIDTH > MACRO_MIN_BITS);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef ALK_ASAP7
      alk_ram_1r1w_tiles #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk  (clk),
          .ren  (ren),
          .raddr(raddr),
          .rdata(rdata),
          .wen  (wen),
          .waddr(waddr),
          .wdata(wdata)
      );
`endif
    end else begin : g_flops
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (wen) begin
          mem[waddr] <= wdata;
        end
      end

      // old data on a same-address read and write
      always @(posedge clk) begin
        if (ren) begin
          rdata_reg <= mem[raddr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
