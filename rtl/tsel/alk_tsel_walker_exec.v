`include "alk_defs.vh"

module alk_tsel_walker_exec #(
    parameter LOOKAHEAD_NS = 2000,
    parameter ENTRY_W      = 42
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [`ALK_STIME_W-1:0] sched_now,
    input  wire [`ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                    step_pending,
    input  wire [`ALK_STIME_W-1:0] step_at,
    input  wire [`ALK_STIME_W-1:0] step_offset,
    input  wire [`ALK_EPOCH_W-1:0] step_epoch,
    input  wire                    cycle_valid,
    output wire                    cycle_ready,
    input  wire [`ALK_STIME_W-1:0] cycle_start,
    input  wire [`ALK_STIME_W-1:0] cycle_end,
    input  wire [`ALK_STIME_W-1:0] cycle_from,
    input  wire                    cycle_bank,
    input  wire [             7:0] cycle_last,
    input  wire                    cycle_idle,
    input  wire [`ALK_EPOCH_W-1:0] cycle_epoch,
    input  wire                    restart,
    input  wire                    cut_valid,
    input  wire [`ALK_STIME_W-1:0] cut_end,
    input  wire                    found_valid,
    input  wire [`ALK_STIME_W-1:0] found_start,
    input  wire [`ALK_STIME_W-1:0] found_from,
    input  wire                    found_bank,
    input  wire [             7:0] found_last,
    input  wire [`ALK_EPOCH_W-1:0] found_epoch,
    input  wire [             7:0] found_index,
    input  wire [            33:0] found_acc,
    input  wire [             7:0] idle_states,
    input  wire                    inject_valid,
    input  wire [`ALK_STIME_W-1:0] inject_time,
    input  wire [             7:0] inject_states,
    output wire                    inject_done,
    output wire                    last_idle,
    output wire                    list_ren,
    output wire [             8:0] list_raddr,
    input  wire [     ENTRY_W-1:0] list_rdata,
    input  wire                    event_full,
    output wire                    event_write,
    output wire [  `ALK_GEV_W-1:0] event_data
);

  localparam TW = `ALK_STIME_W;
  localparam HW = TW / 2;
  localparam QW = HW / 2;
  localparam EW = `ALK_EPOCH_W;
  // offsets within a cycle: cycle time plus extension stays below 2^33 ns
  localparam RW = 34;
  // parts of the accumulated end
  localparam P0_W = 11;
  localparam P1_W = 11;
  localparam P2_W = RW - P0_W - P1_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_OFFSET = 3'd1;
  localparam [2:0] ST_OFFSET_HIGH = 3'd2;
  localparam [2:0] ST_WALK = 3'd3;
  localparam [2:0] ST_TIME = 3'd4;
  localparam [2:0] ST_TIME_HIGH = 3'd5;
  localparam [2:0] ST_WAIT = 3'd6;
  localparam [2:0] ST_SEND = 3'd7;

  localparam [HW-1:0] LOOKAHEAD = LOOKAHEAD_NS;
  localparam [RW-1:0] REL_MAX = {RW{1'b1}};

  reg [2:0] state_reg;

  // cycle in hand, offsets relative to its start
  reg [TW-1:0] start_reg;
  reg [TW-1:0] end_reg;
  reg [TW-1:0] from_reg;
  reg bank_reg;
  reg [7:0] last_index_reg;
  reg idle_reg;
  reg [EW-1:0] epoch_reg;
  // the entry in force at this cycle's first instant, found ahead of the restart
  reg found_match_reg;
  reg [HW-1:0] from_low_reg;
  reg from_borrow_reg;
  reg [QW:0] from_part2_reg;
  reg [QW:0] from_part2_less_reg;
  reg [QW-1:0] from_part3_reg;
  reg [QW-1:0] from_part3_less_reg;
  reg [RW-1:0] rel_from_reg;
  reg inject_reg;
  reg last_idle_reg;
  reg skip_mode_reg;

  // entry pipeline: read, register, accumulate, compare, decide
  reg [8:0] read_index_reg;
  reg read_valid_reg;
  reg [7:0] read_entry_reg;
  reg s1_valid_reg;
  reg [7:0] s1_index_reg;
  reg [ENTRY_W-1:0] s1_data_reg;
  reg s2_valid_reg;
  reg [7:0] s2_index_reg;
  reg [9:0] s2_gate_reg;
  reg [RW-1:0] s2_start_reg;
  reg [RW-1:0] acc_reg;
  reg acc_full_reg;
  reg s3_valid_reg;
  reg [7:0] s3_index_reg;
  reg [9:0] s3_gate_reg;
  reg [RW-1:0] s3_start_reg;
  reg [RW-1:0] s3_end_reg;
  reg s3_skip_reg;
  reg s3_late_reg;

  // event in hand
  reg event_last_reg;
  reg [9:0] event_gate_reg;
  reg [RW-1:0] event_rel_reg;
  reg [HW-1:0] event_low_reg;
  reg event_carry_reg;
  reg [TW-1:0] event_time_reg;
  reg event_now_reg;
  reg now_pending_reg;

  // view time, with and without the pending step
  reg [TW-1:0] now_reg;
  reg [EW-1:0] now_epoch_reg;
  reg now_step_pending_reg;
  reg [EW-1:0] now_step_epoch_reg;
  reg [HW-1:0] offset_low_reg;
  reg offset_carry_reg;
  reg [TW-1:0] offset_ahead_reg;
  reg [HW-1:0] same_low_reg;
  reg [HW-1:0] same_high_reg;
  reg [HW-1:0] same_high_carry_reg;
  reg same_carry_reg;
  reg [16:0] next_part0_reg;
  reg [16:0] next_part1_reg;
  reg [16:0] next_part1_carry_reg;
  reg [16:0] next_part2_reg;
  reg [16:0] next_part2_carry_reg;
  reg [15:0] next_part3_reg;
  reg [15:0] next_part3_carry_reg;
  reg [EW-1:0] view_epoch_reg;
  reg view_step_pending_reg;
  reg [EW-1:0] view_step_epoch_reg;
  reg [TW-1:0] view_reg;
  reg old_walk_reg;

  // split compares
  reg [2:0] view_cmp_reg;
  reg [2:0] end_cmp_reg;
  reg [2:0] step_cmp_reg;
  reg old_check_reg;

  wire pipe_busy = read_valid_reg || s1_valid_reg || s2_valid_reg || s3_valid_reg;
  wire more_entries = !read_index_reg[8] && (read_index_reg[7:0] <= last_index_reg);
  wire issue = (state_reg == ST_WALK) && more_entries && (skip_mode_reg || !pipe_busy);
  wire decide = (state_reg == ST_WALK) && s3_valid_reg;
  wire take_event = decide && !s3_skip_reg;
  wire flush = restart || take_event;

  // accumulated end in three parts, the upper two added for both carries beside the lowest
  wire [ENTRY_W-11:0] interval = s1_data_reg[ENTRY_W-1:10];
  wire [P0_W:0] acc_part0 = {1'b0, acc_reg[P0_W-1:0]} + {1'b0, interval[P0_W-1:0]};
  wire [P1_W:0] acc_part1 = {1'b0, acc_reg[P0_W+P1_W-1:P0_W]} + {1'b0, interval[P0_W+P1_W-1:P0_W]};
  wire [P1_W:0] acc_part1_carry = {1'b0, acc_reg[P0_W+P1_W-1:P0_W]} +
      {1'b0, interval[P0_W+P1_W-1:P0_W]} + {{P1_W{1'b0}}, 1'b1};
  wire [P2_W:0] acc_part2 = {1'b0, acc_reg[RW-1:P0_W+P1_W]} +
      {{(RW - HW + 1) {1'b0}}, interval[HW-1:P0_W+P1_W]};
  wire [P2_W:0] acc_part2_carry = {1'b0, acc_reg[RW-1:P0_W+P1_W]} +
      {{(RW - HW + 1) {1'b0}}, interval[HW-1:P0_W+P1_W]} + {{P2_W{1'b0}}, 1'b1};
  wire [P1_W:0] acc_mid = acc_part0[P0_W] ? acc_part1_carry : acc_part1;
  wire [RW:0] acc_sum = {
    acc_mid[P1_W] ? acc_part2_carry : acc_part2, acc_mid[P1_W-1:0], acc_part0[P0_W-1:0]
  };
  // A sum past the offset range is held as a flag beside the end and saturated where the end is
  // read, so that the carry out of the add does not select every bit of the end in its own cycle.
  wire [RW-1:0] acc_end = acc_full_reg ? REL_MAX : acc_reg;
  wire acc_end_skip = acc_full_reg ? (rel_from_reg == REL_MAX) : (acc_reg <= rel_from_reg);
  wire send_ok = !event_full && cmp_result(
      view_cmp_reg
  ) && (!old_check_reg || cmp_result(
      step_cmp_reg
  ));
  // an entry at or past the cycle end is truncated, which ends the cycle
  wire past_end = !cmp_result(end_cmp_reg) || (inject_reg && !inject_valid);

  // {a_high < b_high, a_high == b_high, a_low < b_low}, or a_low <= b_low when or_equal is set
  function automatic [2:0] split_cmp(input [TW-1:0] a, input [TW-1:0] b, input or_equal);
    begin
      split_cmp[2] = a[TW-1:HW] < b[TW-1:HW];
      split_cmp[1] = a[TW-1:HW] == b[TW-1:HW];
      split_cmp[0] = or_equal ? (a[HW-1:0] <= b[HW-1:0]) : (a[HW-1:0] < b[HW-1:0]);
    end
  endfunction

  function automatic cmp_result(input [2:0] parts);
    begin
      cmp_result = parts[2] || (parts[1] && parts[0]);
    end
  endfunction

  // a difference past the offset range saturates, a negative one is zero
  function automatic [RW-1:0] clamp_offset(input [HW-1:0] high, input [HW-1:0] low);
    begin
      if (high[HW-1]) begin
        clamp_offset = {RW{1'b0}};
      end else if (high[HW-1:RW-HW] != {(TW - RW) {1'b0}}) begin
        clamp_offset = REL_MAX;
      end else begin
        clamp_offset = {high[RW-HW-1:0], low};
      end
    end
  endfunction

  // upper half of the offset of the start point, picked from the parts formed for each borrow
  wire [QW:0] from_part2 = from_borrow_reg ? from_part2_less_reg : from_part2_reg;
  wire [HW-1:0] from_high = {
    from_part2[QW] ? from_part3_less_reg : from_part3_reg, from_part2[QW-1:0]
  };

  // view time: two cycles of adds, the step offset folded in beforehand
  // The upper half of the plain view and the 16-bit parts of the stepped one are formed with and
  // without a carry in, so the last cycle only selects.
  wire [16:0] next_part1 = next_part0_reg[16] ? next_part1_carry_reg : next_part1_reg;
  wire [16:0] next_part2 = next_part1[16] ? next_part2_carry_reg : next_part2_reg;
  wire [15:0] next_part3 = next_part2[16] ? next_part3_carry_reg : next_part3_reg;
  always @(posedge clk) begin
    now_reg <= sched_now;
    now_epoch_reg <= sched_epoch;
    now_step_pending_reg <= step_pending;
    now_step_epoch_reg <= step_epoch;

    {offset_carry_reg, offset_low_reg} <= {1'b0, step_offset[HW-1:0]} + {1'b0, LOOKAHEAD};
    offset_ahead_reg <= {
      step_offset[TW-1:HW] + {{(HW - 1) {1'b0}}, offset_carry_reg}, offset_low_reg
    };

    {same_carry_reg, same_low_reg} <= {1'b0, now_reg[HW-1:0]} + {1'b0, LOOKAHEAD};
    same_high_reg <= now_reg[TW-1:HW];
    same_high_carry_reg <= now_reg[TW-1:HW] + {{(HW - 1) {1'b0}}, 1'b1};
    next_part0_reg <= {1'b0, now_reg[15:0]} + {1'b0, offset_ahead_reg[15:0]};
    next_part1_reg <= {1'b0, now_reg[31:16]} + {1'b0, offset_ahead_reg[31:16]};
    next_part1_carry_reg <= {1'b0, now_reg[31:16]} + {1'b0, offset_ahead_reg[31:16]} + 17'd1;
    next_part2_reg <= {1'b0, now_reg[47:32]} + {1'b0, offset_ahead_reg[47:32]};
    next_part2_carry_reg <= {1'b0, now_reg[47:32]} + {1'b0, offset_ahead_reg[47:32]} + 17'd1;
    next_part3_reg <= now_reg[63:48] + offset_ahead_reg[63:48];
    next_part3_carry_reg <= now_reg[63:48] + offset_ahead_reg[63:48] + 16'd1;
    view_epoch_reg <= now_epoch_reg;
    view_step_pending_reg <= now_step_pending_reg;
    view_step_epoch_reg <= now_step_epoch_reg;

    // a cycle of the coming epoch is seen through the offset until the master jumps
    if (view_step_pending_reg && (epoch_reg == view_step_epoch_reg) &&
        (view_step_epoch_reg != view_epoch_reg)) begin
      view_reg <= {next_part3, next_part2[15:0], next_part1[15:0], next_part0_reg[15:0]};
    end else begin
      view_reg <= {same_carry_reg ? same_high_carry_reg : same_high_reg, same_low_reg};
    end
    old_walk_reg <= view_step_pending_reg && (epoch_reg != view_step_epoch_reg);
  end

  // list execute
  always @(posedge clk) begin
    if (rst || restart) begin
      state_reg       <= ST_IDLE;
      now_pending_reg <= 1'b1;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (inject_valid) begin
            state_reg <= ST_WAIT;
          end else if (cycle_valid) begin
            state_reg <= ST_OFFSET;
          end
        end
        ST_OFFSET:      state_reg <= ST_OFFSET_HIGH;
        ST_OFFSET_HIGH: state_reg <= idle_reg ? ST_TIME : ST_WALK;
        ST_WALK: begin
          if (take_event) begin
            state_reg <= ST_TIME;
          end
        end
        ST_TIME:        state_reg <= ST_TIME_HIGH;
        ST_TIME_HIGH:   state_reg <= ST_WAIT;
        ST_WAIT:        state_reg <= ST_SEND;
        ST_SEND: begin
          if (past_end) begin
            state_reg <= ST_IDLE;
          end else if (send_ok) begin
            state_reg       <= (idle_reg || event_last_reg) ? ST_IDLE : ST_WALK;
            now_pending_reg <= 1'b0;
          end else begin
            state_reg <= ST_WAIT;
          end
        end
        default:        state_reg <= ST_IDLE;
      endcase
    end
  end

  // cycle offsets
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && inject_valid) begin
      end_reg  <= {TW{1'b1}};
      idle_reg <= 1'b1;
    end else if (state_reg == ST_IDLE && cycle_valid) begin
      start_reg      <= cycle_start;
      end_reg        <= cycle_end;
      from_reg       <= cycle_from;
      bank_reg       <= cycle_bank;
      last_index_reg <= cycle_last;
      idle_reg       <= cycle_idle;
      epoch_reg      <= cycle_epoch;
    end
    // a cut moves the end of the cycle in hand to a change or a step
    if (cut_valid && state_reg != ST_IDLE && !inject_reg) begin
      end_reg <= cut_end;
    end
    if (state_reg == ST_OFFSET) begin
      found_match_reg <= found_valid && !idle_reg && (found_epoch == epoch_reg) &&
          (found_start == start_reg) && (found_from == from_reg) && (found_bank == bank_reg) &&
          (found_last == last_index_reg);
      {from_borrow_reg, from_low_reg} <= {1'b0, from_reg[HW-1:0]} - {1'b0, start_reg[HW-1:0]};
      from_part2_reg <= {1'b0, from_reg[HW+QW-1:HW]} - {1'b0, start_reg[HW+QW-1:HW]};
      from_part2_less_reg <= {1'b0, from_reg[HW+QW-1:HW]} - {1'b0, start_reg[HW+QW-1:HW]} -
          {{QW{1'b0}}, 1'b1};
      from_part3_reg <= from_reg[TW-1:HW+QW] - start_reg[TW-1:HW+QW];
      from_part3_less_reg <= from_reg[TW-1:HW+QW] - start_reg[TW-1:HW+QW] - {{(QW - 1) {1'b0}}, 1'b1};
    end
    if (state_reg == ST_OFFSET_HIGH) begin
      rel_from_reg  <= clamp_offset(from_high, from_low_reg);
      skip_mode_reg <= 1'b1;
    end
    if (take_event) begin
      skip_mode_reg <= 1'b0;
    end
  end

  // an injected event stands between cycles, after an idle one
  always @(posedge clk) begin
    if (rst) begin
      inject_reg    <= 1'b0;
      last_idle_reg <= 1'b0;
    end else if (state_reg == ST_IDLE && inject_valid && !restart) begin
      inject_reg <= 1'b1;
    end else if (state_reg == ST_IDLE && cycle_valid && !restart) begin
      inject_reg    <= 1'b0;
      last_idle_reg <= cycle_idle;
    end
  end

  // entry pipeline
  always @(posedge clk) begin
    if (rst || flush || state_reg == ST_IDLE) begin
      read_valid_reg <= 1'b0;
      s1_valid_reg   <= 1'b0;
      s2_valid_reg   <= 1'b0;
      s3_valid_reg   <= 1'b0;
    end else begin
      read_valid_reg <= issue;
      s1_valid_reg   <= read_valid_reg;
      s2_valid_reg   <= s1_valid_reg;
      s3_valid_reg   <= s2_valid_reg;
    end

    if (state_reg == ST_OFFSET_HIGH) begin
      read_index_reg <= found_match_reg ? {1'b0, found_index} : 9'd0;
      acc_reg        <= found_match_reg ? found_acc : {RW{1'b0}};
      acc_full_reg   <= 1'b0;
    end else if (take_event) begin
      read_index_reg <= {1'b0, s3_index_reg} + 9'd1;
      acc_reg        <= s3_end_reg;
      acc_full_reg   <= 1'b0;
    end else begin
      if (issue) begin
        read_index_reg <= read_index_reg + 9'd1;
      end
      if (s1_valid_reg) begin
        acc_reg      <= acc_sum[RW-1:0];
        acc_full_reg <= acc_full_reg || acc_sum[RW];
      end
    end

    read_entry_reg <= read_index_reg[7:0];
    s1_index_reg   <= read_entry_reg;
    s1_data_reg    <= list_rdata;

    s2_index_reg   <= s1_index_reg;
    s2_gate_reg    <= s1_data_reg[9:0];
    s2_start_reg   <= acc_end;

    // acc_end is now the end of the entry in stage 2
    s3_index_reg   <= s2_index_reg;
    s3_gate_reg    <= s2_gate_reg;
    s3_start_reg   <= s2_start_reg;
    s3_end_reg     <= acc_end;
    s3_skip_reg    <= acc_end_skip && (s2_index_reg != last_index_reg);
    s3_late_reg    <= s2_start_reg < rel_from_reg;
  end

  // event time and view checks
  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      event_time_reg <= inject_time;
      event_now_reg  <= now_pending_reg;
      event_gate_reg <= {`ALK_GOP_SET, inject_states};
    end
    if (state_reg == ST_OFFSET_HIGH) begin
      event_gate_reg <= {`ALK_GOP_SET, idle_states};
      event_last_reg <= 1'b1;
    end
    if (state_reg == ST_TIME && idle_reg) begin
      event_rel_reg <= rel_from_reg;
      event_now_reg <= now_pending_reg || (rel_from_reg != {RW{1'b0}});
    end
    if (take_event) begin
      event_gate_reg <= s3_gate_reg;
      event_last_reg <= s3_index_reg == last_index_reg;
      // an entry that began before the cycle's first instant is sent at that instant as the state in force
      event_rel_reg  <= s3_late_reg ? rel_from_reg : s3_start_reg;
      event_now_reg  <= s3_late_reg || now_pending_reg;
    end
    if (state_reg == ST_TIME_HIGH) begin
      event_time_reg <= {
        start_reg[TW-1:HW] + {{(TW - RW) {1'b0}}, event_rel_reg[RW-1:HW]} + {{(HW - 1) {1'b0}}, event_carry_reg},
        event_low_reg
      };
    end
    if (state_reg == ST_WAIT) begin
      view_cmp_reg  <= split_cmp(event_time_reg, view_reg, 1'b1);
      end_cmp_reg   <= split_cmp(event_time_reg, end_reg, 1'b0);
      step_cmp_reg  <= split_cmp(event_time_reg, step_at, 1'b0);
      old_check_reg <= old_walk_reg;
    end
  end

  // idle cycles reach ST_TIME with the offset of their first instant
  always @(posedge clk) begin
    if (state_reg == ST_TIME) begin
      {event_carry_reg, event_low_reg} <= {1'b0, start_reg[HW-1:0]} +
          {1'b0, idle_reg ? rel_from_reg[HW-1:0] : event_rel_reg[HW-1:0]};
    end
  end

  assign cycle_ready = (state_reg == ST_IDLE) && !restart && !rst && !inject_valid;
  assign inject_done = (state_reg == ST_SEND) && inject_reg && (past_end || send_ok);
  assign last_idle = last_idle_reg;

  assign list_ren = issue && !restart;
  assign list_raddr = {bank_reg, read_index_reg[7:0]};

  // an old-epoch event at or past the step instant is never sent, the restart replaces it
  assign event_write = (state_reg == ST_SEND) && !restart && !past_end && send_ok;
  assign event_data = {
    event_now_reg, epoch_reg, event_gate_reg[9:8], event_gate_reg[7:0], event_time_reg
  };

endmodule
