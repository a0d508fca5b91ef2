`include "alk_defs.vh"

module alk_csr_cnt_ram #(
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10,
    parameter LANES  = 1,
    parameter INC_W  = 1,
    parameter SWEEP  = 1
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   clear,
    input  wire                   op_valid,
    input  wire [     ADDR_W-1:0] op_addr,
    input  wire                   op_zero,
    input  wire [LANES*INC_W-1:0] op_inc,
    input  wire                   rd_start,
    input  wire [     ADDR_W-1:0] rd_addr,
    output wire                   rd_blocked,
    output reg                    rd_valid,
    output reg  [   LANES*64-1:0] rd_data,
    output wire                   clearing
);

  localparam W = LANES * 64;
  localparam integer LAST_INT = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST = LAST_INT[ADDR_W-1:0];
  localparam SWEEP_ON = (SWEEP != 0);

  // arbitration of the read port
  reg                    rd_pending_reg;
  reg                    sweep_reg;
  reg  [     ADDR_W-1:0] sweep_addr_reg;
  wire                   rd_take;
  wire                   sweep_take;
  wire                   s0_valid;
  wire [     ADDR_W-1:0] s0_addr;
  wire                   s0_zero;
  wire [LANES*INC_W-1:0] s0_inc;
  wire [          W-1:0] ram_rdata;

  // pipeline stages
  reg                    v1_reg;
  reg  [     ADDR_W-1:0] a1_reg;
  reg                    z1_reg;
  reg                    rd1_reg;
  reg  [LANES*INC_W-1:0] inc1_reg;
  reg                    v2_reg;
  reg  [     ADDR_W-1:0] a2_reg;
  reg                    z2_reg;
  reg                    rd2_reg;
  reg  [LANES*INC_W-1:0] inc2_reg;
  reg  [          W-1:0] base2_reg;
  reg                    fwd3_reg;
  reg                    fwd4_reg;
  reg                    fwd5_reg;
  reg                    v3_reg;
  reg  [     ADDR_W-1:0] a3_reg;
  reg                    z3_reg;
  reg                    hi_from4_reg;
  reg  [   LANES*32-1:0] lo3_reg;
  reg  [      LANES-1:0] carry3_reg;
  reg  [   LANES*32-1:0] hi_base3_reg;
  reg                    v4_reg;
  reg  [     ADDR_W-1:0] a4_reg;
  reg  [          W-1:0] val4_reg;
  reg  [          W-1:0] val5_reg;
  wire [   LANES*33-1:0] lo_sum;
  wire [   LANES*32-1:0] hi_base;
  wire [          W-1:0] wdata;

  genvar l;

  // events first, then a waiting register read, then the clear sweep
  assign rd_take = rd_pending_reg && !op_valid;
  assign sweep_take = sweep_reg && !op_valid && !rd_pending_reg;
  assign s0_valid = op_valid || sweep_take;
  assign s0_addr = op_valid ? op_addr : (sweep_take ? sweep_addr_reg : rd_addr);
  assign s0_zero = op_valid ? op_zero : 1'b1;
  assign s0_inc = op_valid ? op_inc : {(LANES * INC_W) {1'b0}};
  assign rd_blocked = rd_pending_reg && op_valid;
  assign clearing = sweep_reg || (v1_reg && z1_reg) || (v2_reg && z2_reg) || (v3_reg && z3_reg);

  always @(posedge clk) begin
    if (rst) begin
      rd_pending_reg <= 1'b0;
      sweep_reg      <= SWEEP_ON;
      sweep_addr_reg <= {ADDR_W{1'b0}};
    end else begin
      if (rd_start) begin
        rd_pending_reg <= 1'b1;
      end else if (rd_take) begin
        rd_pending_reg <= 1'b0;
      end
      if (clear && SWEEP_ON) begin
        sweep_reg      <= 1'b1;
        sweep_addr_reg <= {ADDR_W{1'b0}};
      end else if (sweep_take) begin
        sweep_addr_reg <= sweep_addr_reg + 1'b1;
        if (sweep_addr_reg == LAST) begin
          sweep_reg <= 1'b0;
        end
      end
    end
  end

  alk_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .ren  (s0_valid || rd_take),
      .raddr(s0_addr),
      .rdata(ram_rdata),
      .wen  (v3_reg),
      .waddr(a3_reg),
      .wdata(wdata)
  );

  // stage 1: read data arrives; the ops now in stages 2 to 4 are the ones its read could not see
  always @(posedge clk) begin
    if (rst) begin
      v1_reg   <= 1'b0;
      z1_reg   <= 1'b0;
      rd1_reg  <= 1'b0;
      v2_reg   <= 1'b0;
      z2_reg   <= 1'b0;
      rd2_reg  <= 1'b0;
      fwd3_reg <= 1'b0;
      fwd4_reg <= 1'b0;
      fwd5_reg <= 1'b0;
    end else begin
      v1_reg   <= s0_valid;
      z1_reg   <= s0_zero;
      rd1_reg  <= rd_take;
      v2_reg   <= v1_reg;
      z2_reg   <= z1_reg;
      rd2_reg  <= rd1_reg;
      fwd3_reg <= v1_reg && v2_reg && (a2_reg == a1_reg);
      fwd4_reg <= v1_reg && v3_reg && (a3_reg == a1_reg);
      fwd5_reg <= v1_reg && v4_reg && (a4_reg == a1_reg);
    end
    a1_reg    <= s0_addr;
    inc1_reg  <= s0_inc;
    a2_reg    <= a1_reg;
    inc2_reg  <= inc1_reg;
    base2_reg <= ram_rdata;
  end

  // stage 2: low word from the youngest copy, stage 3: high word with the registered carry
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [31:0] base_lo;
      wire [31:0] hi_capture;

      assign base_lo = z2_reg ? 32'd0 :
          fwd3_reg ? lo3_reg[l*32+:32] :
          fwd4_reg ? val4_reg[l*64+:32] :
          fwd5_reg ? val5_reg[l*64+:32] :
          base2_reg[l*64+:32];
      assign hi_capture = z2_reg ? 32'd0 :
          fwd4_reg ? val4_reg[l*64+32+:32] :
          fwd5_reg ? val5_reg[l*64+32+:32] :
          base2_reg[l*64+32+:32];
      assign lo_sum[l*33+:33] = {1'b0, base_lo} + {{(33 - INC_W) {1'b0}}, inc2_reg[l*INC_W+:INC_W]};

      always @(posedge clk) begin
        lo3_reg[l*32+:32]      <= lo_sum[l*33+:32];
        carry3_reg[l]          <= lo_sum[l*33+32];
        hi_base3_reg[l*32+:32] <= hi_capture;
      end

      assign hi_base[l*32+:32] = hi_from4_reg ? val4_reg[l*64+32+:32] : hi_base3_reg[l*32+:32];
      assign wdata[l*64+:64]   = {hi_base[l*32+:32] + {31'd0, carry3_reg[l]}, lo3_reg[l*32+:32]};
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      v3_reg   <= 1'b0;
      z3_reg   <= 1'b0;
      v4_reg   <= 1'b0;
      rd_valid <= 1'b0;
    end else begin
      v3_reg   <= v2_reg;
      z3_reg   <= z2_reg;
      v4_reg   <= v3_reg;
      rd_valid <= rd2_reg;
    end
    a3_reg       <= a2_reg;
    hi_from4_reg <= fwd3_reg && !z2_reg;
    a4_reg       <= a3_reg;
    val4_reg     <= wdata;
    val5_reg     <= val4_reg;
    if (rd2_reg) begin
      rd_data <= base2_reg;
    end
  end

endmodule
