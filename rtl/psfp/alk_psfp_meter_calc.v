`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_meter_calc (
    input  wire                           clk,
    input  wire [`ALK_MTE_W+32+32+64-1:0] read_word,
    input  wire [                   63:0] read_now,
    input  wire [         `ALK_LEN_W-1:0] read_len,
    input  wire                           read_dei,
    output wire [`ALK_MTE_W+32+32+64-1:0] result_word,
    output wire [                   63:0] result_now,
    output wire [                   31:0] result_c,
    output wire [                   31:0] result_e,
    output wire [                    1:0] result_color
);

  localparam CFG_W = `ALK_MTE_W;
  localparam WORD_W = CFG_W + 32 + 32 + 64;
  localparam LW = `ALK_LEN_W;

  // RAM word: configuration, committed and excess buckets, time of last update
  localparam W_C = CFG_W;
  localparam W_E = CFG_W + 32;
  localparam W_LAST = CFG_W + 64;

  `include "alk_psfp_add.vh"

  integer k;

  reg [WORD_W-1:0] s2_word_reg;
  reg [63:0] s2_now_reg;
  reg [LW-1:0] s2_len_reg;
  reg s2_dei_reg;

  always @(posedge clk) begin
    s2_word_reg <= read_word;
    s2_now_reg  <= read_now;
    s2_len_reg  <= read_len;
    s2_dei_reg  <= read_dei;
  end

  // stage 2, elapsed time clamped to 32 bits, and the first parts of the products
  // The time is small when its upper half equals that of the last update, plus one when the
  // lower half borrows.
  wire [31:0] s2_last_lo = s2_word_reg[W_LAST+:32];
  wire [31:0] s2_last_hi = s2_word_reg[W_LAST+32+:32];
  wire s2_borrow = s2_now_reg[31:0] < s2_last_lo;
  wire s2_small = s2_borrow ? (s2_now_reg[63:32] == s2_last_hi + 1'b1) : (s2_now_reg[63:32] == s2_last_hi);

  reg [WORD_W-1:0] s3_word_reg;
  reg [63:0] s3_now_reg;
  reg [LW-1:0] s3_len_reg;
  reg s3_dei_reg;
  reg s3_small_reg;

  // products of rate and elapsed time in 16-bit halves, each formed from two 8 by 16 bit parts
  // over stages 2 and 3
  // The parts are taken from the unclamped difference, and stage 3 puts the product of a
  // clamped time, half * 0xffff, in their place, so the clamp costs no cycle. Every product
  // has its own copy of the rate half and of its time half, so no bit drives the rows of more
  // than one product, and the keep attribute stops synthesis from joining the copies again.
  // Each part is left as a sum and a carry word, which stage 3 adds.
  genvar q;
  wire [31:0] s1_cir = read_word[`ALK_MTE_CIR];
  wire [31:0] s1_eir = read_word[`ALK_MTE_EIR];

  // The time halves are formed in the read cycle, the low half whole and the high half for both
  // carries from the low one, so stage 2 only picks a high half before the products.
  wire [31:0] s1_last = read_word[W_LAST+:32];
  wire [40:0] s1_low = add_select({24'd0, read_now[15:0]}, {24'd0, ~s1_last[15:0]}, 1'b1);
  wire [40:0] s1_high = add_select({24'd0, read_now[31:16]}, {24'd0, ~s1_last[31:16]}, 1'b0);
  wire [40:0] s1_high_carry = add_select({24'd0, read_now[31:16]}, {24'd0, ~s1_last[31:16]}, 1'b1);
  wire unused_s1 = &{1'b0, s1_low[40:17], s1_high[40:16], s1_high_carry[40:16]};
  wire [47:0] s3_cpart_lo[0:3];
  wire [47:0] s3_cpart_hi[0:3];
  wire [47:0] s3_epart_lo[0:3];
  wire [47:0] s3_epart_hi[0:3];

  // carry-save adder: sum in the low half, carry moved up one bit in the high half
  function [47:0] csa24;
    input [23:0] a;
    input [23:0] b;
    input [23:0] c;
    begin
      csa24[47:24] = {(a[22:0] & b[22:0]) | (a[22:0] & c[22:0]) | (b[22:0] & c[22:0]), 1'b0};
      csa24[23:0]  = a ^ b ^ c;
    end
  endfunction

  // 8 by 16 bit product left as a sum and a carry word, reduced by four levels of carry-save adders
  function [47:0] product_cs;
    input [7:0] rate;
    input [15:0] time_part;
    reg [23:0] row[0:7];
    reg [47:0] level1a;
    reg [47:0] level1b;
    reg [47:0] level2a;
    reg [47:0] level2b;
    reg [47:0] level3;
    integer r;
    begin
      for (r = 0; r < 8; r = r + 1) begin
        row[r] = {8'd0, time_part & {16{rate[r]}}} << r;
      end
      level1a = csa24(row[0], row[1], row[2]);
      level1b = csa24(row[3], row[4], row[5]);
      level2a = csa24(level1a[23:0], level1a[47:24], level1b[23:0]);
      level2b = csa24(level1b[47:24], row[6], row[7]);
      level3 = csa24(level2a[23:0], level2a[47:24], level2b[23:0]);
      product_cs = csa24(level3[23:0], level3[47:24], level2b[47:24]);
    end
  endfunction

  generate
    for (q = 0; q < 4; q = q + 1) begin : g_operand
      (* keep *)reg  [15:0] crate_reg;
      (* keep *)reg  [15:0] erate_reg;
      wire [15:0] ctime_part;
      wire [15:0] etime_part;

      always @(posedge clk) begin
        crate_reg <= s1_cir[(q/2)*16+:16];
        erate_reg <= s1_eir[(q/2)*16+:16];
      end

      if (q % 2 == 0) begin : g_low
        (* keep *)reg [15:0] ctime_reg;
        (* keep *)reg [15:0] etime_reg;

        always @(posedge clk) begin
          ctime_reg <= s1_low[15:0];
          etime_reg <= s1_low[15:0];
        end

        assign ctime_part = ctime_reg;
        assign etime_part = etime_reg;
      end else begin : g_high
        (* keep *)reg [15:0] ctime_reg;
        (* keep *)reg [15:0] ctime_carry_reg;
        (* keep *)reg        ccarry_reg;
        (* keep *)reg [15:0] etime_reg;
        (* keep *)reg [15:0] etime_carry_reg;
        (* keep *)reg        ecarry_reg;

        always @(posedge clk) begin
          ctime_reg       <= s1_high[15:0];
          ctime_carry_reg <= s1_high_carry[15:0];
          ccarry_reg      <= s1_low[16];
          etime_reg       <= s1_high[15:0];
          etime_carry_reg <= s1_high_carry[15:0];
          ecarry_reg      <= s1_low[16];
        end

        assign ctime_part = ccarry_reg ? ctime_carry_reg : ctime_reg;
        assign etime_part = ecarry_reg ? etime_carry_reg : etime_reg;
      end

      reg [47:0] cpart_lo_reg;
      reg [47:0] cpart_hi_reg;
      reg [47:0] epart_lo_reg;
      reg [47:0] epart_hi_reg;

      always @(posedge clk) begin
        cpart_lo_reg <= product_cs(crate_reg[7:0], ctime_part);
        cpart_hi_reg <= product_cs(crate_reg[15:8], ctime_part);
        epart_lo_reg <= product_cs(erate_reg[7:0], etime_part);
        epart_hi_reg <= product_cs(erate_reg[15:8], etime_part);
      end

      assign s3_cpart_lo[q] = cpart_lo_reg;
      assign s3_cpart_hi[q] = cpart_hi_reg;
      assign s3_epart_lo[q] = epart_lo_reg;
      assign s3_epart_hi[q] = epart_hi_reg;
    end
  endgenerate

  always @(posedge clk) begin
    s3_word_reg  <= s2_word_reg;
    s3_now_reg   <= s2_now_reg;
    s3_len_reg   <= s2_len_reg;
    s3_dei_reg   <= s2_dei_reg;
    s3_small_reg <= s2_small;
  end

  // stage 3, products joined, or those of the clamped time
  // The low part's words and the high part's words, moved up by 8, are reduced to two words by
  // two levels of carry-save adders, so one 32-bit add follows them.
  function [63:0] csa32;
    input [31:0] a;
    input [31:0] b;
    input [31:0] c;
    begin
      csa32[63:32] = {(a[30:0] & b[30:0]) | (a[30:0] & c[30:0]) | (b[30:0] & c[30:0]), 1'b0};
      csa32[31:0]  = a ^ b ^ c;
    end
  endfunction

  function [63:0] join_cs;
    input [47:0] low;
    input [47:0] high;
    reg [63:0] level1;
    begin
      level1  = csa32({8'd0, low[23:0]}, {8'd0, low[47:24]}, {high[23:0], 8'd0});
      join_cs = csa32(level1[31:0], level1[63:32], {high[47:24], 8'd0});
    end
  endfunction

  wire [63:0] s3_cjoin[0:3];
  wire [63:0] s3_ejoin[0:3];

  wire [31:0] s3_cproduct[0:3];
  wire [31:0] s3_eproduct[0:3];

  generate
    for (q = 0; q < 4; q = q + 1) begin : g_join
      wire [40:0] csum;
      wire [40:0] esum;

      assign s3_cjoin[q] = join_cs(s3_cpart_lo[q], s3_cpart_hi[q]);
      assign s3_ejoin[q] = join_cs(s3_epart_lo[q], s3_epart_hi[q]);
      assign csum = add_select({8'd0, s3_cjoin[q][31:0]}, {8'd0, s3_cjoin[q][63:32]}, 1'b0);
      assign esum = add_select({8'd0, s3_ejoin[q][31:0]}, {8'd0, s3_ejoin[q][63:32]}, 1'b0);
      assign s3_cproduct[q] = csum[31:0];
      assign s3_eproduct[q] = esum[31:0];

      wire unused_sum = &{1'b0, csum[40:32], esum[40:32]};
    end
  endgenerate
  wire [31:0] s3_cir = s3_word_reg[`ALK_MTE_CIR];
  wire [31:0] s3_eir = s3_word_reg[`ALK_MTE_EIR];

  reg [WORD_W-1:0] s4_word_reg;
  reg [63:0] s4_now_reg;
  reg [LW-1:0] s4_len_reg;
  reg s4_dei_reg;
  reg [31:0] s4_cpp_reg[0:3];
  reg [31:0] s4_epp_reg[0:3];

  always @(posedge clk) begin
    s4_word_reg <= s3_word_reg;
    s4_now_reg  <= s3_now_reg;
    s4_len_reg  <= s3_len_reg;
    s4_dei_reg  <= s3_dei_reg;
    for (k = 0; k < 4; k = k + 1) begin
      if (s3_small_reg) begin
        s4_cpp_reg[k] <= s3_cproduct[k];
        s4_epp_reg[k] <= s3_eproduct[k];
      end else begin
        s4_cpp_reg[k] <= {s3_cir[k[1]*16+:16], 16'd0} - {16'd0, s3_cir[k[1]*16+:16]};
        s4_epp_reg[k] <= {s3_eir[k[1]*16+:16], 16'd0} - {16'd0, s3_eir[k[1]*16+:16]};
      end
    end
  end

  // stage 4, middle sum of the products shifted down by 16, one level of carry-save adders and a
  // carry-select add
  function [40:0] mid_sum;
    input [31:0] a;
    input [31:0] b;
    input [15:0] c;
    reg [33:0] sum_word;
    reg [33:0] carry_word;
    begin
      sum_word = {2'd0, a ^ b ^ {16'd0, c}};
      carry_word = {1'b0, (a & b) | (a & {16'd0, c}) | (b & {16'd0, c}), 1'b0};
      mid_sum = add_select({6'd0, sum_word}, {6'd0, carry_word}, 1'b0);
    end
  endfunction

  wire [40:0] s4_cmid = mid_sum(s4_cpp_reg[1], s4_cpp_reg[2], s4_cpp_reg[0][31:16]);
  wire [40:0] s4_emid = mid_sum(s4_epp_reg[1], s4_epp_reg[2], s4_epp_reg[0][31:16]);
  wire unused_mid = &{1'b0, s4_cmid[40:34], s4_emid[40:34]};
  reg [WORD_W-1:0] s5_word_reg;
  reg [63:0] s5_now_reg;
  reg [LW-1:0] s5_len_reg;
  reg s5_dei_reg;
  reg [33:0] s5_cmid_reg;
  reg [33:0] s5_emid_reg;
  reg [31:0] s5_chigh_reg;
  reg [31:0] s5_ehigh_reg;

  always @(posedge clk) begin
    s5_word_reg  <= s4_word_reg;
    s5_now_reg   <= s4_now_reg;
    s5_len_reg   <= s4_len_reg;
    s5_dei_reg   <= s4_dei_reg;
    s5_cmid_reg  <= s4_cmid[33:0];
    s5_emid_reg  <= s4_emid[33:0];
    s5_chigh_reg <= s4_cpp_reg[3];
    s5_ehigh_reg <= s4_epp_reg[3];
  end

  // stage 5, tokens earned in 1/256 bytes, saturated at 32 bits
  wire [32:0] s5_csum = {1'b0, s5_chigh_reg} + {15'd0, s5_cmid_reg[33:16]};
  wire [32:0] s5_esum = {1'b0, s5_ehigh_reg} + {15'd0, s5_emid_reg[33:16]};

  reg [WORD_W-1:0] s6_word_reg;
  reg [63:0] s6_now_reg;
  reg [LW-1:0] s6_len_reg;
  reg s6_dei_reg;
  reg [31:0] s6_cearn_reg;
  reg [31:0] s6_eearn_reg;

  always @(posedge clk) begin
    s6_word_reg  <= s5_word_reg;
    s6_now_reg   <= s5_now_reg;
    s6_len_reg   <= s5_len_reg;
    s6_dei_reg   <= s5_dei_reg;
    s6_cearn_reg <= (s5_csum[32:16] != 17'd0) ? 32'hffff_ffff : {s5_csum[15:0], s5_cmid_reg[15:0]};
    s6_eearn_reg <= (s5_esum[32:16] != 17'd0) ? 32'hffff_ffff : {s5_esum[15:0], s5_emid_reg[15:0]};
  end

  // stage 6, buckets plus tokens earned
  wire [40:0] s6_cfull = add_select({8'd0, s6_word_reg[W_C+:32]}, {8'd0, s6_cearn_reg}, 1'b0);
  wire [40:0] s6_efull = add_select({8'd0, s6_word_reg[W_E+:32]}, {8'd0, s6_eearn_reg}, 1'b0);
  wire unused_full = &{1'b0, s6_cfull[40:33], s6_efull[40:33]};

  reg [WORD_W-1:0] s7_word_reg;
  reg [63:0] s7_now_reg;
  reg [LW-1:0] s7_len_reg;
  reg s7_dei_reg;
  reg [32:0] s7_cfull_reg;
  reg [32:0] s7_efull_reg;

  always @(posedge clk) begin
    s7_word_reg  <= s6_word_reg;
    s7_now_reg   <= s6_now_reg;
    s7_len_reg   <= s6_len_reg;
    s7_dei_reg   <= s6_dei_reg;
    s7_cfull_reg <= s6_cfull[32:0];
    s7_efull_reg <= s6_efull[32:0];
  end

  // stage 7, committed bucket capped, overflow for coupling
  wire [32:0] s7_cbs = {1'b0, s7_word_reg[`ALK_MTE_CBS], 8'd0};
  wire s7_over = s7_cfull_reg > s7_cbs;

  // the excess bucket with the overflow coupled in, E + ee + C + ec - CBS, from one level of
  // carry-save adders and one add beside the compare
  wire [33:0] s7_couple_a = {1'b0, s7_efull_reg};
  wire [33:0] s7_couple_b = {1'b0, s7_cfull_reg};
  wire [33:0] s7_couple_c = ~{1'b0, s7_cbs};
  wire [33:0] s7_couple_sum = s7_couple_a ^ s7_couple_b ^ s7_couple_c;
  wire [33:0] s7_couple_carry = {
    (s7_couple_a[32:0] & s7_couple_b[32:0]) | (s7_couple_a[32:0] & s7_couple_c[32:0]) |
        (s7_couple_b[32:0] & s7_couple_c[32:0]),
    1'b0
  };
  wire [40:0] s7_coupled_total = add_select({6'd0, s7_couple_sum}, {6'd0, s7_couple_carry}, 1'b1);
  wire [33:0] s7_coupled = s7_coupled_total[33:0];
  wire unused_coupled = &{1'b0, s7_coupled_total[40:34]};

  reg [WORD_W-1:0] s8_word_reg;
  reg [63:0] s8_now_reg;
  reg [LW-1:0] s8_len_reg;
  reg s8_dei_reg;
  reg [31:0] s8_c_reg;
  reg [32:0] s8_efull_reg;
  reg [33:0] s8_coupled_reg;
  reg s8_couple_reg;

  always @(posedge clk) begin
    s8_word_reg    <= s7_word_reg;
    s8_now_reg     <= s7_now_reg;
    s8_len_reg     <= s7_len_reg;
    s8_dei_reg     <= s7_dei_reg;
    s8_c_reg       <= s7_over ? s7_cbs[31:0] : s7_cfull_reg[31:0];
    s8_efull_reg   <= s7_efull_reg;
    s8_coupled_reg <= s7_coupled;
    s8_couple_reg  <= s7_over && s7_word_reg[`ALK_MTE_CF];
  end

  // stage 8, excess bucket with the coupled overflow
  reg [WORD_W-1:0] s9_word_reg;
  reg [63:0] s9_now_reg;
  reg [LW-1:0] s9_len_reg;
  reg s9_dei_reg;
  reg [31:0] s9_c_reg;
  reg [33:0] s9_efull_reg;

  always @(posedge clk) begin
    s9_word_reg  <= s8_word_reg;
    s9_now_reg   <= s8_now_reg;
    s9_len_reg   <= s8_len_reg;
    s9_dei_reg   <= s8_dei_reg;
    s9_c_reg     <= s8_c_reg;
    s9_efull_reg <= s8_couple_reg ? s8_coupled_reg : {1'b0, s8_efull_reg};
  end

  // stage 9, excess bucket capped
  wire [33:0] s9_ebs = {2'd0, s9_word_reg[`ALK_MTE_EBS], 8'd0};

  reg [WORD_W-1:0] s10_word_reg;
  reg [63:0] s10_now_reg;
  // kept apart from the equal length field of the tail, whose fan-out it would otherwise share
  (* keep *) reg [LW-1:0] s10_len_reg;
  reg s10_dei_reg;
  reg [31:0] s10_c_reg;
  reg [31:0] s10_e_reg;

  always @(posedge clk) begin
    s10_word_reg <= s9_word_reg;
    s10_now_reg  <= s9_now_reg;
    s10_len_reg  <= s9_len_reg;
    s10_dei_reg  <= s9_dei_reg;
    s10_c_reg    <= s9_c_reg;
    s10_e_reg    <= (s9_efull_reg > s9_ebs) ? s9_ebs[31:0] : s9_efull_reg[31:0];
  end

  // stage 10, color
  wire [31:0] s10_need = {13'd0, s10_len_reg, 8'd0};
  wire s10_valid = s10_word_reg[`ALK_MTE_VALID];
  wire s10_in_yellow = s10_word_reg[`ALK_MTE_COLOR_AWARE] && s10_dei_reg;
  reg [1:0] s10_color;

  always @(*) begin
    if (!s10_valid) begin
      s10_color = `ALK_COLOR_GREEN;
    end else if (s10_word_reg[`ALK_MTE_MAFR]) begin
      s10_color = `ALK_COLOR_RED;
    end else if (!s10_in_yellow && (s10_c_reg >= s10_need)) begin
      s10_color = `ALK_COLOR_GREEN;
    end else if (s10_e_reg >= s10_need) begin
      s10_color = `ALK_COLOR_YELLOW;
    end else begin
      s10_color = `ALK_COLOR_RED;
    end
  end

  reg [WORD_W-1:0] s11_word_reg;
  reg [63:0] s11_now_reg;
  reg [31:0] s11_c_reg;
  reg [31:0] s11_e_reg;
  reg [1:0] s11_color_reg;

  always @(posedge clk) begin
    s11_word_reg  <= s10_word_reg;
    s11_now_reg   <= s10_now_reg;
    s11_c_reg     <= (s10_color == `ALK_COLOR_GREEN) ? s10_c_reg - s10_need : s10_c_reg;
    s11_e_reg     <= (s10_color == `ALK_COLOR_YELLOW) ? s10_e_reg - s10_need : s10_e_reg;
    s11_color_reg <= s10_color;
  end

  assign result_word  = s11_word_reg;
  assign result_now   = s11_now_reg;
  assign result_c     = s11_c_reg;
  assign result_e     = s11_e_reg;
  assign result_color = s11_color_reg;

endmodule
