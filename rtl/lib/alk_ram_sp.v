module alk_ram_sp #(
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
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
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
      alk_ram_sp_tiles #(
          .DEPTH    (DEPTH),
          .WIDTH    (WIDTH),
          .ADDR_W   (ADDR_W),
          .INPUT_REG(INPUT_REG),
          .GROUP    (GROUP)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
`endif
    end else begin : g_flops
      reg  [ WIDTH-1:0] mem         [0:DEPTH-1];
      reg  [ WIDTH-1:0] rdata_reg;
      wire              array_en;
      wire              array_we;
      wire [ADDR_W-1:0] array_addr;
      wire [ WIDTH-1:0] array_wdata;

      if (INPUT_REG) begin : g_input_reg
        reg              en_reg;
        reg              we_reg;
        reg [ADDR_W-1:0] addr_reg;
        reg [ WIDTH-1:0] wdata_reg;

        always @(posedge clk) begin
          en_reg    <= en;
          we_reg    <= we;
          addr_reg  <= addr;
          wdata_reg <= wdata;
        end

        assign array_en    = en_reg;
        assign array_we    = we_reg;
        assign array_addr  = addr_reg;
        assign array_wdata = wdata_reg;
      end else begin : g_input_wire
        assign array_en    = en;
        assign array_we    = we;
        assign array_addr  = addr;
        assign array_wdata = wdata;
      end

      always @(posedge clk) begin
        if (array_en) begin
          if (array_we) begin
            mem[array_addr] <= array_wdata;
          end else begin
            rdata_reg <= mem[array_addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
