`include "alk_defs.vh"

module alk_time_scale (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [`ALK_INCR_W-1:0] cfg_incr,
    output wire [`ALK_INCR_W-1:0] mac_incr
);

  // 256/75 is the MAC period over the core period (6.4 ns / 1.875 ns), here with 28 fraction bits
  localparam [29:0] RATIO = 30'd916269739;
  localparam DIGITS = 5;
  localparam DIGIT_W = 8;
  localparam PART_W = 34;
  localparam ACC_W = 39;

  reg  [`ALK_INCR_W-1:8] hold_reg;
  reg  [            2:0] digit_reg;
  reg  [            2:0] stage_digit_reg;
  reg                    stage_valid_reg;
  reg  [     PART_W-1:0] low_part_reg;
  reg  [     PART_W-1:0] high_part_reg;
  reg  [      ACC_W-1:0] acc_reg;
  reg  [`ALK_INCR_W-1:0] result_reg;

  reg  [    DIGIT_W-1:0] digit;
  wire [      ACC_W-1:0] acc_next;

  // one byte of the increment per cycle, lowest first
  always @(*) begin
    case (digit_reg)
      3'd0:    digit = cfg_incr[7:0];
      3'd1:    digit = hold_reg[15:8];
      3'd2:    digit = hold_reg[23:16];
      3'd3:    digit = hold_reg[31:24];
      default: digit = hold_reg[39:32];
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      digit_reg       <= 3'd0;
      stage_valid_reg <= 1'b0;
    end else begin
      digit_reg       <= (digit_reg == DIGITS - 1) ? 3'd0 : digit_reg + 3'd1;
      stage_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (digit_reg == 3'd0) begin
      hold_reg <= cfg_incr[`ALK_INCR_W-1:8];
    end
    stage_digit_reg <= digit_reg;
    low_part_reg    <= times_ratio(digit[3:0]);
    high_part_reg   <= times_ratio(digit[7:4]);
  end

  // accumulate with the byte weight moved right, so the sum keeps a fixed width
  assign acc_next = ((stage_digit_reg == 3'd0) ? {ACC_W{1'b0}} : (acc_reg >> DIGIT_W))
      + {{(ACC_W - PART_W) {1'b0}}, low_part_reg} + {high_part_reg, 4'b0};

  always @(posedge clk) begin
    if (rst) begin
      acc_reg    <= {ACC_W{1'b0}};
      result_reg <= {`ALK_INCR_W{1'b0}};
    end else if (stage_valid_reg) begin
      acc_reg <= acc_next;
      if (stage_digit_reg == DIGITS - 1) begin
        result_reg <= {acc_next[`ALK_INCR_W-5:0], 4'b0};
      end
    end
  end

  assign mac_incr = result_reg;

  // the sixteen multiples of the ratio are constants, so a nibble selects its product
  function [PART_W-1:0] times_ratio;
    input [3:0] nibble;
    integer k;
    begin
      times_ratio = {PART_W{1'b0}};
      for (k = 0; k < 16; k = k + 1) begin
        if (nibble == k[3:0]) begin
          times_ratio = k[3:0] * RATIO;
        end
      end
    end
  endfunction

endmodule
