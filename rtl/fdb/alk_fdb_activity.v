`include "alk_defs.vh"

module alk_fdb_activity #(
    parameter SETS  = 1024,
    parameter SET_W = 10
) (
    input  wire             clk,
    input  wire [SET_W-1:0] rd_set,
    output wire [      3:0] rd_bits,
    input  wire             wr_valid,
    input  wire [SET_W-1:0] wr_set,
    input  wire [      3:0] wr_bits,
    input  wire [      3:0] wr_mask,
    input  wire             hit_a_valid,
    input  wire [SET_W-1:0] hit_a_set,
    input  wire [      1:0] hit_a_way,
    input  wire             hit_b_valid,
    input  wire [SET_W-1:0] hit_b_set,
    input  wire [      1:0] hit_b_way
);

  // one bit per way, held in flops, cleared by the init sweep
  reg [4*SETS-1:0] bits_reg;

  assign rd_bits = bits_reg[rd_set*4+:4];

  // a hit in the same cycle as a clear of the same bit wins
  always @(posedge clk) begin
    if (wr_valid) begin
      bits_reg[wr_set*4+:4] <= (bits_reg[wr_set*4+:4] & ~wr_mask) | (wr_bits & wr_mask);
    end
    if (hit_a_valid) begin
      bits_reg[{hit_a_set, hit_a_way}] <= 1'b1;
    end
    if (hit_b_valid) begin
      bits_reg[{hit_b_set, hit_b_way}] <= 1'b1;
    end
  end

endmodule
