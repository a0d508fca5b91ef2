`include "alk_defs.vh"

module alk_list_timer_view (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [`ALK_STIME_W-1:0] sched_now,
    input  wire [`ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                    step_pending,
    input  wire [`ALK_STIME_W-1:0] step_at,
    input  wire [`ALK_STIME_W-1:0] step_offset,
    input  wire [`ALK_EPOCH_W-1:0] step_epoch,
    input  wire [`ALK_CYCLE_W-1:0] lookahead,
    output wire [`ALK_STIME_W-1:0] view_time,
    output wire [`ALK_EPOCH_W-1:0] view_epoch,
    output wire                    view_ready
);

  localparam TW = `ALK_STIME_W;
  localparam EW = `ALK_EPOCH_W;

  reg  [TW-1:0] v0_now_reg;
  reg  [EW-1:0] v0_epoch_reg;
  reg           v0_step_reg;
  reg  [  32:0] v1_low_reg;
  reg  [  31:0] v1_high_reg;
  reg  [EW-1:0] v1_epoch_reg;
  reg           v1_step_reg;
  reg  [TW-1:0] v2_view_reg;
  reg  [EW-1:0] v2_epoch_reg;
  reg           v2_step_reg;
  reg  [TW-1:0] v3_view_reg;
  reg  [EW-1:0] v3_epoch_reg;
  reg           v3_step_reg;
  reg           v3_high_gt_reg;
  reg           v3_high_eq_reg;
  reg           v3_low_ge_reg;
  reg  [  16:0] v3_part0_reg;
  reg  [  16:0] v3_part1_reg;
  reg  [  16:0] v3_part1_carry_reg;
  reg  [  16:0] v3_part2_reg;
  reg  [  16:0] v3_part2_carry_reg;
  reg  [  15:0] v3_part3_reg;
  reg  [  15:0] v3_part3_carry_reg;
  reg  [TW-1:0] v4_view_reg;
  reg  [TW-1:0] v4_stepped_reg;
  reg           v4_shift_reg;
  reg  [TW-1:0] offset_reg;
  reg  [EW-1:0] v4_epoch_reg;
  reg  [TW-1:0] view_reg;
  reg  [EW-1:0] view_epoch_reg;
  reg  [   3:0] fill_reg;
  wire          v3_shift;
  wire [  16:0] v3_part1;
  wire [  16:0] v3_part2;
  wire [  15:0] v3_part3;

  assign view_time  = view_reg;
  assign view_epoch = view_epoch_reg;
  assign view_ready = fill_reg == 4'd15;

  // sched_now plus the lookahead, moved by the step once it passes step_at
  // The offset is taken through a register, because it arrives late from the time unit and
  // feeds a 64-bit add. It holds still while its step is pending. The stepped view is formed
  // beside the plain one, in 16-bit parts with and without a carry in, so the last stage only
  // selects.
  assign v3_shift   = v3_step_reg && (v3_high_gt_reg || (v3_high_eq_reg && v3_low_ge_reg));
  assign v3_part1   = v3_part0_reg[16] ? v3_part1_carry_reg : v3_part1_reg;
  assign v3_part2   = v3_part1[16] ? v3_part2_carry_reg : v3_part2_reg;
  assign v3_part3   = v3_part2[16] ? v3_part3_carry_reg : v3_part3_reg;

  always @(posedge clk) begin
    offset_reg <= step_offset;

    v0_now_reg <= sched_now;
    v0_epoch_reg <= sched_epoch;
    v0_step_reg <= step_pending && (sched_epoch != step_epoch);

    v1_low_reg <= {1'b0, v0_now_reg[31:0]} + {1'b0, lookahead};
    v1_high_reg <= v0_now_reg[63:32];
    v1_epoch_reg <= v0_epoch_reg;
    v1_step_reg <= v0_step_reg;

    v2_view_reg <= {v1_high_reg + {31'd0, v1_low_reg[32]}, v1_low_reg[31:0]};
    v2_epoch_reg <= v1_epoch_reg;
    v2_step_reg <= v1_step_reg;

    v3_view_reg <= v2_view_reg;
    v3_epoch_reg <= v2_epoch_reg;
    v3_step_reg <= v2_step_reg;
    v3_high_gt_reg <= v2_view_reg[63:32] > step_at[63:32];
    v3_high_eq_reg <= v2_view_reg[63:32] == step_at[63:32];
    v3_low_ge_reg <= v2_view_reg[31:0] >= step_at[31:0];
    v3_part0_reg <= {1'b0, v2_view_reg[15:0]} + {1'b0, offset_reg[15:0]};
    v3_part1_reg <= {1'b0, v2_view_reg[31:16]} + {1'b0, offset_reg[31:16]};
    v3_part1_carry_reg <= {1'b0, v2_view_reg[31:16]} + {1'b0, offset_reg[31:16]} + 17'd1;
    v3_part2_reg <= {1'b0, v2_view_reg[47:32]} + {1'b0, offset_reg[47:32]};
    v3_part2_carry_reg <= {1'b0, v2_view_reg[47:32]} + {1'b0, offset_reg[47:32]} + 17'd1;
    v3_part3_reg <= v2_view_reg[63:48] + offset_reg[63:48];
    v3_part3_carry_reg <= v2_view_reg[63:48] + offset_reg[63:48] + 16'd1;

    v4_view_reg <= v3_view_reg;
    v4_stepped_reg <= {v3_part3, v3_part2[15:0], v3_part1[15:0], v3_part0_reg[15:0]};
    v4_shift_reg <= v3_shift;
    v4_epoch_reg <= v3_shift ? step_epoch : v3_epoch_reg;

    view_reg <= v4_shift_reg ? v4_stepped_reg : v4_view_reg;
    view_epoch_reg <= v4_epoch_reg;
  end

  // the pipeline holds no control state, it is trusted once it has filled after reset
  always @(posedge clk) begin
    if (rst) begin
      fill_reg <= 4'd0;
    end else if (fill_reg != 4'd15) begin
      fill_reg <= fill_reg + 4'd1;
    end
  end

endmodule
