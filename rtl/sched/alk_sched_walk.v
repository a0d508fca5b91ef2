`include "alk_defs.vh"
`include "alk_sched.vh"

module alk_sched_walk #(
    parameter NUM_PORTS   = 16,
    parameter FIFO_ADDR_W = `ALK_SCHED_FIFO_ADDR_W
) (
    input  wire                                                   clk,
    input  wire                                                   rst,
    input  wire [                                `ALK_SLOT_W-1:0] slot_phase,
    input  wire [                               `ALK_STIME_W-1:0] sched_now,
    input  wire [                               `ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                                                   step_pending,
    input  wire [                               `ALK_STIME_W-1:0] step_at,
    input  wire [                               `ALK_STIME_W-1:0] step_offset,
    input  wire [                               `ALK_EPOCH_W-1:0] step_epoch,
    input  wire [                               `ALK_STIME_W-1:0] view_time,
    input  wire [                               `ALK_EPOCH_W-1:0] view_epoch,
    input  wire                                                   cycle_valid,
    output wire                                                   cycle_ready,
    input  wire [                               `ALK_STIME_W-1:0] cycle_start,
    input  wire [                               `ALK_STIME_W-1:0] cycle_end,
    input  wire [                               `ALK_STIME_W-1:0] cycle_from,
    input  wire                                                   cycle_bank,
    input  wire [                                 `ALK_LEN_W-1:0] cycle_len,
    input  wire                                                   cycle_idle,
    input  wire [                               `ALK_EPOCH_W-1:0] cycle_epoch,
    input  wire                                                   cut_valid,
    input  wire [                               `ALK_STIME_W-1:0] cut_end,
    input  wire                                                   restart,
    output wire                                                   walk_req,
    output wire                                                   walk_bank,
    output wire [                         `ALK_SCHED_INDEX_W-1:0] walk_index,
    input  wire                                                   walk_grant,
    input  wire [`ALK_RSV_PAIR_LSB+NUM_PORTS*`ALK_RSV_PAIR_W-1:0] walk_rdata,
    output reg                                                    resv_valid,
    output reg  [                           `ALK_NUM_CLASSES-1:0] resv_classes,
    output reg  [                        NUM_PORTS*NUM_PORTS-1:0] resv_map
);

  localparam N = NUM_PORTS;
  localparam NC = `ALK_NUM_CLASSES;
  localparam PW = `ALK_PORT_W;
  localparam RW = `ALK_RSV_PAIR_W;
  localparam LSB = `ALK_RSV_PAIR_LSB;
  localparam PAIRS_W = N * RW;
  localparam TW = `ALK_STIME_W;
  localparam HW = TW / 2;
  localparam QW = TW / 4;
  localparam EPW = `ALK_EPOCH_W;
  localparam LW = `ALK_LEN_W;
  localparam IW = `ALK_SCHED_INDEX_W;
  localparam SLOT = `ALK_CELL_BEATS;

  // the slot time is taken at phase 7, three slots and ALK_L_IBUF cycles before the first beat
  // of the slot reaches the crossbar
  localparam LEAD_CYCLES = 3 * SLOT + `ALK_L_IBUF;
  localparam LEAD_NS = LEAD_CYCLES * `ALK_SCHED_PERIOD_NUM / `ALK_SCHED_PERIOD_DEN;
  localparam [HW-1:0] LEAD = LEAD_NS;

  // record: {epoch, valid, classes, pairs, start}
  localparam REC_START = 0;
  localparam REC_PAIRS = TW;
  localparam REC_CLASSES = REC_PAIRS + PAIRS_W;
  localparam REC_VALID = REC_CLASSES + NC;
  localparam REC_EPOCH = REC_VALID + 1;
  localparam REC_W = REC_EPOCH + EPW;

  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_READ = 3'd1;
  localparam [2:0] W_DATA = 3'd2;
  localparam [2:0] W_SUM = 3'd3;
  localparam [2:0] W_CMP = 3'd4;
  localparam [2:0] W_DECIDE = 3'd5;
  localparam [2:0] W_VIEW = 3'd6;
  localparam [2:0] W_PUSH = 3'd7;

  // cycle handed over by the list timer
  reg [2:0] state_reg;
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

  wire [TW-1:0] wend = {wend_hi_reg, wend_lo_reg};
  wire end_le_from = end_hi_lt_reg || (end_hi_eq_reg && end_lo_le_reg);
  wire in_view = view_hi_lt_reg || (view_hi_eq_reg && view_lo_le_reg) || (epoch_reg != view_epoch);
  wire fifo_ready;

  // The restart that comes with a cycle is the one after a step. The cycle in progress was cut at
  // step_at and its remaining windows are still to come, so only the restart of a time set, which
  // comes alone, abandons it.
  wire abandon = restart && !cycle_valid;
  wire push = (state_reg == W_PUSH) && in_view && fifo_ready && !abandon;
  wire [LW-1:0] next_index = index_reg + 1'b1;

  assign cycle_ready = (state_reg == W_IDLE);
  assign walk_req    = (state_reg == W_READ) && !idle_reg;
  assign walk_bank   = bank_reg;
  assign walk_index  = index_reg[IW-1:0];

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= W_IDLE;
    end else if (abandon) begin
      state_reg <= W_IDLE;
    end else begin
      case (state_reg)
        W_IDLE: begin
          if (cycle_valid) begin
            state_reg <= W_READ;
          end
        end
        W_READ: begin
          if (idle_reg || walk_grant) begin
            state_reg <= W_DATA;
          end
        end
        W_DATA: state_reg <= W_SUM;
        W_SUM:  state_reg <= W_CMP;
        W_CMP:  state_reg <= W_DECIDE;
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

  always @(posedge clk) begin
    if (cut_valid && state_reg != W_IDLE) begin
      end_reg <= cut_end;
    end
    case (state_reg)
      W_IDLE: begin
        if (cycle_valid) begin
          end_reg    <= cycle_end;
          from_reg   <= cycle_from;
          bank_reg   <= cycle_bank;
          len_reg    <= cycle_len;
          idle_reg   <= cycle_idle || (cycle_len == {LW{1'b0}});
          epoch_reg  <= cycle_epoch;
          index_reg  <= {LW{1'b0}};
          wstart_reg <= cycle_start;
        end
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
          pairs_reg <= walk_rdata[LSB+:PAIRS_W];
          classes_reg <= walk_rdata[`ALK_RSV_CLASSES];
          {wend_carry_reg, wend_lo_reg} <= {1'b0, wstart_reg[HW-1:0]} +
              {1'b0, walk_rdata[`ALK_RSV_DURATION]};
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
      default: begin
        if (push && !last_reg) begin
          index_reg  <= next_index;
          wstart_reg <= wend;
        end
      end
    endcase
  end

  // window records, oldest first
  wire [REC_W-1:0] rec_in = {epoch_reg, !idle_reg, classes_reg, pairs_reg, rec_start_reg};
  wire [REC_W-1:0] head;
  wire head_valid;
  wire pop;
  wire [FIFO_ADDR_W:0] fill;
  wire unused_fill = &{1'b0, fill};

  alk_fifo #(
      .WIDTH (REC_W),
      .ADDR_W(FIFO_ADDR_W)
  ) u_records (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(push),
      .wr_ready(fifo_ready),
      .wr_data (rec_in),
      .rd_valid(head_valid),
      .rd_ready(pop),
      .rd_data (head),
      .count   (fill)
  );

  // slot time, with a pending step applied when the slot falls after it
  reg [ TW-1:0] cap_now_reg;
  reg [EPW-1:0] cap_epoch_reg;
  reg           cap_pending_reg;
  reg [ TW-1:0] cap_at_reg;
  reg [ TW-1:0] cap_offset_reg;
  reg [EPW-1:0] cap_step_epoch_reg;
  reg [ HW-1:0] lead_lo_reg;
  reg           lead_carry_reg;
  reg [ HW-1:0] lead_hi_reg;
  reg           at_hi_gt_reg;
  reg           at_hi_eq_reg;
  reg           at_lo_ge_reg;
  reg           after_step_reg;
  reg [ TW-1:0] step_reg;
  reg           step_carry_reg;
  reg [ TW-1:0] next_time_reg;
  reg [EPW-1:0] next_epoch_reg;
  reg [ TW-1:0] slot_time_reg;
  reg [EPW-1:0] slot_epoch_reg;
  reg [    1:0] time_ok_reg;

  always @(posedge clk) begin
    if (rst) begin
      time_ok_reg <= 2'b00;
    end else if (slot_phase == 3'd7) begin
      time_ok_reg <= {time_ok_reg[0], 1'b1};
    end
  end

  always @(posedge clk) begin
    case (slot_phase)
      3'd0: begin
        {lead_carry_reg, lead_lo_reg} <= {1'b0, cap_now_reg[HW-1:0]} + {1'b0, LEAD};
      end
      3'd1: begin
        lead_hi_reg <= cap_now_reg[TW-1:HW] + {{(HW - 1) {1'b0}}, lead_carry_reg};
        {step_carry_reg, step_reg[0+:QW]} <= {1'b0, lead_lo_reg[0+:QW]} +
            {1'b0, cap_offset_reg[0+:QW]};
      end
      3'd2: begin
        at_hi_gt_reg <= lead_hi_reg > cap_at_reg[TW-1:HW];
        at_hi_eq_reg <= lead_hi_reg == cap_at_reg[TW-1:HW];
        at_lo_ge_reg <= lead_lo_reg >= cap_at_reg[HW-1:0];
        {step_carry_reg, step_reg[QW+:QW]} <= {1'b0, lead_lo_reg[QW+:QW]} +
            {1'b0, cap_offset_reg[QW+:QW]} + {{QW{1'b0}}, step_carry_reg};
      end
      3'd3: begin
        after_step_reg <= cap_pending_reg && (at_hi_gt_reg || (at_hi_eq_reg && at_lo_ge_reg));
        {step_carry_reg, step_reg[2*QW+:QW]} <= {1'b0, lead_hi_reg[0+:QW]} +
            {1'b0, cap_offset_reg[2*QW+:QW]} + {{QW{1'b0}}, step_carry_reg};
      end
      3'd4: begin
        step_reg[3*QW+:QW] <= lead_hi_reg[QW+:QW] + cap_offset_reg[3*QW+:QW] +
            {{(QW - 1) {1'b0}}, step_carry_reg};
      end
      3'd6: begin
        next_time_reg  <= after_step_reg ? step_reg : {lead_hi_reg, lead_lo_reg};
        next_epoch_reg <= after_step_reg ? cap_step_epoch_reg : cap_epoch_reg;
      end

      // the epoch is captured with the time, so a time set between two phases cannot give an old
      // slot time the new epoch
      3'd7: begin
        cap_now_reg        <= sched_now;
        cap_epoch_reg      <= sched_epoch;
        cap_pending_reg    <= step_pending;
        cap_at_reg         <= step_at;
        cap_offset_reg     <= step_offset;
        cap_step_epoch_reg <= step_epoch;
        slot_time_reg      <= next_time_reg;
        slot_epoch_reg     <= next_epoch_reg;
      end
      default: begin
      end
    endcase
  end

  // window in force: compare at even phases, take the next record at odd phases
  reg              due_hi_gt_reg;
  reg              due_hi_eq_reg;
  reg              due_lo_ge_reg;
  reg              due_head_reg;
  reg  [REC_W-1:0] cur_reg;
  reg              cur_live_reg;

  wire [   TW-1:0] head_start = head[REC_START+:TW];
  wire [  EPW-1:0] head_epoch = head[REC_EPOCH+:EPW];
  wire             head_same = (head_epoch == slot_epoch_reg);
  wire             head_next = (head_epoch == slot_epoch_reg + 1'b1);
  wire             due = due_hi_gt_reg || (due_hi_eq_reg && due_lo_ge_reg);

  assign pop = slot_phase[0] && time_ok_reg[1] && due_head_reg && head_valid && (head_same ? due : !head_next);

  always @(posedge clk) begin
    if (!slot_phase[0]) begin
      due_hi_gt_reg <= slot_time_reg[TW-1:HW] > head_start[TW-1:HW];
      due_hi_eq_reg <= slot_time_reg[TW-1:HW] == head_start[TW-1:HW];
      due_lo_ge_reg <= slot_time_reg[HW-1:0] >= head_start[HW-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      due_head_reg <= 1'b0;
      cur_live_reg <= 1'b0;
    end else begin
      due_head_reg <= !slot_phase[0] && head_valid;
      if (pop) begin
        cur_live_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      cur_reg <= head;
    end
  end

  // window register for the matcher, loaded at phase 7 for the next sample
  wire [REC_W-1:0] window = pop ? head : cur_reg;
  wire             window_valid = (pop || cur_live_reg) && window[REC_VALID] &&
      (window[REC_EPOCH+:EPW] == slot_epoch_reg);
  wire [N*N-1:0] window_map;

  genvar go;
  genvar gi;
  generate
    for (go = 0; go < N; go = go + 1) begin : g_map
      wire [RW-1:0] pair = window[REC_PAIRS+go*RW+:RW];

      for (gi = 0; gi < N; gi = gi + 1) begin : g_in
        assign window_map[go*N+gi] = pair[PW] && (pair[PW-1:0] == gi);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      resv_valid   <= 1'b0;
      resv_classes <= {NC{1'b0}};
      resv_map     <= {(N * N) {1'b0}};
    end else if (slot_phase == 3'd7) begin
      resv_valid   <= window_valid;
      resv_classes <= window_valid ? window[REC_CLASSES+:NC] : {NC{1'b0}};
      resv_map     <= window_valid ? window_map : {(N * N) {1'b0}};
    end
  end

endmodule
