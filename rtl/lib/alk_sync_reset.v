module alk_sync_reset (
    input  wire clk,
    input  wire rst_in,
    output wire rst_out
);

  localparam STAGES = 3;

  // asserted asynchronously so that a pulse shorter than a clk period is still seen,
  // released through the stages so that every flop leaves reset on the same edge
  reg [STAGES-1:0] stage_reg;

  always @(posedge clk or posedge rst_in) begin
    if (rst_in) begin
      stage_reg <= {STAGES{1'b1}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2:0], 1'b0};
    end
  end

  assign rst_out = stage_reg[STAGES-1];

endmodule
