`include "alk_defs.vh"

module alk_list_timer_add #(
    parameter DEST_W = 3
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    issue,
    input  wire [`ALK_STIME_W-1:0] a,
    // a subtraction takes b already inverted, with sub as the carry in
    input  wire [`ALK_STIME_W-1:0] b,
    input  wire                    sub,
    input  wire [      DEST_W-1:0] dest,
    output wire                    busy,
    output wire                    result_valid,
    output wire [      DEST_W-1:0] result_dest,
    output wire [`ALK_STIME_W-1:0] result
);

  reg               valid_reg;
  reg  [      16:0] part0_reg;
  reg  [      16:0] part1_reg;
  reg  [      16:0] part1_carry_reg;
  reg  [      16:0] part2_reg;
  reg  [      16:0] part2_carry_reg;
  reg  [      15:0] part3_reg;
  reg  [      15:0] part3_carry_reg;
  reg  [DEST_W-1:0] dest_reg;

  // 16-bit parts, each upper one with and without a carry in, joined by a chain of selects
  wire [      16:0] part1 = part0_reg[16] ? part1_carry_reg : part1_reg;
  wire [      16:0] part2 = part1[16] ? part2_carry_reg : part2_reg;
  wire [      15:0] part3 = part2[16] ? part3_carry_reg : part3_reg;

  assign busy         = issue || valid_reg;
  assign result_valid = valid_reg;
  assign result_dest  = dest_reg;
  assign result       = {part3, part2[15:0], part1[15:0], part0_reg[15:0]};

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    part0_reg       <= {1'b0, a[15:0]} + {1'b0, b[15:0]} + {16'd0, sub};
    part1_reg       <= {1'b0, a[31:16]} + {1'b0, b[31:16]};
    part1_carry_reg <= {1'b0, a[31:16]} + {1'b0, b[31:16]} + 17'd1;
    part2_reg       <= {1'b0, a[47:32]} + {1'b0, b[47:32]};
    part2_carry_reg <= {1'b0, a[47:32]} + {1'b0, b[47:32]} + 17'd1;
    part3_reg       <= a[63:48] + b[63:48];
    part3_carry_reg <= a[63:48] + b[63:48] + 16'd1;
    dest_reg        <= dest;
  end

endmodule
