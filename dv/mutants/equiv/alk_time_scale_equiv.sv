`include "alk_defs.vh"

module alk_time_scale_equiv #(
    parameter SETTLE = 6
) (
    input wire                   clk,
    input wire                   rst,
    input wire [`ALK_INCR_W-1:0] cfg_incr
);

  wire [`ALK_INCR_W-1:0] gold_incr;
  wire [`ALK_INCR_W-1:0] mutant_incr;
  reg  [            3:0] since_reset_reg;
  reg                    init_reg = 1'b1;

  alk_time_scale gold (
      .clk     (clk),
      .rst     (rst),
      .cfg_incr(cfg_incr),
      .mac_incr(gold_incr)
  );

  alk_time_scale_mutant mutant (
      .clk     (clk),
      .rst     (rst),
      .cfg_incr(cfg_incr),
      .mac_incr(mutant_incr)
  );

  // cycles since the last reset, saturating
  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (rst) begin
      since_reset_reg <= 4'd0;
    end else if (since_reset_reg != 4'd15) begin
      since_reset_reg <= since_reset_reg + 4'd1;
    end
  end

  always @(*) begin
    if (init_reg) begin
      assume (rst);
    end
    if (!init_reg && !rst && since_reset_reg >= SETTLE) begin
      a_incr : assert (gold_incr == mutant_incr);
    end
  end

  // lemmas for the induction, every other register of the two copies equal
  always @(*) begin
    if (!init_reg) begin
      a_digit :
      assert (gold.digit_reg == mutant.digit_reg && gold.stage_digit_reg == mutant.stage_digit_reg);
      a_valid : assert (gold.stage_valid_reg == mutant.stage_valid_reg);
      a_hold : assert (gold.hold_reg == mutant.hold_reg);
      a_parts :
      assert (gold.low_part_reg == mutant.low_part_reg && gold.high_part_reg == mutant.high_part_reg);
      a_acc : assert (gold.acc_reg == mutant.acc_reg);
      a_first : assert (rst || since_reset_reg > 4'd4 || since_reset_reg == {1'b0, gold.digit_reg});
      a_staged :
      assert (rst || since_reset_reg == 4'd0 || since_reset_reg > 4'd5 ||
                         (gold.stage_valid_reg && since_reset_reg == {1'b0, gold.stage_digit_reg} + 4'd1));
      a_result : assert (rst || since_reset_reg < SETTLE || gold.result_reg == mutant.result_reg);
    end
  end

endmodule
