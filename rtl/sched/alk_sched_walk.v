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
    input  wire                                                   land_valid,
    output wire                                                   land_ready,
    input  wire [                               `ALK_STIME_W-1:0] land_start,
    input  wire [                               `ALK_STIME_W-1:0] land_end,
    input  wire [                               `ALK_STIME_W-1:0] land_from,
    input  wire                                                   land_bank,
    input  wire [                                 `ALK_LEN_W-1:0] land_len,
    input  wire                                                   land_idle,
    input  wire [                               `ALK_EPOCH_W-1:0] land_epoch,
    input  wire                                                   cut_valid,
    input  wire [                               `ALK_STIME_W-1:0] cut_end,
    input  wire [                               `ALK_EPOCH_W-1:0] cut_epoch,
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

  // two walk contexts: the active one feeds the slots, the free one takes the landing cycle of a
  // step and becomes active at the first slot of the new epoch
  reg              active_reg;
  reg  [      1:0] flush_reg;
  wire [      1:0] ctx_take;
  wire [      1:0] ctx_ready;
  wire [      1:0] ctx_busy;
  wire [  EPW-1:0] ctx_epoch                                                          [0:1];
  wire [      1:0] ctx_cut;
  wire [      1:0] ctx_abandon;
  wire [      1:0] ctx_req;
  wire [      1:0] ctx_bank;
  wire [   IW-1:0] ctx_index                                                          [0:1];
  wire [      1:0] ctx_grant;
  wire [      1:0] ctx_pop;
  wire [      1:0] ctx_head_valid;
  wire [REC_W-1:0] ctx_head                                                           [0:1];
  wire [      1:0] ctx_skipping;
  wire [   TW-1:0] take_start                                                         [0:1];
  wire [   TW-1:0] take_end                                                           [0:1];
  wire [   TW-1:0] take_from                                                          [0:1];
  wire [      1:0] take_bank;
  wire [   LW-1:0] take_len                                                           [0:1];
  wire [      1:0] take_idle;
  wire [  EPW-1:0] take_epoch                                                         [0:1];

  wire             pop;
  wire             free = !active_reg;
  wire             cycle_to_free = ctx_busy[free] && (ctx_epoch[free] == cycle_epoch);
  // The context that may read is chosen a cycle ahead, so the table's address and enable, which
  // reach every macro of a bank, come from registers through one select. The active context goes
  // first and waits at most one cycle behind a read of the free one.
  reg              reader_reg;

  // The restart that comes with a cycle is the one after a step. The cycle in progress was cut at
  // step_at and its remaining windows are still to come, so only the restart of a time set, which
  // comes alone, abandons it.
  wire             abandon = restart && !cycle_valid;

  assign cycle_ready = cycle_to_free ? ctx_ready[free] : ctx_ready[active_reg];
  assign land_ready = ctx_ready[free] && !ctx_busy[free] && !flush_reg[free] && !abandon;
  assign walk_req = ctx_req[reader_reg];
  assign walk_bank = ctx_bank[reader_reg];
  assign walk_index = ctx_index[reader_reg];

  genvar gc;
  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_ctx
      localparam [0:0] ID = gc;
      wire is_free = (active_reg != ID);
      wire from_cycle = cycle_valid && (is_free == cycle_to_free);

      assign ctx_take[gc] = (from_cycle && ctx_ready[gc]) || (is_free && land_valid && land_ready);
      assign take_start[gc] = from_cycle ? cycle_start : land_start;
      assign take_end[gc] = from_cycle ? cycle_end : land_end;
      assign take_from[gc] = from_cycle ? cycle_from : land_from;
      assign take_bank[gc] = from_cycle ? cycle_bank : land_bank;
      assign take_len[gc] = from_cycle ? cycle_len : land_len;
      assign take_idle[gc] = from_cycle ? cycle_idle : land_idle;
      assign take_epoch[gc] = from_cycle ? cycle_epoch : land_epoch;
      assign ctx_cut[gc] = cut_valid && ctx_busy[gc] && (ctx_epoch[gc] == cut_epoch);
      assign ctx_abandon[gc] = abandon && !is_free;
      assign ctx_grant[gc] = walk_grant && (reader_reg == ID);
      assign ctx_pop[gc] = pop && !is_free;

      alk_sched_walk_ctx #(
          .NUM_PORTS  (N),
          .FIFO_ADDR_W(FIFO_ADDR_W)
      ) u_ctx (
          .clk       (clk),
          .rst       (rst),
          .flush     (flush_reg[gc]),
          .abandon   (ctx_abandon[gc]),
          .view_time (view_time),
          .view_epoch(view_epoch),
          .take      (ctx_take[gc]),
          .take_ready(ctx_ready[gc]),
          .take_start(take_start[gc]),
          .take_end  (take_end[gc]),
          .take_from (take_from[gc]),
          .take_bank (take_bank[gc]),
          .take_len  (take_len[gc]),
          .take_idle (take_idle[gc]),
          .take_epoch(take_epoch[gc]),
          .cut_valid (ctx_cut[gc]),
          .cut_end   (cut_end),
          .read_req  (ctx_req[gc]),
          .read_bank (ctx_bank[gc]),
          .read_index(ctx_index[gc]),
          .read_grant(ctx_grant[gc]),
          .read_data (walk_rdata),
          .pop       (ctx_pop[gc]),
          .head_valid(ctx_head_valid[gc]),
          .head      (ctx_head[gc]),
          .busy      (ctx_busy[gc]),
          .epoch     (ctx_epoch[gc]),
          .skipping  (ctx_skipping[gc])
      );
    end
  endgenerate

  wire [REC_W-1:0] head = ctx_head[active_reg];
  wire head_valid = ctx_head_valid[active_reg];
  // a read of one window is done once granted, a skip goes on reading
  wire active_wants = ctx_req[active_reg] &&
      !(reader_reg == active_reg && walk_grant && !ctx_skipping[active_reg]);

  // slot time, with a pending step applied when the slot falls after it
  reg [TW-1:0] cap_now_reg;
  reg [EPW-1:0] cap_epoch_reg;
  reg cap_pending_reg;
  reg [TW-1:0] cap_at_reg;
  reg [TW-1:0] cap_offset_reg;
  reg [EPW-1:0] cap_step_epoch_reg;
  reg [HW-1:0] lead_lo_reg;
  reg lead_carry_reg;
  reg [HW-1:0] lead_hi_reg;
  reg at_hi_gt_reg;
  reg at_hi_eq_reg;
  reg at_lo_ge_reg;
  reg after_step_reg;
  reg [TW-1:0] step_reg;
  reg step_carry_reg;
  reg [TW-1:0] next_time_reg;
  reg [EPW-1:0] next_epoch_reg;
  reg [TW-1:0] slot_time_reg;
  reg [EPW-1:0] slot_epoch_reg;
  reg [1:0] time_ok_reg;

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

  // The slot epoch moving into the free context's epoch makes that context active. The old one
  // holds only records before step_at, never in force again, so it is flushed.
  wire flip = (slot_phase == 3'd7) && ctx_busy[free] && !flush_reg[free] && (next_epoch_reg == ctx_epoch[free]);

  always @(posedge clk) begin
    if (rst) begin
      reader_reg <= 1'b0;
    end else if (active_wants) begin
      reader_reg <= active_reg;
    end else if (ctx_req[free]) begin
      reader_reg <= free;
    end else begin
      reader_reg <= active_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
      flush_reg  <= 2'b00;
    end else begin
      flush_reg <= 2'b00;
      if (flip) begin
        active_reg            <= free;
        flush_reg[active_reg] <= 1'b1;
      end else if (abandon) begin
        flush_reg[free] <= 1'b1;
      end
    end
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
