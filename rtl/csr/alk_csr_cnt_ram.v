`include "alk_defs.vh"

module alk_csr_cnt_ram #(
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10,
    parameter LANES  = 1,
    parameter INC_W  = 1,
    parameter SWEEP  = 1,
    parameter MIRROR = 0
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
  // a lane is added in three parts in stages 2, 3 and 4, each with the registered carry of the part
  // below, to keep every carry chain within a stage short
  localparam LO_W = 16;
  localparam MID_W = 24;
  localparam TOP_W = 64 - LO_W - MID_W;
  localparam MID_LSB = LO_W;
  localparam TOP_LSB = LO_W + MID_W;
  // updates ahead whose writes a read can miss
  localparam NEAR = 5;
  localparam integer LAST_INT = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST = LAST_INT[ADDR_W-1:0];
  localparam SWEEP_ON = (SWEEP != 0);
  localparam MIRROR_ON = (MIRROR != 0);

  // arbitration of the read port
  reg                        rd_pending_reg;
  reg                        sweep_reg;
  reg  [         ADDR_W-1:0] sweep_addr_reg;
  wire                       rd_take;
  wire                       sweep_take;
  wire                       s0_valid;
  wire [         ADDR_W-1:0] s0_addr;
  wire                       s0_zero;
  wire [    LANES*INC_W-1:0] s0_inc;
  wire [              W-1:0] ram_rdata;
  wire [              W-1:0] rd_word;

  // stage s of an update is held in bit s of these; the RAM registers its inputs, so stage 0
  // is held one cycle before the read data arrives in stage 1
  reg  [           NEAR+1:0] valid_reg;
  reg  [(NEAR+2)*ADDR_W-1:0] addr_reg;
  reg  [                4:0] zero_reg;
  reg  [                2:0] read_reg;
  reg  [    LANES*INC_W-1:0] inc0_reg;
  reg  [    LANES*INC_W-1:0] inc1_reg;
  reg  [    LANES*INC_W-1:0] inc2_reg;
  reg  [              W-1:0] base2_reg;

  // choice of the base of each part, one-hot, made in stage 1: the update k ahead (1 to NEAR) or
  // the RAM word; for the middle and top parts the update just ahead is taken a stage later
  wire [             NEAR:1] near;
  wire [             NEAR:1] pick;
  reg  [             NEAR:1] lo_sel_reg;
  reg                        lo_ram_sel_reg;
  reg  [             NEAR:2] mid_sel_reg;
  reg                        mid_ram_sel_reg;
  reg                        mid_near2_reg;
  reg                        mid_near_reg;
  reg  [             NEAR:2] top_sel2_reg;
  reg                        top_ram_sel2_reg;
  reg  [             NEAR:2] top_sel_reg;
  reg                        top_ram_sel_reg;
  reg                        top_near2_reg;
  reg                        top_near3_reg;
  reg                        top_near_reg;

  // parts in flight
  reg  [     LANES*LO_W-1:0] lo3_reg;
  reg  [          LANES-1:0] lo_carry3_reg;
  reg  [    LANES*MID_W-1:0] mid_base3_reg;
  reg  [    LANES*TOP_W-1:0] top_ram3_reg;
  reg  [    LANES*MID_W-1:0] inc_mid3_reg;
  reg  [    LANES*TOP_W-1:0] inc_top3_reg;
  reg  [     LANES*LO_W-1:0] lo4_reg;
  reg  [    LANES*MID_W-1:0] mid4_reg;
  reg  [          LANES-1:0] mid_carry4_reg;
  reg  [    LANES*TOP_W-1:0] top_base4_reg;
  reg  [    LANES*TOP_W-1:0] inc_top4_reg;

  // written words of the updates in stages 5 to 8
  reg  [              W-1:0] val5_reg;
  reg  [              W-1:0] val6_reg;
  reg  [              W-1:0] val7_reg;
  reg  [    LANES*TOP_W-1:0] val8_top_reg;
  wire [              W-1:0] wdata;

  genvar l;
  genvar k;

  // events first, then a waiting register read, then the clear sweep; a group with a mirror reads
  // it at once, because its events may take the read port of the update RAM in every cycle
  assign rd_take = rd_pending_reg && (MIRROR_ON || !op_valid);
  assign sweep_take = sweep_reg && !op_valid && (MIRROR_ON || !rd_pending_reg);
  assign s0_valid = op_valid || sweep_take;
  assign s0_addr = op_valid ? op_addr : (sweep_take || MIRROR_ON ? sweep_addr_reg : rd_addr);
  assign s0_zero = op_valid ? op_zero : 1'b1;
  assign s0_inc = op_valid ? op_inc : {(LANES * INC_W) {1'b0}};
  assign rd_blocked = rd_pending_reg && !MIRROR_ON && op_valid;
  assign clearing = sweep_reg || |(valid_reg[4:0] & zero_reg);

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
      .DEPTH    (DEPTH),
      .WIDTH    (W),
      .ADDR_W   (ADDR_W),
      .INPUT_REG(1)
  ) u_ram (
      .clk  (clk),
      .ren  (s0_valid || (rd_take && !MIRROR_ON)),
      .raddr(s0_addr),
      .rdata(ram_rdata),
      .wen  (valid_reg[4]),
      .waddr(addr_reg[4*ADDR_W+:ADDR_W]),
      .wdata(wdata)
  );

  // register reads: from the mirror, which takes every write of the update RAM, or else from the
  // update RAM in a cycle it leaves free
  generate
    if (MIRROR_ON) begin : g_mirror
      wire [W-1:0] mirror_rdata;
      reg  [W-1:0] mirror_word_reg;

      alk_ram_1r1w #(
          .DEPTH    (DEPTH),
          .WIDTH    (W),
          .ADDR_W   (ADDR_W),
          .INPUT_REG(1)
      ) u_mirror (
          .clk  (clk),
          .ren  (rd_take),
          .raddr(rd_addr),
          .rdata(mirror_rdata),
          .wen  (valid_reg[4]),
          .waddr(addr_reg[4*ADDR_W+:ADDR_W]),
          .wdata(wdata)
      );

      always @(posedge clk) begin
        mirror_word_reg <= mirror_rdata;
      end

      assign rd_word = mirror_word_reg;
    end else begin : g_shared
      assign rd_word = base2_reg;
    end
  endgenerate

  // stage registers
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {(NEAR + 2) {1'b0}};
      zero_reg  <= 5'd0;
      read_reg  <= 3'd0;
    end else begin
      valid_reg <= {valid_reg[NEAR:0], s0_valid};
      zero_reg  <= {zero_reg[3:0], s0_zero};
      read_reg  <= {read_reg[1:0], rd_take};
    end
    addr_reg  <= {addr_reg[(NEAR+1)*ADDR_W-1:0], s0_addr};
    inc0_reg  <= s0_inc;
    inc1_reg  <= inc0_reg;
    inc2_reg  <= inc1_reg;
    base2_reg <= ram_rdata;
  end

  // stage 1: the read misses the writes of the NEAR updates ahead, now in stages 2 to NEAR+1
  generate
    for (k = 1; k <= NEAR; k = k + 1) begin : g_near
      assign near[k] = valid_reg[k+1] && (addr_reg[(k+1)*ADDR_W+:ADDR_W] == addr_reg[ADDR_W+:ADDR_W]);
    end
  endgenerate

  // the middle and top parts take the update just ahead later, over whatever is picked here
  assign pick = youngest(near);

  always @(posedge clk) begin
    lo_sel_reg       <= pick & {NEAR{!zero_reg[1]}};
    lo_ram_sel_reg   <= !zero_reg[1] && !(|near);
    mid_sel_reg      <= pick[NEAR:2] & {(NEAR - 1) {!zero_reg[1]}};
    mid_ram_sel_reg  <= !zero_reg[1] && !(|near[NEAR:2]);
    mid_near2_reg    <= !zero_reg[1] && near[1];
    mid_near_reg     <= mid_near2_reg;
    top_sel2_reg     <= pick[NEAR:2] & {(NEAR - 1) {!zero_reg[1]}};
    top_ram_sel2_reg <= !zero_reg[1] && !(|near[NEAR:2]);
    top_sel_reg      <= top_sel2_reg;
    top_ram_sel_reg  <= top_ram_sel2_reg;
    top_near2_reg    <= !zero_reg[1] && near[1];
    top_near3_reg    <= top_near2_reg;
    top_near_reg     <= top_near3_reg;
  end

  // the lowest set bit of the matches, at its own position
  function [NEAR:1] youngest;
    input [NEAR:1] hits;
    integer i;
    reg seen;
    begin
      youngest = {NEAR{1'b0}};
      seen = 1'b0;
      for (i = 1; i <= NEAR; i = i + 1) begin
        if (hits[i] && !seen) begin
          youngest[i] = 1'b1;
          seen = 1'b1;
        end
      end
    end
  endfunction

  // stage 2: low part, stage 3: middle part, stage 4: top part and the write
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [     63:0] inc_full;
      wire [ LO_W-1:0] lo_base;
      wire [   LO_W:0] lo_sum;
      wire [MID_W-1:0] mid_capture;
      wire [MID_W-1:0] mid_base;
      wire [  MID_W:0] mid_sum;
      wire [TOP_W-1:0] top_capture;
      wire [TOP_W-1:0] top_base;

      assign inc_full = {{(64 - INC_W) {1'b0}}, inc2_reg[l*INC_W+:INC_W]};

      // bases in stage 2 from the updates 1 to 5 ahead, in stages 3, 4, 5, 6 and 7
      assign lo_base = (lo3_reg[l*LO_W+:LO_W] & {LO_W{lo_sel_reg[1]}}) |
          (lo4_reg[l*LO_W+:LO_W] & {LO_W{lo_sel_reg[2]}}) |
          (val5_reg[l*64+:LO_W] & {LO_W{lo_sel_reg[3]}}) |
          (val6_reg[l*64+:LO_W] & {LO_W{lo_sel_reg[4]}}) |
          (val7_reg[l*64+:LO_W] & {LO_W{lo_sel_reg[5]}}) |
          (base2_reg[l*64+:LO_W] & {LO_W{lo_ram_sel_reg}});
      assign mid_capture = (mid4_reg[l*MID_W+:MID_W] & {MID_W{mid_sel_reg[2]}}) |
          (val5_reg[l*64+MID_LSB+:MID_W] & {MID_W{mid_sel_reg[3]}}) |
          (val6_reg[l*64+MID_LSB+:MID_W] & {MID_W{mid_sel_reg[4]}}) |
          (val7_reg[l*64+MID_LSB+:MID_W] & {MID_W{mid_sel_reg[5]}}) |
          (base2_reg[l*64+MID_LSB+:MID_W] & {MID_W{mid_ram_sel_reg}});
      assign lo_sum = {1'b0, lo_base} + {1'b0, inc_full[LO_W-1:0]};

      always @(posedge clk) begin
        lo3_reg[l*LO_W+:LO_W]         <= lo_sum[LO_W-1:0];
        lo_carry3_reg[l]              <= lo_sum[LO_W];
        mid_base3_reg[l*MID_W+:MID_W] <= mid_capture;
        top_ram3_reg[l*TOP_W+:TOP_W]  <= base2_reg[l*64+TOP_LSB+:TOP_W];
        inc_mid3_reg[l*MID_W+:MID_W]  <= inc_full[MID_LSB+:MID_W];
        inc_top3_reg[l*TOP_W+:TOP_W]  <= inc_full[TOP_LSB+:TOP_W];
      end

      // stage 3: the update just ahead is in stage 4; top bases from the updates 2 to 5 ahead,
      // in stages 5 to 8
      assign mid_base = mid_near_reg ? mid4_reg[l*MID_W+:MID_W] : mid_base3_reg[l*MID_W+:MID_W];
      assign mid_sum = {1'b0, mid_base} + {1'b0, inc_mid3_reg[l*MID_W+:MID_W]} +
          {{MID_W{1'b0}}, lo_carry3_reg[l]};
      assign top_capture = (val5_reg[l*64+TOP_LSB+:TOP_W] & {TOP_W{top_sel_reg[2]}}) |
          (val6_reg[l*64+TOP_LSB+:TOP_W] & {TOP_W{top_sel_reg[3]}}) |
          (val7_reg[l*64+TOP_LSB+:TOP_W] & {TOP_W{top_sel_reg[4]}}) |
          (val8_top_reg[l*TOP_W+:TOP_W] & {TOP_W{top_sel_reg[5]}}) |
          (top_ram3_reg[l*TOP_W+:TOP_W] & {TOP_W{top_ram_sel_reg}});

      always @(posedge clk) begin
        lo4_reg[l*LO_W+:LO_W]         <= lo3_reg[l*LO_W+:LO_W];
        mid4_reg[l*MID_W+:MID_W]      <= mid_sum[MID_W-1:0];
        mid_carry4_reg[l]             <= mid_sum[MID_W];
        top_base4_reg[l*TOP_W+:TOP_W] <= top_capture;
        val8_top_reg[l*TOP_W+:TOP_W]  <= val7_reg[l*64+TOP_LSB+:TOP_W];
        inc_top4_reg[l*TOP_W+:TOP_W]  <= inc_top3_reg[l*TOP_W+:TOP_W];
      end

      // stage 4: the update just ahead is in stage 5
      assign top_base = top_near_reg ? val5_reg[l*64+TOP_LSB+:TOP_W] :
          top_base4_reg[l*TOP_W+:TOP_W];
      assign wdata[l*64+:64] = {
        top_base + inc_top4_reg[l*TOP_W+:TOP_W] + {{(TOP_W - 1) {1'b0}}, mid_carry4_reg[l]},
        mid4_reg[l*MID_W+:MID_W],
        lo4_reg[l*LO_W+:LO_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= read_reg[2];
    end
    val5_reg <= wdata;
    val6_reg <= val5_reg;
    val7_reg <= val6_reg;
    if (read_reg[2]) begin
      rd_data <= rd_word;
    end
  end

endmodule
