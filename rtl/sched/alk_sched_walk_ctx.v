`include "alk_defs.vh"
`include "alk_sched.vh"

module alk_sched_walk_ctx #(
    parameter NUM_PORTS   = 16,
    parameter FIFO_ADDR_W = `ALK_SCHED_FIFO_ADDR_W
) (
    input  wire                                                                          clk,
    input  wire                                                                          rst,
    input  wire                                                                          flush,
    input  wire                                                                          abandon,
    input  wire [                                                      `ALK_STIME_W-1:0] view_time,
    input  wire [                                                      `ALK_EPOCH_W-1:0] view_epoch,
    input  wire                                                                          take,
    output wire                                                                          take_ready,
    input  wire [                                                      `ALK_STIME_W-1:0] take_start,
    input  wire [                                                      `ALK_STIME_W-1:0] take_end,
    input  wire [                                                      `ALK_STIME_W-1:0] take_from,
    input  wire                                                                          take_bank,
    input  wire [                                                        `ALK_LEN_W-1:0] take_len,
    input  wire                                                                          take_idle,
    input  wire [                                                      `ALK_EPOCH_W-1:0] take_epoch,
    input  wire                                                                          cut_valid,
    input  wire [                                                      `ALK_STIME_W-1:0] cut_end,
    output wire                                                                          read_req,
    output wire                                                                          read_bank,
    output wire [                                                `ALK_SCHED_INDEX_W-1:0] read_index,
    input  wire                                                                          read_grant,
    input  wire [                       `ALK_RSV_PAIR_LSB+NUM_PORTS*`ALK_RSV_PAIR_W-1:0] read_data,
    input  wire                                                                          pop,
    output wire                                                                          head_valid,
    output wire [`ALK_STIME_W+NUM_PORTS*`ALK_RSV_PAIR_W+`ALK_NUM_CLASSES+`ALK_EPOCH_W:0] head,
    output wire                                                                          busy,
    output wire [                                                      `ALK_EPOCH_W-1:0] epoch,
    output wire                                                                          skipping
);

  localparam N = NUM_PORTS;
  localparam NC = `ALK_NUM_CLASSES;
  localparam RW = `ALK_RSV_PAIR_W;
  localparam LSB = `ALK_RSV_PAIR_LSB;
  localparam PAIRS_W = N * RW;
  localparam TW = `ALK_STIME_W;
  localparam HW = TW / 2;
  localparam EPW = `ALK_EPOCH_W;
  localparam LW = `ALK_LEN_W;
  localparam IW = `ALK_SCHED_INDEX_W;

  // offsets into the cycle: 33 bits cover any offset inside a cycle, and the running sum keeps
  // 34 bits and a sticky overflow
  localparam OW = HW + 1;
  localparam SW = HW + 2;
  localparam LOW_W = SW / 2;
  localparam QW = HW / 2;

  // record: {epoch, valid, classes, pairs, start}
  localparam REC_W = TW + PAIRS_W + NC + 1 + EPW;

  localparam [3:0] W_IDLE = 4'd0;
  localparam [3:0] W_READ = 4'd1;
  localparam [3:0] W_DATA = 4'd2;
  localparam [3:0] W_SUM = 4'd3;
  localparam [3:0] W_CMP = 4'd4;
  localparam [3:0] W_DECIDE = 4'd5;
  localparam [3:0] W_VIEW = 4'd6;
  localparam [3:0] W_PUSH = 4'd7;
  localparam [3:0] W_REL_LO = 4'd8;
  localparam [3:0] W_REL_HI = 4'd9;
  localparam [3:0] W_SKIP = 4'd10;
  localparam [3:0] W_BASE_LO = 4'd11;
  localparam [3:0] W_BASE_HI = 4'd12;

  reg [3:0] state_reg;
  reg busy_reg;
  reg [TW-1:0] start_reg;
  reg [TW-1:0] end_reg;
  reg [TW-1:0] from_reg;
  reg bank_reg;
  reg [LW-1:0] len_reg;
  reg idle_reg;
  reg [EPW-1:0] epoch_reg;
  reg [LW-1:0] index_reg;
  reg [TW-1:0] wstart_reg;
  reg [HW-1:0] wend_lo_reg;
  reg wend_carry_reg;
  reg [HW-1:0] wend_hi_reg;
  reg [HW-1:0] wstart_hi_plus_reg;
  reg [PAIRS_W-1:0] pairs_reg;
  reg [NC-1:0] classes_reg;
  reg last_reg;
  reg [TW-1:0] rec_start_reg;

  // split compares: high-half greater or equal, then the low half
  reg start_hi_gt_reg;
  reg start_hi_eq_reg;
  reg start_lo_ge_reg;
  reg from_hi_lt_reg;
  reg from_hi_eq_reg;
  reg from_lo_lt_reg;
  reg end_hi_lt_reg;
  reg end_hi_eq_reg;
  reg end_lo_le_reg;
  reg view_hi_lt_reg;
  reg view_hi_eq_reg;
  reg view_lo_le_reg;
  reg start_done_reg;
  reg before_from_reg;

  // skip to the window in force at from: read, register, running sum, compare
  reg [HW-1:0] rel_lo_reg;
  reg rel_borrow_reg;
  reg rel_hi_lt_reg;
  reg rel_hi_eq_reg;
  reg [HW-1:0] start_hi_plus_reg;
  reg [OW-1:0] rel_reg;
  reg skip_more_reg;
  reg skip_done_reg;
  reg data_valid_reg;
  reg [LW-1:0] data_index_reg;
  reg dur_valid_reg;
  reg [LW-1:0] dur_index_reg;
  reg [HW-1:0] dur_reg;
  reg sum_valid_reg;
  reg [LW-1:0] sum_index_reg;
  reg [SW-1:0] sum_reg;
  reg sum_over_reg;
  reg [SW-1:0] before_reg;
  reg [LW-1:0] hit_index_reg;
  reg [SW-1:0] hit_before_reg;
  reg base_carry_reg;
  reg [HW-1:0] base_low_reg;
  reg base_part0_reg;
  reg [QW:0] base_part1_reg;
  reg [QW:0] base_part1_plus_reg;
  reg [HW-1:0] base_high_reg;
  reg [HW-1:0] base_high_plus_reg;

  wire [TW-1:0] wend = {wend_hi_reg, wend_lo_reg};
  wire end_le_from = end_hi_lt_reg || (end_hi_eq_reg && end_lo_le_reg);
  wire in_view = view_hi_lt_reg || (view_hi_eq_reg && view_lo_le_reg) || (epoch_reg != view_epoch);
  wire fifo_ready;
  wire push = (state_reg == W_PUSH) && in_view && fifo_ready && !abandon && !flush;
  wire [LW-1:0] next_index = index_reg + 1'b1;
  wire [HW-1:0] rdata_duration = read_data[`ALK_RSV_DURATION];
  wire skip_issue = (state_reg == W_SKIP) && skip_more_reg;
  // running sum in two halves, the upper one formed for both carries beside the lower
  wire [LOW_W:0] sum_low = {1'b0, sum_reg[LOW_W-1:0]} + {1'b0, dur_reg[LOW_W-1:0]};
  wire [SW-LOW_W:0] sum_high_0 = {1'b0, sum_reg[SW-1:LOW_W]} +
      {{(SW - HW + 1) {1'b0}}, dur_reg[HW-1:LOW_W]};
  wire [SW-LOW_W:0] sum_high_1 = {1'b0, sum_reg[SW-1:LOW_W]} +
      {{(SW - HW + 1) {1'b0}}, dur_reg[HW-1:LOW_W]} + 1'b1;
  wire [SW-LOW_W-1:0] sum_high = sum_low[LOW_W] ? sum_high_1[SW-LOW_W-1:0] : sum_high_0[SW-LOW_W-1:0];
  wire sum_high_carry = sum_low[LOW_W] ? sum_high_1[SW-LOW_W] : sum_high_0[SW-LOW_W];
  wire sum_past_from = sum_over_reg || (sum_reg > {1'b0, rel_reg});
  wire sum_last = (sum_index_reg + 1'b1) == len_reg;
  wire last_read = next_index == len_reg;
  wire hit = (state_reg == W_SKIP) && sum_valid_reg && !skip_done_reg && (sum_past_from || sum_last);

  assign take_ready = (state_reg == W_IDLE);
  assign read_req = ((state_reg == W_READ) && !idle_reg) || skip_issue;
  assign read_bank = bank_reg;
  assign read_index = index_reg[IW-1:0];
  assign busy = busy_reg;
  assign epoch = epoch_reg;
  assign skipping   = (state_reg == W_REL_LO) || (state_reg == W_REL_HI) || (state_reg == W_SKIP) ||
      (state_reg == W_BASE_LO) || (state_reg == W_BASE_HI);

  always @(posedge clk) begin
    if (rst || flush) begin
      state_reg <= W_IDLE;
      busy_reg  <= 1'b0;
    end else if (abandon) begin
      state_reg <= W_IDLE;
    end else begin
      if (take) begin
        busy_reg <= 1'b1;
      end
      case (state_reg)
        W_IDLE: begin
          if (take) begin
            state_reg <= (take_idle || (take_len == {LW{1'b0}})) ? W_READ : W_REL_LO;
          end
        end
        W_REL_LO: state_reg <= W_REL_HI;

        // a from at the cycle start needs no skip
        W_REL_HI: begin
          state_reg <= (rel_hi_eq_reg && !rel_borrow_reg && rel_lo_reg == {HW{1'b0}}) ? W_READ : W_SKIP;
        end
        W_SKIP: begin
          if (skip_done_reg && !sum_valid_reg && !dur_valid_reg && !data_valid_reg) begin
            state_reg <= W_BASE_LO;
          end
        end
        W_BASE_LO: state_reg <= W_BASE_HI;
        W_BASE_HI: state_reg <= W_READ;
        W_READ: begin
          if (idle_reg || read_grant) begin
            state_reg <= W_DATA;
          end
        end
        W_DATA: state_reg <= W_SUM;
        W_SUM: state_reg <= W_CMP;
        W_CMP: state_reg <= W_DECIDE;
        W_DECIDE: begin
          if (start_done_reg) begin
            state_reg <= W_IDLE;
          end else if (!last_reg && end_le_from) begin
            state_reg <= W_READ;
          end else begin
            state_reg <= W_VIEW;
          end
        end
        W_VIEW: state_reg <= W_PUSH;
        default: begin
          if (push) begin
            state_reg <= last_reg ? W_IDLE : W_READ;
          end else begin
            state_reg <= W_VIEW;
          end
        end
      endcase
    end
  end

  // skip pipeline valids
  always @(posedge clk) begin
    if (rst || flush) begin
      skip_done_reg  <= 1'b0;
      skip_more_reg  <= 1'b0;
      data_valid_reg <= 1'b0;
      dur_valid_reg  <= 1'b0;
      sum_valid_reg  <= 1'b0;
    end else begin
      // an abandoned skip leaves nothing in the pipeline for the next one
      data_valid_reg <= skip_issue && read_grant && !abandon;
      dur_valid_reg  <= data_valid_reg && !abandon && (state_reg != W_IDLE);
      sum_valid_reg  <= dur_valid_reg && !abandon && (state_reg != W_IDLE);
      if (state_reg == W_IDLE) begin
        skip_done_reg <= 1'b0;
      end else if (hit) begin
        skip_done_reg <= 1'b1;
      end

      // the request is a register, so the table sees it early in the cycle
      if (state_reg == W_REL_HI) begin
        skip_more_reg <= 1'b1;
      end else if (hit) begin
        skip_more_reg <= 1'b0;
      end else if (skip_issue && read_grant) begin
        skip_more_reg <= !last_read;
      end
    end
  end

  // skip pipeline data
  always @(posedge clk) begin
    data_index_reg <= index_reg;
    dur_index_reg  <= data_index_reg;
    sum_index_reg  <= dur_index_reg;
    dur_reg        <= rdata_duration;
    if (state_reg == W_REL_HI) begin
      sum_reg      <= {SW{1'b0}};
      sum_over_reg <= 1'b0;
      before_reg   <= {SW{1'b0}};
    end else if (dur_valid_reg) begin
      sum_reg      <= {sum_high, sum_low[LOW_W-1:0]};
      sum_over_reg <= sum_over_reg || sum_high_carry;
      before_reg   <= sum_reg;
    end
    if (hit) begin
      hit_index_reg  <= sum_index_reg;
      hit_before_reg <= before_reg;
    end

    // Start of the window found, in 16-bit parts with and without a carry in, then selected. The
    // registers take no enable, because the inputs hold from the hit until W_BASE_HI reads them.
    {base_part0_reg, base_low_reg[QW-1:0]} <= {1'b0, start_reg[QW-1:0]} + {1'b0, hit_before_reg[QW-1:0]};
    base_part1_reg <= {1'b0, start_reg[HW-1:QW]} + {1'b0, hit_before_reg[HW-1:QW]};
    base_part1_plus_reg <= {1'b0, start_reg[HW-1:QW]} + {1'b0, hit_before_reg[HW-1:QW]} + 1'b1;
    base_high_reg <= start_reg[TW-1:HW] + {{(HW - 2) {1'b0}}, hit_before_reg[SW-1:HW]};
    base_high_plus_reg <= start_reg[TW-1:HW] + {{(HW - 2) {1'b0}}, hit_before_reg[SW-1:HW]} + 1'b1;
    {base_carry_reg, base_low_reg[HW-1:QW]} <= base_part0_reg ? base_part1_plus_reg : base_part1_reg;
  end

  always @(posedge clk) begin
    if (cut_valid && state_reg != W_IDLE) begin
      end_reg <= cut_end;
    end
    case (state_reg)
      W_IDLE: begin
        if (take) begin
          start_reg  <= take_start;
          end_reg    <= take_end;
          from_reg   <= take_from;
          bank_reg   <= take_bank;
          len_reg    <= take_len;
          idle_reg   <= take_idle || (take_len == {LW{1'b0}});
          epoch_reg  <= take_epoch;
          index_reg  <= {LW{1'b0}};
          wstart_reg <= take_start;
        end
      end

      // offset of from into the cycle, saturated past 33 bits and zero before the start
      W_REL_LO: begin
        {rel_borrow_reg, rel_lo_reg} <= {1'b0, from_reg[HW-1:0]} - {1'b0, start_reg[HW-1:0]};
        rel_hi_lt_reg <= from_reg[TW-1:HW] < start_reg[TW-1:HW];
        rel_hi_eq_reg <= from_reg[TW-1:HW] == start_reg[TW-1:HW];
        start_hi_plus_reg <= start_reg[TW-1:HW] + 1'b1;
      end
      W_REL_HI: begin
        if (rel_hi_lt_reg) begin
          rel_reg <= {OW{1'b0}};
        end else if (rel_hi_eq_reg) begin
          rel_reg <= rel_borrow_reg ? {OW{1'b0}} : {1'b0, rel_lo_reg};
        end else if (from_reg[TW-1:HW] == start_hi_plus_reg) begin
          rel_reg <= {!rel_borrow_reg, rel_lo_reg};
        end else begin
          rel_reg <= {OW{1'b1}};
        end
      end

      // the skip counts its reads in index_reg, which the hit then reloads
      W_SKIP: begin
        if (skip_issue && read_grant) begin
          index_reg <= next_index;
        end
      end
      W_BASE_LO: begin
        index_reg <= hit_index_reg;
      end
      W_BASE_HI: begin
        wstart_reg <= {base_carry_reg ? base_high_plus_reg : base_high_reg, base_low_reg};
      end

      W_READ: begin
        start_hi_gt_reg <= wstart_reg[TW-1:HW] > end_reg[TW-1:HW];
        start_hi_eq_reg <= wstart_reg[TW-1:HW] == end_reg[TW-1:HW];
        start_lo_ge_reg <= wstart_reg[HW-1:0] >= end_reg[HW-1:0];
        from_hi_lt_reg <= wstart_reg[TW-1:HW] < from_reg[TW-1:HW];
        from_hi_eq_reg <= wstart_reg[TW-1:HW] == from_reg[TW-1:HW];
        from_lo_lt_reg <= wstart_reg[HW-1:0] < from_reg[HW-1:0];
        wstart_hi_plus_reg <= wstart_reg[TW-1:HW] + 1'b1;
      end
      W_DATA: begin
        if (idle_reg) begin
          pairs_reg <= {PAIRS_W{1'b0}};
          classes_reg <= {NC{1'b0}};
          {wend_carry_reg, wend_lo_reg} <= {1'b0, wstart_reg[HW-1:0]};
        end else begin
          pairs_reg <= read_data[LSB+:PAIRS_W];
          classes_reg <= read_data[`ALK_RSV_CLASSES];
          {wend_carry_reg, wend_lo_reg} <= {1'b0, wstart_reg[HW-1:0]} + {1'b0, rdata_duration};
        end
        last_reg        <= idle_reg || (next_index == len_reg);
        start_done_reg  <= start_hi_gt_reg || (start_hi_eq_reg && start_lo_ge_reg);
        before_from_reg <= from_hi_lt_reg || (from_hi_eq_reg && from_lo_lt_reg);
      end
      W_SUM: begin
        wend_hi_reg <= wend_carry_reg ? wstart_hi_plus_reg : wstart_reg[TW-1:HW];
      end
      W_CMP: begin
        end_hi_lt_reg <= wend_hi_reg < from_reg[TW-1:HW];
        end_hi_eq_reg <= wend_hi_reg == from_reg[TW-1:HW];
        end_lo_le_reg <= wend_lo_reg <= from_reg[HW-1:0];
      end
      W_DECIDE: begin
        rec_start_reg <= before_from_reg ? from_reg : wstart_reg;
        if (!start_done_reg && !last_reg && end_le_from) begin
          index_reg  <= next_index;
          wstart_reg <= wend;
        end
      end
      W_VIEW: begin
        view_hi_lt_reg <= rec_start_reg[TW-1:HW] < view_time[TW-1:HW];
        view_hi_eq_reg <= rec_start_reg[TW-1:HW] == view_time[TW-1:HW];
        view_lo_le_reg <= rec_start_reg[HW-1:0] <= view_time[HW-1:0];
      end
      W_PUSH: begin
        if (push && !last_reg) begin
          index_reg  <= next_index;
          wstart_reg <= wend;
        end
      end
      default: begin
      end
    endcase
  end

  // window records, oldest first
  wire [    REC_W-1:0] rec_in = {epoch_reg, !idle_reg, classes_reg, pairs_reg, rec_start_reg};
  wire [FIFO_ADDR_W:0] fill;
  wire                 unused_fill = &{1'b0, fill};

  alk_fifo #(
      .WIDTH (REC_W),
      .ADDR_W(FIFO_ADDR_W)
  ) u_records (
      .clk     (clk),
      .rst     (rst || flush),
      .wr_valid(push),
      .wr_ready(fifo_ready),
      .wr_data (rec_in),
      .rd_valid(head_valid),
      .rd_ready(pop),
      .rd_data (head),
      .count   (fill)
  );

endmodule
