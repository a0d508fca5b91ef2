`include "alk_defs.vh"

module alk_list_timer_seq #(
    parameter LEN_W = 11,
    parameter LAND  = 0
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [`ALK_STIME_W-1:0] view_time,
    input  wire [`ALK_EPOCH_W-1:0] view_epoch,
    input  wire                    view_ready,
    input  wire [`ALK_STIME_W-1:0] step_at,
    // admin parameters
    input  wire [`ALK_STIME_W-1:0] admin_base,
    input  wire [`ALK_CYCLE_W-1:0] admin_cycle,
    input  wire [  `ALK_CYCLE_W:0] admin_span,
    input  wire [       LEN_W-1:0] admin_len,
    input  wire                    admin_enable,
    // pending change and the position after a step
    input  wire                    change_usable,
    input  wire                    commit_wait,
    input  wire [`ALK_STIME_W-1:0] current_time,
    input  wire [`ALK_STIME_W-1:0] change_time,
    input  wire [`ALK_EPOCH_W-1:0] change_epoch,
    input  wire                    step_open,
    input  wire                    post_valid,
    input  wire                    post_set,
    input  wire [`ALK_EPOCH_W-1:0] post_epoch,
    input  wire [`ALK_STIME_W-1:0] post_from,
    input  wire                    post_swap,
    input  wire                    post_run,
    input  wire                    post_future,
    input  wire [`ALK_STIME_W-1:0] post_start,
    // lock and the actions taken under it
    input  wire                    lock_req,
    output wire                    lock_grant,
    input  wire                    act_drop,
    input  wire                    act_cut,
    input  wire                    act_next,
    input  wire                    act_set,
    input  wire                    act_step,
    input  wire [`ALK_STIME_W-1:0] act_time,
    input  wire [`ALK_EPOCH_W-1:0] act_epoch,
    // state read by the change unit
    output wire                    seq_ready,
    output wire                    cur_valid,
    output wire [`ALK_STIME_W-1:0] cur_end,
    output wire                    cur_forever,
    output wire [`ALK_EPOCH_W-1:0] run_epoch,
    output wire                    run_valid,
    output wire [`ALK_STIME_W-1:0] run_base,
    output wire [`ALK_CYCLE_W-1:0] run_cycle,
    output wire                    took_swap,
    output wire                    took_step,
    output wire [`ALK_STIME_W-1:0] took_from,
    output wire [`ALK_EPOCH_W-1:0] took_epoch,
    output wire                    land_match,
    // walker
    output wire                    cycle_valid,
    input  wire                    cycle_ready,
    output wire [`ALK_STIME_W-1:0] cycle_start,
    output wire [`ALK_STIME_W-1:0] cycle_end,
    output wire [`ALK_STIME_W-1:0] cycle_from,
    output wire                    cycle_bank,
    output wire [       LEN_W-1:0] cycle_len,
    output wire                    cycle_idle,
    output wire [`ALK_EPOCH_W-1:0] cycle_epoch,
    output wire                    cut_valid,
    output wire [`ALK_STIME_W-1:0] cut_end,
    output wire [`ALK_EPOCH_W-1:0] cut_epoch,
    output wire                    restart,
    // landing cycle of a step, handed over ahead of the cycles before the step
    output wire                    land_valid,
    input  wire                    land_ready,
    output wire [`ALK_STIME_W-1:0] land_start,
    output wire [`ALK_STIME_W-1:0] land_end,
    output wire [`ALK_STIME_W-1:0] land_from,
    output wire                    land_bank,
    output wire [       LEN_W-1:0] land_len,
    output wire                    land_idle,
    output wire [`ALK_EPOCH_W-1:0] land_epoch
);

  localparam TW = `ALK_STIME_W;
  localparam EW = `ALK_EPOCH_W;
  localparam CW = `ALK_CYCLE_W;
  localparam [TW-1:0] FOREVER = {TW{1'b1}};

  // next cycle kinds
  localparam [2:0] KIND_NONE = 3'd0;
  localparam [2:0] KIND_NORMAL = 3'd1;
  localparam [2:0] KIND_IDLE = 3'd2;
  localparam [2:0] KIND_CHANGE = 3'd3;
  localparam [2:0] KIND_STEP = 3'd4;

  // what ends a cycle
  localparam [2:0] END_CYCLE = 3'd0;
  localparam [2:0] END_CHANGE = 3'd1;
  localparam [2:0] END_STEP = 3'd2;
  localparam [2:0] END_BASE = 3'd3;
  localparam [2:0] END_FOREVER = 3'd4;

  localparam [2:0] DEST_R0 = 3'd0;
  localparam [2:0] DEST_R1 = 3'd1;
  localparam [2:0] DEST_R2 = 3'd2;
  localparam [2:0] DEST_R3 = 3'd3;
  localparam [2:0] DEST_R4 = 3'd4;

  localparam [3:0] ST_INIT = 4'd0;
  localparam [3:0] ST_WAIT = 4'd1;
  localparam [3:0] ST_PREP = 4'd2;
  localparam [3:0] ST_PREP_OPS = 4'd3;
  localparam [3:0] ST_PREP_WAIT = 4'd4;
  localparam [3:0] ST_PREP_CMP = 4'd5;
  localparam [3:0] ST_PREP_SEL = 4'd6;
  localparam [3:0] ST_PREP_STEP = 4'd7;
  localparam [3:0] ST_PREP_END = 4'd8;
  localparam [3:0] ST_PRESENT = 4'd9;
  localparam [3:0] ST_LAND_SAVE = 4'd10;

  // landing cycle
  localparam [1:0] L_NONE = 2'd0;
  localparam [1:0] L_READY = 2'd1;
  localparam [1:0] L_OFFER = 2'd2;
  localparam [1:0] L_HELD = 2'd3;

  reg  [      3:0] state_reg;
  reg  [      2:0] count_reg;
  reg              lock_grant_reg;

  // adder
  reg              add_issue_reg;
  reg  [   TW-1:0] add_a_reg;
  reg  [   TW-1:0] add_b_reg;
  reg              add_sub_reg;
  reg  [      2:0] add_dest_reg;
  wire             add_busy;
  wire             add_valid;
  wire [      2:0] add_dest;
  wire [   TW-1:0] add_result;
  reg  [   TW-1:0] r0_reg;
  reg  [   TW-1:0] r1_reg;
  reg  [   TW-1:0] r2_reg;
  reg              r3_negative_reg;
  reg  [   TW-1:0] r4_reg;

  // schedule of the cycles handed out
  reg              run_valid_reg;
  reg  [   TW-1:0] run_base_reg;
  reg  [   CW-1:0] run_cycle_reg;
  reg  [     CW:0] run_span_reg;
  reg  [LEN_W-1:0] run_len_reg;
  reg              run_bank_reg;
  reg  [   EW-1:0] run_epoch_reg;

  // cycle taken last and the next one
  reg              cur_valid_reg;
  reg  [   TW-1:0] cur_end_reg;
  reg              cur_forever_reg;
  reg  [      2:0] next_kind_reg;
  reg  [   TW-1:0] next_start_reg;

  // prepared cycle
  reg              prep_valid_reg;
  reg  [      2:0] prep_kind_reg;
  reg  [   EW-1:0] prep_epoch_reg;
  reg              prep_swap_reg;
  reg              prep_idle_reg;
  reg              prep_base_wait_reg;
  reg              prep_change_reg;
  reg              prep_commit_zero_reg;
  reg              prep_step_reg;
  reg  [   TW-1:0] prep_start_reg;
  reg  [   TW-1:0] prep_from_reg;
  reg  [   TW-1:0] prep_base_reg;
  reg  [   CW-1:0] prep_cycle_reg;
  reg  [     CW:0] prep_span_reg;
  reg  [LEN_W-1:0] prep_len_reg;
  reg              prep_bank_reg;
  reg  [   TW-1:0] prep_end_reg;
  reg  [      2:0] prep_end_kind_reg;
  reg              cmp_within_cycle_reg;
  reg              cmp_within_span_reg;
  reg              cmp_limit_high_lt_reg;
  reg              cmp_limit_high_eq_reg;
  reg              cmp_limit_low_le_reg;
  reg              cmp_commit_le_reg;
  reg              cmp_step_passed_reg;
  reg              sel_change_reg;
  reg  [   TW-1:0] sel_offset_reg;
  reg              step_high_lt_reg;
  reg              step_high_eq_reg;
  reg              step_low_lt_reg;

  // view against the prepared cycle and against the commit's CurrentTime
  reg              pc_high_gt_reg;
  reg              pc_high_eq_reg;
  reg              pc_low_ge_reg;
  reg              pc_epoch_reg;
  reg              present_ok_reg;
  reg              hc_high_gt_reg;
  reg              hc_high_eq_reg;
  reg              hc_low_ge_reg;
  reg              hc_epoch_reg;
  reg              hold_reached_reg;

  // outputs to the walker
  reg              cycle_valid_reg;
  reg  [   TW-1:0] cycle_start_reg;
  reg  [   TW-1:0] cycle_end_reg;
  reg  [   TW-1:0] cycle_from_reg;
  reg              cycle_bank_reg;
  reg  [LEN_W-1:0] cycle_len_reg;
  reg              cycle_idle_reg;
  reg  [   EW-1:0] cycle_epoch_reg;
  reg              cut_valid_reg;
  reg  [   TW-1:0] cut_end_reg;
  reg              restart_reg;
  reg  [   EW-1:0] cut_epoch_reg;

  // cycle presented to the walker
  reg  [      2:0] pres_kind_reg;
  reg  [   EW-1:0] pres_epoch_reg;
  reg              pres_swap_reg;
  reg  [   TW-1:0] pres_from_reg;
  reg  [   TW-1:0] pres_end_reg;
  reg  [      2:0] pres_end_kind_reg;

  // landing cycle, prepared in a detour of the sequencer and handed to the walker on its own
  reg              land_mode_reg;
  reg  [      1:0] land_state_reg;
  reg  [   TW-1:0] land_start_reg;
  reg  [   TW-1:0] land_end_reg;
  reg  [      2:0] land_end_kind_reg;
  reg  [   TW-1:0] land_from_reg;
  reg              land_bank_reg;
  reg  [LEN_W-1:0] land_len_reg;
  reg              land_idle_reg;
  reg  [   EW-1:0] land_epoch_reg;
  reg              land_swap_reg;
  reg              lc_high_gt_reg;
  reg              lc_high_eq_reg;
  reg              lc_low_ge_reg;
  reg              lc_epoch_reg;
  reg              lc_ready_reg;
  reg              land_seen_reg;

  wire             took;
  wire             land_book;
  wire             land_want;
  wire [      2:0] prep_next_kind;
  wire             next_swap;
  wire             present;
  wire [   TW-1:0] limit_offset;
  wire             within_limit;
  wire             take_change;

  assign lock_grant = lock_grant_reg;
  assign seq_ready = state_reg != ST_INIT;
  assign cur_valid = land_match || cur_valid_reg;
  assign cur_end = land_match ? land_end_reg : cur_end_reg;
  assign cur_forever = land_match ? (land_end_kind_reg == END_FOREVER) : cur_forever_reg;
  assign run_epoch = run_epoch_reg;
  assign run_valid = run_valid_reg;
  assign run_base = run_base_reg;
  assign run_cycle = run_cycle_reg;
  assign cycle_valid = cycle_valid_reg;
  assign cycle_start = cycle_start_reg;
  assign cycle_end = cycle_end_reg;
  assign cycle_from = cycle_from_reg;
  assign cycle_bank = cycle_bank_reg;
  assign cycle_len = cycle_len_reg;
  assign cycle_idle = cycle_idle_reg;
  assign cycle_epoch = cycle_epoch_reg;
  assign cut_valid = cut_valid_reg;
  assign cut_end = cut_end_reg;
  assign cut_epoch = cut_epoch_reg;
  assign restart = restart_reg;
  assign land_valid = land_state_reg == L_OFFER;
  assign land_start = land_start_reg;
  assign land_end = land_end_reg;
  assign land_from = land_from_reg;
  assign land_bank = land_bank_reg;
  assign land_len = land_len_reg;
  assign land_idle = land_idle_reg;
  assign land_epoch = land_epoch_reg;

  // a landing cycle handed over and a change of its epoch: the change cuts that cycle
  assign land_match = (LAND == 1) && land_state_reg[1] && (change_epoch == land_epoch_reg);

  // the landing cycle is prepared as soon as the position after the step is known
  assign land_want = (LAND != 0) && step_open && post_valid && !post_set && (land_state_reg == L_NONE);

  // in order, the landing cycle is booked once the walker holds it
  assign land_book = (LAND == 1) && (state_reg == ST_WAIT) && !lock_req && !prep_valid_reg &&
      (next_kind_reg == KIND_STEP) && post_valid && !post_set && (land_state_reg == L_HELD);

  assign took = cycle_valid_reg && cycle_ready;
  assign took_swap = (took && pres_swap_reg) || (land_book && land_swap_reg && change_usable);
  assign took_step = (took && (pres_kind_reg == KIND_STEP)) || land_book;
  assign took_from = land_book ? land_from_reg : pres_from_reg;
  assign took_epoch = land_book ? land_epoch_reg : pres_epoch_reg;

  assign prep_next_kind = land_mode_reg ? KIND_STEP : next_kind_reg;

  // a step swaps only a change not yet made before it
  assign next_swap = (prep_next_kind == KIND_STEP) ? (post_swap && change_usable) : (prep_next_kind == KIND_CHANGE);

  // while the calculator works out a change time, no cycle from the commit's CurrentTime on is handed out
  assign present = present_ok_reg && !(commit_wait && hold_reached_reg);

  // candidate limits of a prepared cycle, as offsets from its start
  assign limit_offset = !prep_idle_reg ? {{(TW - CW) {1'b0}}, prep_cycle_reg} : prep_base_wait_reg ? r2_reg : FOREVER;
  assign within_limit = cmp_limit_high_lt_reg || (cmp_limit_high_eq_reg && cmp_limit_low_le_reg);
  assign take_change = prep_change_reg && (prep_idle_reg ? within_limit :
                                           (cmp_within_cycle_reg || (cmp_commit_le_reg && cmp_within_span_reg)));

  // the end offset is read only in the state after the one that loads it, so it takes no reset,
  // which keeps the reset off the enable of its 64 flops
  always @(posedge clk) begin
    if (state_reg == ST_PREP_SEL) begin
      sel_offset_reg <= take_change ? r0_reg : limit_offset;
    end
  end

  alk_list_timer_add #(
      .DEST_W(3)
  ) u_add (
      .clk         (clk),
      .rst         (rst),
      .issue       (add_issue_reg),
      .a           (add_a_reg),
      .b           (add_b_reg),
      .sub         (add_sub_reg),
      .dest        (add_dest_reg),
      .busy        (add_busy),
      .result_valid(add_valid),
      .result_dest (add_dest),
      .result      (add_result)
  );

  always @(posedge clk) begin
    pc_high_gt_reg <= view_time[63:32] > prep_from_reg[63:32];
    pc_high_eq_reg <= view_time[63:32] == prep_from_reg[63:32];
    pc_low_ge_reg <= view_time[31:0] >= prep_from_reg[31:0];
    pc_epoch_reg <= view_epoch == prep_epoch_reg;
    present_ok_reg <= pc_epoch_reg && (pc_high_gt_reg || (pc_high_eq_reg && pc_low_ge_reg));

    hc_high_gt_reg <= view_time[63:32] > current_time[63:32];
    hc_high_eq_reg <= view_time[63:32] == current_time[63:32];
    hc_low_ge_reg <= view_time[31:0] >= current_time[31:0];
    hc_epoch_reg <= view_epoch == change_epoch;
    hold_reached_reg <= hc_epoch_reg && (hc_high_gt_reg || (hc_high_eq_reg && hc_low_ge_reg));

    lc_high_gt_reg <= view_time[63:32] > land_from_reg[63:32];
    lc_high_eq_reg <= view_time[63:32] == land_from_reg[63:32];
    lc_low_ge_reg <= view_time[31:0] >= land_from_reg[31:0];
    lc_epoch_reg <= view_epoch == land_epoch_reg;
    lc_ready_reg <= land_state_reg == L_READY;
    land_seen_reg    <= (land_state_reg == L_READY) && lc_ready_reg && lc_epoch_reg &&
        (lc_high_gt_reg || (lc_high_eq_reg && lc_low_ge_reg));
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= ST_INIT;
      count_reg       <= 3'd0;
      lock_grant_reg  <= 1'b0;
      add_issue_reg   <= 1'b0;
      cur_valid_reg   <= 1'b0;
      cur_end_reg     <= {TW{1'b0}};
      cur_forever_reg <= 1'b0;
      next_kind_reg   <= KIND_NONE;
      prep_valid_reg  <= 1'b0;
      run_valid_reg   <= 1'b0;
      run_base_reg    <= {TW{1'b0}};
      run_cycle_reg   <= {CW{1'b0}};
      run_span_reg    <= {(CW + 1) {1'b0}};
      run_len_reg     <= {LEN_W{1'b0}};
      run_bank_reg    <= 1'b0;
      run_epoch_reg   <= {EW{1'b0}};
      cycle_valid_reg <= 1'b0;
      cut_valid_reg   <= 1'b0;
      restart_reg     <= 1'b0;
      land_mode_reg   <= 1'b0;
      land_state_reg  <= L_NONE;
    end else begin
      add_issue_reg  <= 1'b0;
      cut_valid_reg  <= 1'b0;
      restart_reg    <= 1'b0;
      lock_grant_reg <= (state_reg == ST_WAIT) && lock_req;

      if (add_valid) begin
        case (add_dest)
          DEST_R0: r0_reg <= add_result;
          DEST_R1: r1_reg <= add_result;
          DEST_R2: r2_reg <= add_result;
          DEST_R3: r3_negative_reg <= add_result[63];
          default: r4_reg <= add_result;
        endcase
      end

      // hand-over, the only place where the walker's schedule changes, so a later cut never undoes it
      if (took) begin
        cycle_valid_reg <= 1'b0;
        prep_valid_reg  <= 1'b0;
        run_epoch_reg   <= pres_epoch_reg;
        if (pres_swap_reg) begin
          run_valid_reg <= admin_enable;
          run_base_reg  <= admin_base;
          run_cycle_reg <= admin_cycle;
          run_span_reg  <= admin_span;
          run_len_reg   <= admin_len;
          run_bank_reg  <= !run_bank_reg;
        end
        if (LAND == 2 && pres_kind_reg == KIND_STEP) begin
          land_state_reg <= L_NONE;
        end
        cur_valid_reg   <= 1'b1;
        cur_end_reg     <= pres_end_reg;
        cur_forever_reg <= pres_end_kind_reg == END_FOREVER;
        next_start_reg  <= pres_end_reg;
        case (pres_end_kind_reg)
          END_CYCLE:  next_kind_reg <= KIND_NORMAL;
          END_BASE:   next_kind_reg <= KIND_NORMAL;
          END_CHANGE: next_kind_reg <= KIND_CHANGE;
          END_STEP:   next_kind_reg <= KIND_STEP;
          default:    next_kind_reg <= KIND_NONE;
        endcase
      end

      // The landing cycle is booked in order, after the last cycle before the step. The change
      // swaps here only if no cycle before the step made it.
      if (land_book) begin
        land_state_reg <= L_NONE;
        run_epoch_reg  <= land_epoch_reg;
        if (land_swap_reg && change_usable) begin
          run_valid_reg <= admin_enable;
          run_base_reg  <= admin_base;
          run_cycle_reg <= admin_cycle;
          run_span_reg  <= admin_span;
          run_len_reg   <= admin_len;
          run_bank_reg  <= !run_bank_reg;
        end
        cur_valid_reg   <= 1'b1;
        cur_end_reg     <= land_end_reg;
        cur_forever_reg <= land_end_kind_reg == END_FOREVER;
        next_start_reg  <= land_end_reg;
        case (land_end_kind_reg)
          END_CYCLE:  next_kind_reg <= KIND_NORMAL;
          END_BASE:   next_kind_reg <= KIND_NORMAL;
          END_CHANGE: next_kind_reg <= KIND_CHANGE;
          default:    next_kind_reg <= KIND_NONE;
        endcase
      end

      if (land_state_reg == L_READY && (LAND == 2 || land_seen_reg) && !lock_req &&
          !(commit_wait && hold_reached_reg)) begin
        land_state_reg <= L_OFFER;
      end
      if (land_valid && land_ready) begin
        land_state_reg <= L_HELD;
      end

      case (state_reg)
        ST_INIT: begin
          if (view_ready) begin
            run_epoch_reg  <= view_epoch;
            next_kind_reg  <= KIND_IDLE;
            next_start_reg <= view_time;
            state_reg      <= ST_WAIT;
          end
        end

        // under the lock only the change unit's actions are taken
        ST_WAIT: begin
          if (lock_req) begin
            if (act_drop) begin
              prep_valid_reg <= 1'b0;
              if (land_state_reg == L_READY) begin
                land_state_reg <= L_NONE;
              end
            end
            if (act_cut && land_match) begin
              cut_valid_reg     <= 1'b1;
              cut_end_reg       <= act_time;
              cut_epoch_reg     <= land_epoch_reg;
              land_end_reg      <= act_time;
              land_end_kind_reg <= END_CHANGE;
            end else if (act_cut) begin
              cut_valid_reg   <= 1'b1;
              cut_end_reg     <= act_time;
              cut_epoch_reg   <= run_epoch_reg;
              cur_end_reg     <= act_time;
              cur_forever_reg <= 1'b0;
              next_kind_reg   <= act_step ? KIND_STEP : KIND_CHANGE;
              if (!act_step) begin
                next_start_reg <= act_time;
              end
            end
            if (act_next && land_match) begin
              if (land_end_kind_reg == END_CYCLE || land_end_kind_reg == END_BASE) begin
                land_end_kind_reg <= END_CHANGE;
              end
            end else if (act_next && next_kind_reg == KIND_NORMAL) begin
              next_kind_reg  <= KIND_CHANGE;
              next_start_reg <= act_time;
            end
            if (act_set) begin
              restart_reg    <= 1'b1;
              run_epoch_reg  <= act_epoch;
              cur_valid_reg  <= 1'b0;
              next_kind_reg  <= KIND_STEP;
              prep_valid_reg <= 1'b0;
              land_state_reg <= L_NONE;
            end
          end else if (land_want) begin
            prep_valid_reg <= 1'b0;
            land_mode_reg  <= 1'b1;
            state_reg      <= ST_PREP;
          end else if (LAND == 1 && next_kind_reg == KIND_STEP && !post_set) begin
            // the landing cycle goes to the walker on its own and is booked above
          end else if (!prep_valid_reg) begin
            if (next_kind_reg != KIND_NONE && !(next_kind_reg == KIND_STEP && !post_valid)) begin
              state_reg <= ST_PREP;
            end
          end else if (present) begin
            cycle_valid_reg   <= 1'b1;
            cycle_start_reg   <= prep_start_reg;
            cycle_end_reg     <= prep_end_reg;
            cycle_from_reg    <= prep_from_reg;
            cycle_bank_reg    <= prep_bank_reg;
            cycle_len_reg     <= prep_len_reg;
            cycle_idle_reg    <= prep_idle_reg;
            cycle_epoch_reg   <= prep_epoch_reg;
            restart_reg       <= (prep_kind_reg == KIND_STEP) && !post_set;
            pres_kind_reg     <= prep_kind_reg;
            pres_epoch_reg    <= prep_epoch_reg;
            pres_swap_reg     <= prep_swap_reg;
            pres_from_reg     <= prep_from_reg;
            pres_end_reg      <= prep_end_reg;
            pres_end_kind_reg <= prep_end_kind_reg;
            state_reg         <= ST_PRESENT;
          end
        end

        // preparation of the next cycle
        ST_PREP: begin
          prep_kind_reg  <= prep_next_kind;
          prep_swap_reg  <= next_swap;
          prep_epoch_reg <= (prep_next_kind == KIND_STEP) ? post_epoch : run_epoch_reg;
          if (next_swap) begin
            prep_base_reg  <= admin_base;
            prep_cycle_reg <= admin_cycle;
            prep_span_reg  <= admin_span;
            prep_len_reg   <= admin_len;
            prep_bank_reg  <= !run_bank_reg;
          end else begin
            prep_base_reg  <= run_base_reg;
            prep_cycle_reg <= run_cycle_reg;
            prep_span_reg  <= run_span_reg;
            prep_len_reg   <= run_len_reg;
            prep_bank_reg  <= run_bank_reg;
          end
          prep_base_wait_reg <= 1'b0;
          case (prep_next_kind)
            KIND_NORMAL: begin
              prep_idle_reg  <= 1'b0;
              prep_start_reg <= next_start_reg;
              prep_from_reg  <= next_start_reg;
            end
            KIND_CHANGE: begin
              prep_idle_reg  <= !admin_enable;
              prep_start_reg <= next_start_reg;
              prep_from_reg  <= next_start_reg;
            end
            KIND_STEP: begin
              prep_idle_reg <= !post_run || post_future;
              prep_base_wait_reg <= post_run && post_future;
              prep_start_reg <= (post_run && !post_future) ? post_start : post_from;
              prep_from_reg <= post_from;
            end
            default: begin
              prep_idle_reg  <= 1'b1;
              prep_start_reg <= next_start_reg;
              prep_from_reg  <= next_start_reg;
            end
          endcase
          prep_change_reg <= change_usable && !next_swap &&
              ((prep_next_kind == KIND_STEP) ? (change_epoch == post_epoch || change_epoch == run_epoch_reg)
                                            : (change_epoch == run_epoch_reg));
          prep_commit_zero_reg <= (prep_next_kind == KIND_STEP) && (change_epoch != post_epoch);
          prep_step_reg <= step_open && (prep_next_kind != KIND_STEP);
          count_reg <= 3'd0;
          state_reg <= ST_PREP_OPS;
        end

        ST_PREP_OPS: begin
          count_reg     <= count_reg + 3'd1;
          add_issue_reg <= 1'b1;
          add_sub_reg   <= 1'b1;
          case (count_reg)
            3'd0: begin
              add_a_reg    <= change_time;
              add_b_reg    <= ~prep_start_reg;
              add_dest_reg <= DEST_R0;
            end
            3'd1: begin
              add_a_reg    <= step_at;
              add_b_reg    <= ~prep_start_reg;
              add_dest_reg <= DEST_R1;
            end
            3'd2: begin
              add_a_reg    <= prep_base_reg;
              add_b_reg    <= ~prep_start_reg;
              add_dest_reg <= DEST_R2;
            end
            3'd3: begin
              add_a_reg    <= prep_start_reg;
              add_b_reg    <= ~current_time;
              add_dest_reg <= DEST_R3;
            end
            default: begin
              add_a_reg    <= prep_start_reg;
              add_b_reg    <= {{(TW - CW) {1'b0}}, prep_cycle_reg};
              add_sub_reg  <= 1'b0;
              add_dest_reg <= DEST_R4;
              state_reg    <= ST_PREP_WAIT;
            end
          endcase
        end

        ST_PREP_WAIT: begin
          if (!add_busy) begin
            state_reg <= ST_PREP_CMP;
          end
        end

        ST_PREP_CMP: begin
          cmp_within_cycle_reg  <= (r0_reg[63:32] == 32'd0) && (r0_reg[31:0] <= prep_cycle_reg);
          cmp_within_span_reg   <= (r0_reg[63:33] == 31'd0) && (r0_reg[32:0] <= prep_span_reg);
          cmp_limit_high_lt_reg <= r0_reg[63:32] < limit_offset[63:32];
          cmp_limit_high_eq_reg <= r0_reg[63:32] == limit_offset[63:32];
          cmp_limit_low_le_reg  <= r0_reg[31:0] <= limit_offset[31:0];
          cmp_commit_le_reg     <= prep_commit_zero_reg || !r3_negative_reg;
          cmp_step_passed_reg   <= r1_reg[63] || (r1_reg == {TW{1'b0}});
          state_reg             <= ST_PREP_SEL;
        end

        // the change ends the cycle if it falls inside it, or within the extension once the change is
        // pending at the cycle's start
        ST_PREP_SEL: begin
          if (prep_step_reg && cmp_step_passed_reg) begin
            next_kind_reg <= KIND_STEP;
            state_reg     <= ST_WAIT;
          end else begin
            sel_change_reg <= take_change;
            state_reg      <= ST_PREP_STEP;
          end
        end

        ST_PREP_STEP: begin
          step_high_lt_reg <= r1_reg[63:32] < sel_offset_reg[63:32];
          step_high_eq_reg <= r1_reg[63:32] == sel_offset_reg[63:32];
          step_low_lt_reg  <= r1_reg[31:0] < sel_offset_reg[31:0];
          state_reg        <= ST_PREP_END;
        end

        ST_PREP_END: begin
          if (prep_step_reg && (step_high_lt_reg || (step_high_eq_reg && step_low_lt_reg))) begin
            prep_end_reg      <= step_at;
            prep_end_kind_reg <= END_STEP;
          end else if (sel_change_reg) begin
            prep_end_reg      <= change_time;
            prep_end_kind_reg <= END_CHANGE;
          end else if (!prep_idle_reg) begin
            prep_end_reg      <= r4_reg;
            prep_end_kind_reg <= END_CYCLE;
          end else if (prep_base_wait_reg) begin
            prep_end_reg      <= prep_base_reg;
            prep_end_kind_reg <= END_BASE;
          end else begin
            prep_end_reg      <= FOREVER;
            prep_end_kind_reg <= END_FOREVER;
          end
          if (land_mode_reg) begin
            state_reg <= ST_LAND_SAVE;
          end else begin
            prep_valid_reg <= 1'b1;
            state_reg      <= ST_WAIT;
          end
        end

        ST_LAND_SAVE: begin
          land_mode_reg     <= 1'b0;
          land_state_reg    <= L_READY;
          land_start_reg    <= prep_start_reg;
          land_end_reg      <= prep_end_reg;
          land_end_kind_reg <= prep_end_kind_reg;
          land_from_reg     <= prep_from_reg;
          land_bank_reg     <= prep_bank_reg;
          land_len_reg      <= prep_len_reg;
          land_idle_reg     <= prep_idle_reg;
          land_epoch_reg    <= prep_epoch_reg;
          land_swap_reg     <= prep_swap_reg;
          state_reg         <= (cycle_valid_reg && !took) ? ST_PRESENT : ST_WAIT;
        end

        ST_PRESENT: begin
          if (took) begin
            state_reg <= ST_WAIT;
          end else if (land_want) begin
            land_mode_reg <= 1'b1;
            state_reg     <= ST_PREP;
          end
        end

        default: state_reg <= ST_WAIT;
      endcase
    end
  end

endmodule
