`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_meter (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire                                 sweep_active,
    input  wire [               `ALK_MTR_W-1:0] sweep_index,
    input  wire [                         15:0] sched_now_lo,
    input  wire                                 step_apply,
    input  wire [                         15:0] step_offset_lo,
    output wire                                 grant_ok,
    output wire                                 grant_ok_next,
    output wire [          `ALK_MTR_METERS-1:0] busy,
    output wire [           `ALK_MTR_DEPTH-1:0] stage_metered,
    output wire [`ALK_MTR_DEPTH*`ALK_MTR_W-1:0] stage_meters,
    input  wire                                 frame_valid,
    input  wire                                 frame_metered,
    input  wire [               `ALK_MTR_W-1:0] frame_meter,
    input  wire [               `ALK_LEN_W-1:0] frame_len,
    input  wire                                 frame_dei,
    input  wire                                 frame_reach,
    output wire [                          1:0] frame_color,
    output wire                                 frame_drop_yellow,
    input  wire                                 tbl_cmd_valid,
    input  wire [            `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [            `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [         `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input  wire [          `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    output wire                                 tbl_done,
    output wire [            `ALK_TBL_ST_W-1:0] tbl_status,
    output wire [         `ALK_TBL_INDEX_W-1:0] tbl_index,
    output wire [          `ALK_TBL_DATA_W-1:0] tbl_rdata
);

  localparam MW = `ALK_MTR_W;
  localparam MN = `ALK_MTR_METERS;
  localparam CFG_W = `ALK_MTE_W;
  localparam WORD_W = CFG_W + 32 + 32 + 64;
  localparam LW = `ALK_LEN_W;
  localparam DEPTH = `ALK_MTR_DEPTH;

  // RAM word: configuration, committed and excess buckets, time of last update
  localparam W_C = CFG_W;
  localparam W_E = CFG_W + 32;
  localparam W_LAST = CFG_W + 64;

  // meter time
  // The time follows sched_now cycle by cycle but leaves out the jump of a step, so a step
  // neither mints nor destroys tokens. Only the low 16 bits are needed for one cycle's advance.
  // The value to subtract is formed a cycle ahead, and the difference of the two registers is
  // added to the new time, so only a 16-bit add follows the input. The carry out of the low
  // half is that add's own, corrected where the time and the low half lie on different sides
  // of the value subtracted, which a compare beside the add tells. The inputs are taken through
  // registers first, so the meter time runs a cycle behind sched_now.
  reg  [15:0] now_in_reg;
  reg         apply_in_reg;
  reg  [15:0] offset_in_reg;
  reg  [31:0] mtime_lo_reg;
  reg  [31:0] mtime_hi_reg;
  reg  [31:0] mtime_hi_next_reg;
  reg  [15:0] sched_sub_reg;
  wire [15:0] mtime_gap = mtime_lo_reg[15:0] - sched_sub_reg;
  wire [16:0] mtime_lo_sum = {1'b0, now_in_reg} + {1'b0, mtime_gap};
  wire [15:0] mtime_lo_new = mtime_lo_sum[15:0];
  wire        now_below = now_in_reg < sched_sub_reg;
  wire        lo_below = mtime_lo_reg[15:0] < sched_sub_reg;
  wire        mtime_carry = (now_below == lo_below) ? mtime_lo_sum[16] : now_below;
  wire [15:0] mtime_upper = mtime_lo_reg[31:16];
  wire        mtime_wrap = mtime_carry && (mtime_upper == 16'hffff);

  always @(posedge clk) begin
    now_in_reg    <= sched_now_lo;
    offset_in_reg <= step_offset_lo;
  end

  always @(posedge clk) begin
    if (rst) begin
      apply_in_reg      <= 1'b0;
      mtime_lo_reg      <= 32'd0;
      mtime_hi_reg      <= 32'd0;
      mtime_hi_next_reg <= 32'd1;
      sched_sub_reg     <= sched_now_lo;
    end else begin
      apply_in_reg  <= step_apply;
      mtime_lo_reg  <= {mtime_carry ? mtime_upper + 16'd1 : mtime_upper, mtime_lo_new};
      sched_sub_reg <= now_in_reg + (apply_in_reg ? offset_in_reg : 16'd0);
      if (mtime_wrap) begin
        mtime_hi_reg      <= mtime_hi_next_reg;
        mtime_hi_next_reg <= mtime_hi_next_reg + 1'b1;
      end
    end
  end

  wire [63:0] mtime = {mtime_hi_reg, mtime_lo_reg};

  // ram phase: frames read in even cycles and write back in odd ones
  reg phase_reg;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
    end
  end

  // table access
  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_WAIT = 3'd1;
  localparam [2:0] T_DATA = 3'd2;
  localparam [2:0] T_ANSWER = 3'd3;

  reg [2:0] tbl_state_reg;
  reg [`ALK_TBL_OP_W-1:0] tbl_op_reg;
  reg [`ALK_TBL_INDEX_W-1:0] tbl_index_reg;
  reg [CFG_W-1:0] tbl_data_reg;
  reg tbl_done_reg;
  reg [`ALK_TBL_ST_W-1:0] tbl_status_reg;
  reg [`ALK_TBL_DATA_W-1:0] tbl_rdata_reg;
  wire for_meter = tbl_cmd_table == `ALK_TBL_METER;
  wire tbl_index_ok = tbl_cmd_index[`ALK_TBL_INDEX_W-1:MW+1] == {(`ALK_TBL_INDEX_W - MW - 1) {1'b0}};
  wire tbl_is_state = tbl_cmd_index[`ALK_MTR_STATE_INDEX];
  wire tbl_accept = for_meter && tbl_index_ok &&
      ((tbl_cmd_op == `ALK_TBL_OP_READ) || (tbl_cmd_op == `ALK_TBL_OP_WRITE && !tbl_is_state));
  wire [MW-1:0] tbl_meter = tbl_index_reg[MW-1:0];
  wire tbl_write = tbl_op_reg == `ALK_TBL_OP_WRITE;
  reg [MN-1:0] busy_reg;
  wire frame_read = frame_valid && frame_metered;
  wire tbl_go = (tbl_state_reg == T_WAIT) && !phase_reg && !frame_read && !(tbl_write && busy_reg[tbl_meter]);
  wire unused_tbl = &{1'b0, tbl_cmd_data[`ALK_TBL_DATA_W-1:CFG_W]};

  // the table holds off metered frames for one grant so that it finds a free even cycle
  assign grant_ok = phase_reg && !sweep_active && (tbl_state_reg != T_WAIT);

  // the same for the next cycle, for requests formed a cycle ahead
  wire tbl_wait_next = ((tbl_state_reg == T_WAIT) && !tbl_go) ||
      ((tbl_state_reg == T_IDLE) && tbl_cmd_valid && for_meter && tbl_accept);
  assign grant_ok_next = !phase_reg && !sweep_active && !tbl_wait_next;

  // ram
  wire [WORD_W-1:0] ram_rdata;
  reg [WORD_W-1:0] ram_wdata;
  reg [MW-1:0] ram_addr;
  reg ram_en;
  reg ram_we;
  reg [WORD_W-1:0] tbl_word;
  wire wb_valid;
  wire [MW-1:0] wb_meter;
  reg [WORD_W-1:0] wb_word;

  always @(*) begin
    tbl_word             = {WORD_W{1'b0}};
    tbl_word[CFG_W-1:0]  = tbl_data_reg;
    tbl_word[W_C+:32]    = {tbl_data_reg[`ALK_MTE_CBS], 8'd0};
    tbl_word[W_E+:32]    = {tbl_data_reg[`ALK_MTE_EBS], 8'd0};
    tbl_word[W_LAST+:64] = mtime;
  end

  always @(*) begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = frame_meter;
    ram_wdata = wb_word;
    if (sweep_active) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_index;
      ram_wdata = {WORD_W{1'b0}};
    end else if (wb_valid) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = wb_meter;
    end else if (frame_read) begin
      ram_en = 1'b1;
    end else if (tbl_go) begin
      ram_en    = 1'b1;
      ram_we    = tbl_write;
      ram_addr  = tbl_meter;
      ram_wdata = tbl_word;
    end
  end

  alk_ram_sp #(
      .DEPTH (MN),
      .WIDTH (WORD_W),
      .ADDR_W(MW)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // metered flag and meter of every stage
  reg [DEPTH-1:0] stage_metered_reg;
  reg [MW-1:0] stage_meter_reg[0:DEPTH-1];
  integer k;

  always @(posedge clk) begin
    if (rst) begin
      stage_metered_reg <= {DEPTH{1'b0}};
    end else begin
      stage_metered_reg <= {stage_metered_reg[DEPTH-2:0], frame_read};
    end
  end

  always @(posedge clk) begin
    stage_meter_reg[0] <= frame_meter;
    for (k = 1; k < DEPTH; k = k + 1) begin
      stage_meter_reg[k] <= stage_meter_reg[k-1];
    end
  end

  // stage 1, ram data and time difference, low half
  // The meter time runs a cycle late, so its value in stage 1 is that of the read cycle.
  wire [63:0] s1_now = mtime;
  reg [LW-1:0] s1_len_reg;
  reg s1_dei_reg;

  always @(posedge clk) begin
    s1_len_reg <= frame_len;
    s1_dei_reg <= frame_dei;
  end

  wire [31:0] s1_last_lo = ram_rdata[W_LAST+:32];
  wire [31:0] s1_last_hi = ram_rdata[W_LAST+32+:32];

  // The RAM data arrive late in the cycle, so the difference is taken in 16-bit halves and the
  // upper half is formed for both borrows of the lower one.
  wire [16:0] s1_diff_low = {1'b0, s1_now[15:0]} - {1'b0, s1_last_lo[15:0]};
  wire [16:0] s1_diff_high = {1'b0, s1_now[31:16]} - {1'b0, s1_last_lo[31:16]};
  wire [16:0] s1_diff_high_borrow = {1'b0, s1_now[31:16]} - {1'b0, s1_last_lo[31:16]} - 17'd1;
  wire [32:0] s1_diff_lo = {
    s1_diff_low[16] ? s1_diff_high_borrow : s1_diff_high, s1_diff_low[15:0]
  };
  wire [31:0] s1_last_hi_next = s1_last_hi + 1'b1;

  reg [WORD_W-1:0] s2_word_reg;
  reg [63:0] s2_now_reg;
  reg [LW-1:0] s2_len_reg;
  reg s2_dei_reg;
  reg s2_borrow_reg;
  reg s2_hi_same_reg;
  reg s2_hi_next_reg;

  always @(posedge clk) begin
    s2_word_reg    <= ram_rdata;
    s2_now_reg     <= s1_now;
    s2_len_reg     <= s1_len_reg;
    s2_dei_reg     <= s1_dei_reg;
    s2_borrow_reg  <= s1_diff_lo[32];
    s2_hi_same_reg <= s1_now[63:32] == s1_last_hi;
    s2_hi_next_reg <= s1_now[63:32] == s1_last_hi_next;
  end

  // stage 2, elapsed time clamped to 32 bits, and the first parts of the products
  wire s2_small = s2_borrow_reg ? s2_hi_next_reg : s2_hi_same_reg;

  reg [WORD_W-1:0] s3_word_reg;
  reg [63:0] s3_now_reg;
  reg [LW-1:0] s3_len_reg;
  reg s3_dei_reg;
  reg s3_small_reg;

  // products of rate and elapsed time in 16-bit halves, each formed from two 8 by 16 bit parts
  // over stages 2 and 3
  // The parts are taken from the unclamped difference, and stage 3 puts the product of a
  // clamped time, half * 0xffff, in their place, so the clamp costs no cycle. Every product
  // has its own copy of both halves, so no bit drives the rows of more than one product, and
  // the keep attribute stops synthesis from joining the copies again.
  wire [31:0] s1_cir = ram_rdata[`ALK_MTE_CIR];
  wire [31:0] s1_eir = ram_rdata[`ALK_MTE_EIR];
  reg [23:0] s3_cpart_lo_reg[0:3];
  reg [23:0] s3_cpart_hi_reg[0:3];
  reg [23:0] s3_epart_lo_reg[0:3];
  reg [23:0] s3_epart_hi_reg[0:3];
  wire [15:0] s2_crate[0:3];
  wire [15:0] s2_ctime[0:3];
  wire [15:0] s2_erate[0:3];
  wire [15:0] s2_etime[0:3];

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_operand
      (* keep *)reg [15:0] crate_reg;
      (* keep *)reg [15:0] ctime_reg;
      (* keep *)reg [15:0] erate_reg;
      (* keep *)reg [15:0] etime_reg;

      always @(posedge clk) begin
        crate_reg <= s1_cir[(q/2)*16+:16];
        ctime_reg <= s1_diff_lo[(q%2)*16+:16];
        erate_reg <= s1_eir[(q/2)*16+:16];
        etime_reg <= s1_diff_lo[(q%2)*16+:16];
      end

      assign s2_crate[q] = crate_reg;
      assign s2_ctime[q] = ctime_reg;
      assign s2_erate[q] = erate_reg;
      assign s2_etime[q] = etime_reg;
    end
  endgenerate

  always @(posedge clk) begin
    s3_word_reg  <= s2_word_reg;
    s3_now_reg   <= s2_now_reg;
    s3_len_reg   <= s2_len_reg;
    s3_dei_reg   <= s2_dei_reg;
    s3_small_reg <= s2_small;
    for (k = 0; k < 4; k = k + 1) begin
      s3_cpart_lo_reg[k] <= s2_crate[k][7:0] * s2_ctime[k];
      s3_cpart_hi_reg[k] <= s2_crate[k][15:8] * s2_ctime[k];
      s3_epart_lo_reg[k] <= s2_erate[k][7:0] * s2_etime[k];
      s3_epart_hi_reg[k] <= s2_erate[k][15:8] * s2_etime[k];
    end
  end

  // stage 3, products joined, or those of the clamped time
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
        s4_cpp_reg[k] <= {8'd0, s3_cpart_lo_reg[k]} + {s3_cpart_hi_reg[k], 8'd0};
        s4_epp_reg[k] <= {8'd0, s3_epart_lo_reg[k]} + {s3_epart_hi_reg[k], 8'd0};
      end else begin
        s4_cpp_reg[k] <= {s3_cir[k[1]*16+:16], 16'd0} - {16'd0, s3_cir[k[1]*16+:16]};
        s4_epp_reg[k] <= {s3_eir[k[1]*16+:16], 16'd0} - {16'd0, s3_eir[k[1]*16+:16]};
      end
    end
  end

  // stage 4, middle sum of the products shifted down by 16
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
    s5_cmid_reg  <= {2'd0, s4_cpp_reg[1]} + {2'd0, s4_cpp_reg[2]} + {18'd0, s4_cpp_reg[0][31:16]};
    s5_emid_reg  <= {2'd0, s4_epp_reg[1]} + {2'd0, s4_epp_reg[2]} + {18'd0, s4_epp_reg[0][31:16]};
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

  // stage 6, buckets plus tokens earned, the upper halves formed for both carries
  wire [16:0] s6_cfull_low = {1'b0, s6_word_reg[W_C+:16]} + {1'b0, s6_cearn_reg[15:0]};
  wire [16:0] s6_cfull_high = {1'b0, s6_word_reg[W_C+16+:16]} + {1'b0, s6_cearn_reg[31:16]};
  wire [16:0] s6_cfull_high_carry = {1'b0, s6_word_reg[W_C+16+:16]} + {1'b0, s6_cearn_reg[31:16]} + 17'd1;
  wire s6_cfull_carry = s6_cfull_low[16];
  wire [16:0] s6_efull_low = {1'b0, s6_word_reg[W_E+:16]} + {1'b0, s6_eearn_reg[15:0]};
  wire [16:0] s6_efull_high = {1'b0, s6_word_reg[W_E+16+:16]} + {1'b0, s6_eearn_reg[31:16]};
  wire [16:0] s6_efull_high_carry = {1'b0, s6_word_reg[W_E+16+:16]} + {1'b0, s6_eearn_reg[31:16]} + 17'd1;
  wire s6_efull_carry = s6_efull_low[16];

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
    s7_cfull_reg <= {s6_cfull_carry ? s6_cfull_high_carry : s6_cfull_high, s6_cfull_low[15:0]};
    s7_efull_reg <= {s6_efull_carry ? s6_efull_high_carry : s6_efull_high, s6_efull_low[15:0]};
  end

  // stage 7, committed bucket capped, overflow for coupling
  wire [32:0] s7_cbs = {1'b0, s7_word_reg[`ALK_MTE_CBS], 8'd0};
  wire s7_over = s7_cfull_reg > s7_cbs;
  wire [32:0] s7_overflow = s7_cfull_reg - s7_cbs;

  reg [WORD_W-1:0] s8_word_reg;
  reg [63:0] s8_now_reg;
  reg [LW-1:0] s8_len_reg;
  reg s8_dei_reg;
  reg [31:0] s8_c_reg;
  reg [32:0] s8_efull_reg;
  reg [32:0] s8_couple_reg;

  always @(posedge clk) begin
    s8_word_reg   <= s7_word_reg;
    s8_now_reg    <= s7_now_reg;
    s8_len_reg    <= s7_len_reg;
    s8_dei_reg    <= s7_dei_reg;
    s8_c_reg      <= s7_over ? s7_cbs[31:0] : s7_cfull_reg[31:0];
    s8_efull_reg  <= s7_efull_reg;
    s8_couple_reg <= (s7_over && s7_word_reg[`ALK_MTE_CF]) ? s7_overflow : 33'd0;
  end

  // stage 8, excess bucket with the coupled overflow, the upper part formed for both carries
  wire [16:0] s8_elow = {1'b0, s8_efull_reg[15:0]} + {1'b0, s8_couple_reg[15:0]};
  wire [17:0] s8_ehigh = {1'b0, s8_efull_reg[32:16]} + {1'b0, s8_couple_reg[32:16]};
  wire [17:0] s8_ehigh_carry = {1'b0, s8_efull_reg[32:16]} + {1'b0, s8_couple_reg[32:16]} + 18'd1;
  wire s8_carry = s8_elow[16];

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
    s9_efull_reg <= {s8_carry ? s8_ehigh_carry : s8_ehigh, s8_elow[15:0]};
  end

  // stage 9, excess bucket capped
  wire [33:0] s9_ebs = {2'd0, s9_word_reg[`ALK_MTE_EBS], 8'd0};

  reg [WORD_W-1:0] s10_word_reg;
  reg [63:0] s10_now_reg;
  reg [LW-1:0] s10_len_reg;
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

  assign frame_color = s11_color_reg;
  assign frame_drop_yellow = s11_word_reg[`ALK_MTE_DROP_YELLOW];

  // stage 11, write back of a frame that reached the meter, in an odd cycle
  assign wb_valid = stage_metered_reg[DEPTH-2] && frame_reach && s11_word_reg[`ALK_MTE_VALID];
  assign wb_meter = stage_meter_reg[DEPTH-2];

  always @(*) begin
    wb_word             = s11_word_reg;
    wb_word[W_C+:32]    = s11_c_reg;
    wb_word[W_E+:32]    = s11_e_reg;
    wb_word[W_LAST+:64] = s11_now_reg;
    if ((s11_color_reg == `ALK_COLOR_RED) && s11_word_reg[`ALK_MTE_MAFR_EN]) begin
      wb_word[`ALK_MTE_MAFR] = 1'b1;
    end
  end

  // A meter is busy from its read until the cycle after its write back, so the next frame of
  // the same meter reads the written state.
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= {MN{1'b0}};
    end else begin
      if (stage_metered_reg[DEPTH-1]) begin
        busy_reg[stage_meter_reg[DEPTH-1]] <= 1'b0;
      end
      if (frame_read) begin
        busy_reg[frame_meter] <= 1'b1;
      end
    end
  end

  assign busy = busy_reg;

  // the meters in the pipeline are exactly the busy ones, since a meter joins only while not busy
  assign stage_metered = stage_metered_reg;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_stage_meter
      assign stage_meters[g*MW+:MW] = stage_meter_reg[g];
    end
  endgenerate

  // table sequencing
  always @(posedge clk) begin
    if (rst) begin
      tbl_state_reg <= T_IDLE;
      tbl_done_reg  <= 1'b0;
    end else begin
      tbl_done_reg <= 1'b0;
      case (tbl_state_reg)
        T_IDLE: begin
          if (tbl_cmd_valid && for_meter) begin
            if (tbl_accept) begin
              tbl_state_reg <= T_WAIT;
            end else begin
              tbl_done_reg <= 1'b1;
            end
          end
        end
        T_WAIT: begin
          if (tbl_go) begin
            tbl_state_reg <= tbl_write ? T_ANSWER : T_DATA;
          end
        end
        T_DATA: begin
          tbl_state_reg <= T_ANSWER;
        end
        default: begin
          tbl_state_reg <= T_IDLE;
          tbl_done_reg  <= 1'b1;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (tbl_state_reg == T_IDLE && tbl_cmd_valid) begin
      tbl_op_reg     <= tbl_cmd_op;
      tbl_index_reg  <= tbl_cmd_index;
      tbl_data_reg   <= tbl_cmd_data[CFG_W-1:0];
      tbl_status_reg <= tbl_accept ? `ALK_TBL_ST_OK : `ALK_TBL_ST_REFUSED;
      tbl_rdata_reg  <= {`ALK_TBL_DATA_W{1'b0}};
    end
    if (tbl_state_reg == T_WAIT && tbl_go && tbl_write) begin
      tbl_rdata_reg <= {{(`ALK_TBL_DATA_W - CFG_W) {1'b0}}, tbl_data_reg};
    end
    if (tbl_state_reg == T_DATA) begin
      if (tbl_index_reg[`ALK_MTR_STATE_INDEX]) begin
        tbl_rdata_reg <= ram_rdata[WORD_W-1:CFG_W];
      end else begin
        tbl_rdata_reg <= {{(`ALK_TBL_DATA_W - CFG_W) {1'b0}}, ram_rdata[CFG_W-1:0]};
      end
    end
  end

  assign tbl_done   = tbl_done_reg;
  assign tbl_status = tbl_status_reg;
  assign tbl_index  = tbl_index_reg;
  assign tbl_rdata  = tbl_rdata_reg;

endmodule
