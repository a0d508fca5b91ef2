module alk_reset_stage (
    input  wire clk,
    input  wire rst_in,
    output wire rst_out
);

  // One register of a reset tree. The keep attribute stops synthesis from joining the copies
  // of a tree again, which would bring back the fan-out that the copies split up.
  (* keep *) reg rst_reg;

  always @(posedge clk) begin
    rst_reg <= rst_in;
  end

  assign rst_out = rst_reg;

endmodule
