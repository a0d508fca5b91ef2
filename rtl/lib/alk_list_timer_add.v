`include "alk_defs.vh"

module alk_list_timer_add #(
    parameter DEST_W = 3
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    issue,
    input  wire [`ALK_STIME_W-1:0] a,
    input  wire [`ALK_STIME_W-1:0] b,
    input  wire                    sub,
    input  wire [      DEST_W-1:0] dest,
    output wire                    busy,
    output wire                    result_valid,
    output wire [      DEST_W-1:0] result_dest,
    output wire [`ALK_STIME_W-1:0] result
);

  reg                     valid_reg;
  reg  [            32:0] low_reg;
  reg  [            31:0] high_a_reg;
  reg  [            31:0] high_b_reg;
  reg  [      DEST_W-1:0] dest_reg;
  wire [`ALK_STIME_W-1:0] b_signed;

  // two stages with a registered carry
  assign b_signed     = sub ? ~b : b;
  assign busy         = issue || valid_reg;
  assign result_valid = valid_reg;
  assign result_dest  = dest_reg;
  assign result       = {high_a_reg + high_b_reg + {31'd0, low_reg[32]}, low_reg[31:0]};

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    low_reg    <= {1'b0, a[31:0]} + {1'b0, b_signed[31:0]} + {32'd0, sub};
    high_a_reg <= a[63:32];
    high_b_reg <= b_signed[63:32];
    dest_reg   <= dest;
  end

endmodule
