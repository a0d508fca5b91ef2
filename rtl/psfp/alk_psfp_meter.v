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
    output wire                                 hold_next,
    output wire [               `ALK_MTR_W-1:0] hold_meter,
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

  wire [WORD_W-1:0] s11_word;
  wire [63:0] s11_now;
  wire [31:0] s11_c;
  wire [31:0] s11_e;
  wire [1:0] s11_color;

  // stages 2 to 11, tokens earned, buckets and color
  alk_psfp_meter_calc u_calc (
      .clk         (clk),
      .read_word   (ram_rdata),
      .read_now    (s1_now),
      .read_len    (s1_len_reg),
      .read_dei    (s1_dei_reg),
      .result_word (s11_word),
      .result_now  (s11_now),
      .result_c    (s11_c),
      .result_e    (s11_e),
      .result_color(s11_color)
  );

  assign frame_color = s11_color;
  assign frame_drop_yellow = s11_word[`ALK_MTE_DROP_YELLOW];

  // stage 11, write back of a frame that reached the meter, in an odd cycle
  assign wb_valid = stage_metered_reg[DEPTH-2] && frame_reach && s11_word[`ALK_MTE_VALID];
  assign wb_meter = stage_meter_reg[DEPTH-2];

  always @(*) begin
    wb_word             = s11_word;
    wb_word[W_C+:32]    = s11_c;
    wb_word[W_E+:32]    = s11_e;
    wb_word[W_LAST+:64] = s11_now;
    if ((s11_color == `ALK_COLOR_RED) && s11_word[`ALK_MTE_MAFR_EN]) begin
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

  // A write to a meter with a frame in flight waits for that frame's write back, and only the
  // frames of its own meter are held off meanwhile. Once it can go, every metered frame is held
  // off for one grant, so that it finds a free even cycle.
  wire [MW-1:0] next_meter = (tbl_state_reg == T_IDLE) ? tbl_cmd_index[MW-1:0] : tbl_meter;
  wire next_write = (tbl_state_reg == T_IDLE) ? (tbl_cmd_op == `ALK_TBL_OP_WRITE) : tbl_write;
  wire tbl_meter_leaves = stage_metered_reg[DEPTH-1] && (stage_meter_reg[DEPTH-1] == tbl_meter);
  wire next_meter_leaves = (stage_metered_reg[DEPTH-1] && (stage_meter_reg[DEPTH-1] == next_meter)) ||
      (stage_metered_reg[DEPTH-2] && (stage_meter_reg[DEPTH-2] == next_meter));
  wire tbl_wait_busy = tbl_write && busy_reg[tbl_meter] && !tbl_meter_leaves;
  wire tbl_wait_next = ((tbl_state_reg == T_WAIT) && !tbl_go) ||
      ((tbl_state_reg == T_IDLE) && tbl_cmd_valid && for_meter && tbl_accept);
  wire tbl_wait_busy_next = next_write && busy_reg[next_meter] && !next_meter_leaves;

  // a grant reads its meter in the next cycle, so the busy flags are those of that cycle
  assign grant_ok = phase_reg && !sweep_active && !((tbl_state_reg == T_WAIT) && !tbl_wait_busy);

  // the same for the next cycle, for requests formed a cycle ahead
  assign grant_ok_next = !phase_reg && !sweep_active && !(tbl_wait_next && !tbl_wait_busy_next);
  assign hold_next = tbl_wait_next && next_write;
  assign hold_meter = next_meter;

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
