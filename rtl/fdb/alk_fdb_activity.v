`include "alk_defs.vh"

module alk_fdb_activity #(
    parameter SETS  = 1024,
    parameter SET_W = 10
) (
    input  wire             clk,
    input  wire             rst,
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

  localparam LO_W = SET_W / 2;
  localparam HI_W = SET_W - LO_W;
  localparam LO_N = 1 << LO_W;
  localparam HI_N = 1 << HI_W;

  // one bit per way, held in flops, cleared by the init sweep
  wire [4*SETS-1:0] bits;

  // Writes and hits are registered and their sets decoded in two halves on
  // the way in, so each of the 4,096 bits needs one small AND of flops. They
  // land a cycle later, still before a read of the same set, which comes two
  // cycles after its pick.
  reg  [  HI_N-1:0] wr_hi_reg;
  reg  [  LO_N-1:0] wr_lo_reg;
  reg  [       3:0] wr_bits_reg;
  reg  [       3:0] wr_mask_reg;
  reg  [  HI_N-1:0] hit_a_hi_reg;
  reg  [  LO_N-1:0] hit_a_lo_reg;
  reg  [       3:0] hit_a_way_reg;
  reg  [  HI_N-1:0] hit_b_hi_reg;
  reg  [  LO_N-1:0] hit_b_lo_reg;
  reg  [       3:0] hit_b_way_reg;

  always @(posedge clk) begin
    if (rst) begin
      wr_hi_reg    <= {HI_N{1'b0}};
      hit_a_hi_reg <= {HI_N{1'b0}};
      hit_b_hi_reg <= {HI_N{1'b0}};
    end else begin
      wr_hi_reg    <= {{(HI_N - 1) {1'b0}}, wr_valid} << wr_set[SET_W-1:LO_W];
      hit_a_hi_reg <= {{(HI_N - 1) {1'b0}}, hit_a_valid} << hit_a_set[SET_W-1:LO_W];
      hit_b_hi_reg <= {{(HI_N - 1) {1'b0}}, hit_b_valid} << hit_b_set[SET_W-1:LO_W];
    end
  end

  always @(posedge clk) begin
    wr_lo_reg     <= {{(LO_N - 1) {1'b0}}, 1'b1} << wr_set[LO_W-1:0];
    wr_bits_reg   <= wr_bits;
    wr_mask_reg   <= wr_mask;
    hit_a_lo_reg  <= {{(LO_N - 1) {1'b0}}, 1'b1} << hit_a_set[LO_W-1:0];
    hit_a_way_reg <= 4'd1 << hit_a_way;
    hit_b_lo_reg  <= {{(LO_N - 1) {1'b0}}, 1'b1} << hit_b_set[LO_W-1:0];
    hit_b_way_reg <= 4'd1 << hit_b_way;
  end

  assign rd_bits = bits[rd_set*4+:4];

  // a hit in the same cycle as a clear of the same bit wins
  genvar set;
  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set
      reg  [3:0] bits_reg;
      wire       write;
      wire [3:0] hit;

      assign write = wr_hi_reg[set/LO_N] && wr_lo_reg[set%LO_N];
      assign hit = ((hit_a_hi_reg[set/LO_N] && hit_a_lo_reg[set%LO_N]) ? hit_a_way_reg : 4'd0) |
          ((hit_b_hi_reg[set/LO_N] && hit_b_lo_reg[set%LO_N]) ? hit_b_way_reg : 4'd0);

      always @(posedge clk) begin
        if (write) begin
          bits_reg <= (bits_reg & ~wr_mask_reg) | (wr_bits_reg & wr_mask_reg) | hit;
        end else if (hit != 4'd0) begin
          bits_reg <= bits_reg | hit;
        end
      end

      assign bits[set*4+:4] = bits_reg;
    end
  endgenerate

endmodule
