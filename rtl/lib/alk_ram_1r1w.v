module alk_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_W = 8,
    // a register stage in front of the array, so reads return a cycle later
    parameter INPUT_REG = 0,
    // macros served by one copy of the registered controls, read only in
    // the macro build
    /* verilator lint_off UNUSEDPARAM */
    parameter GROUP = 8
    /* verilator lint_on UNUSEDPARAM */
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
          .DEPTH    (DEPTH),
          .WIDTH    (WIDTH),
          .ADDR_W   (ADDR_W),
          .INPUT_REG(INPUT_REG),
          .GROUP    (GROUP)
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
      reg  [ WIDTH-1:0] mem         [0:DEPTH-1];
      reg  [ WIDTH-1:0] rdata_reg;
      wire              array_ren;
      wire [ADDR_W-1:0] array_raddr;
      wire              array_wen;
      wire [ADDR_W-1:0] array_waddr;
      wire [ WIDTH-1:0] array_wdata;

      if (INPUT_REG) begin : g_input_reg
        reg              ren_reg;
        reg [ADDR_W-1:0] raddr_reg;
        reg              wen_reg;
        reg [ADDR_W-1:0] waddr_reg;
        reg [ WIDTH-1:0] wdata_reg;

        always @(posedge clk) begin
          ren_reg   <= ren;
          raddr_reg <= raddr;
          wen_reg   <= wen;
          waddr_reg <= waddr;
          wdata_reg <= wdata;
        end

        assign array_ren   = ren_reg;
        assign array_raddr = raddr_reg;
        assign array_wen   = wen_reg;
        assign array_waddr = waddr_reg;
        assign array_wdata = wdata_reg;
      end else begin : g_input_wire
        assign array_ren   = ren;
        assign array_raddr = raddr;
        assign array_wen   = wen;
        assign array_waddr = waddr;
        assign array_wdata = wdata;
      end

      always @(posedge clk) begin
        if (array_wen) begin
          mem[array_waddr] <= array_wdata;
        end
      end

      // old data on a same-address read and write
      always @(posedge clk) begin
        if (array_ren) begin
          rdata_reg <= mem[array_raddr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
