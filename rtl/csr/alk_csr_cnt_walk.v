`include "alk_defs.vh"

module alk_csr_cnt_walk #(
    parameter        COUNT     = 512,
    parameter        ADDR_W    = 9,
    parameter        INC_W     = 11,
    parameter [31:0] WIDE_MASK = 32'd0,
    parameter [31:0] PAIR_MASK = 32'd0,
    parameter        NARROW_W  = 10,
    parameter        WIDE_W    = 21
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // narrow counters take bit 0 of their increment only, pair counters bits 1:0
    input  wire [COUNT*INC_W-1:0] inc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   pause,
    output reg                    op_valid,
    output reg  [     ADDR_W-1:0] op_addr,
    output reg                    op_zero,
    output reg  [     WIDE_W-1:0] op_inc,
    output wire                   clearing
);

  localparam integer LAST_INT = COUNT - 1;
  localparam [ADDR_W-1:0] LAST = LAST_INT[ADDR_W-1:0];
  localparam integer COUNT_INT = COUNT;
  localparam [ADDR_W:0] COUNT_W = COUNT_INT[ADDR_W:0];

  reg  [      ADDR_W-1:0] walk_reg;
  reg  [        ADDR_W:0] clear_left_reg;
  wire                    take;
  wire [COUNT*WIDE_W-1:0] acc_flat;

  genvar g;

  assign take = !pause;
  assign clearing = (clear_left_reg != {(ADDR_W + 1) {1'b0}});

  // pending increments, one register per counter, emptied when the walk passes
  generate
    for (g = 0; g < COUNT; g = g + 1) begin : g_acc
      localparam [ADDR_W-1:0] INDEX = g;
      wire visit;

      assign visit = take && (walk_reg == INDEX);

      if (WIDE_MASK[g%32]) begin : g_wide
        reg [WIDE_W-1:0] acc_reg;

        always @(posedge clk) begin
          if (rst) begin
            acc_reg <= {WIDE_W{1'b0}};
          end else if (visit) begin
            acc_reg <= {{(WIDE_W - INC_W) {1'b0}}, inc[g*INC_W+:INC_W]};
          end else begin
            acc_reg <= acc_reg + {{(WIDE_W - INC_W) {1'b0}}, inc[g*INC_W+:INC_W]};
          end
        end

        assign acc_flat[g*WIDE_W+:WIDE_W] = acc_reg;
      end else if (PAIR_MASK[g%32]) begin : g_pair
        reg [NARROW_W:0] acc_reg;

        always @(posedge clk) begin
          if (rst) begin
            acc_reg <= {(NARROW_W + 1) {1'b0}};
          end else if (visit) begin
            acc_reg <= {{(NARROW_W - 1) {1'b0}}, inc[g*INC_W+:2]};
          end else begin
            acc_reg <= acc_reg + {{(NARROW_W - 1) {1'b0}}, inc[g*INC_W+:2]};
          end
        end

        assign acc_flat[g*WIDE_W+:WIDE_W] = {{(WIDE_W - NARROW_W - 1) {1'b0}}, acc_reg};
      end else begin : g_narrow
        reg [NARROW_W-1:0] acc_reg;

        always @(posedge clk) begin
          if (rst) begin
            acc_reg <= {NARROW_W{1'b0}};
          end else if (visit) begin
            acc_reg <= {{(NARROW_W - 1) {1'b0}}, inc[g*INC_W]};
          end else begin
            acc_reg <= acc_reg + {{(NARROW_W - 1) {1'b0}}, inc[g*INC_W]};
          end
        end

        assign acc_flat[g*WIDE_W+:WIDE_W] = {{(WIDE_W - NARROW_W) {1'b0}}, acc_reg};
      end
    end
  endgenerate

  // walk: one counter per cycle unless a register read needs the slot
  always @(posedge clk) begin
    if (rst) begin
      walk_reg       <= {ADDR_W{1'b0}};
      clear_left_reg <= COUNT_W;
      op_valid       <= 1'b0;
      op_zero        <= 1'b0;
    end else begin
      op_valid <= take;
      if (take) begin
        op_zero  <= clearing;
        walk_reg <= (walk_reg == LAST) ? {ADDR_W{1'b0}} : walk_reg + 1'b1;
      end
      if (clear) begin
        clear_left_reg <= COUNT_W;
      end else if (take && clearing) begin
        clear_left_reg <= clear_left_reg - 1'b1;
      end
    end
  end

  // a clearing visit drops what was pending, so the counter restarts at that cycle
  always @(posedge clk) begin
    if (take) begin
      op_addr <= walk_reg;
      op_inc  <= clearing ? {WIDE_W{1'b0}} : acc_flat[walk_reg*WIDE_W+:WIDE_W];
    end
  end

endmodule
