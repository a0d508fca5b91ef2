`include "alk_defs.vh"

module alk_list_timer_change #(
    parameter LEN_W = 11
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [`ALK_STIME_W-1:0] view_time,
    input  wire [`ALK_EPOCH_W-1:0] view_epoch,
    input  wire [`ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                    step_pending,
    input  wire [`ALK_STIME_W-1:0] step_at,
    input  wire [`ALK_STIME_W-1:0] step_offset,
    input  wire [`ALK_EPOCH_W-1:0] step_epoch,
    input  wire                    commit_valid,
    input  wire [`ALK_STIME_W-1:0] commit_time,
    input  wire [`ALK_STIME_W-1:0] adm_base,
    input  wire [`ALK_CYCLE_W-1:0] adm_cycle,
    input  wire [`ALK_CYCLE_W-1:0] adm_ext,
    input  wire [       LEN_W-1:0] adm_len,
    input  wire                    adm_enable,
    input  wire                    pending,
    output wire                    commit_taken,
    output wire                    change_error,
    // admin parameters taken at the commit
    output wire [`ALK_STIME_W-1:0] admin_base,
    output wire [`ALK_CYCLE_W-1:0] admin_cycle,
    output wire [`ALK_CYCLE_W-1:0] admin_ext,
    output wire [  `ALK_CYCLE_W:0] admin_span,
    output wire [       LEN_W-1:0] admin_len,
    output wire                    admin_enable,
    // calculator client
    output wire                    calc_req_valid,
    input  wire                    calc_req_ready,
    output wire [`ALK_STIME_W-1:0] calc_req_base,
    output wire [`ALK_CYCLE_W-1:0] calc_req_cycle,
    output wire [`ALK_STIME_W-1:0] calc_req_now,
    input  wire                    calc_resp_valid,
    input  wire                    calc_resp_future,
    input  wire [`ALK_STIME_W-1:0] calc_resp_start,
    // pending change and the position after a step
    output wire                    change_usable,
    output wire                    commit_wait,
    output wire [`ALK_STIME_W-1:0] current_time,
    output wire [`ALK_STIME_W-1:0] change_time,
    output wire [`ALK_EPOCH_W-1:0] change_epoch,
    output wire                    step_open,
    output wire                    post_valid,
    output wire                    post_set,
    output wire [`ALK_EPOCH_W-1:0] post_epoch,
    output wire [`ALK_STIME_W-1:0] post_from,
    output wire                    post_swap,
    output wire                    post_run,
    output wire                    post_future,
    output wire [`ALK_STIME_W-1:0] post_start,
    // sequencer state, read under the lock
    input  wire                    seq_ready,
    input  wire                    cur_valid,
    input  wire [`ALK_STIME_W-1:0] cur_end,
    input  wire                    cur_forever,
    input  wire [`ALK_EPOCH_W-1:0] run_epoch,
    input  wire                    run_valid,
    input  wire [`ALK_STIME_W-1:0] run_base,
    input  wire [`ALK_CYCLE_W-1:0] run_cycle,
    input  wire                    took_swap,
    input  wire                    took_step,
    input  wire [`ALK_EPOCH_W-1:0] took_epoch,
    input  wire                    land_match,
    // lock of the sequencer and what is done under it
    output wire                    lock_req,
    input  wire                    lock_grant,
    output wire                    act_drop,
    output wire                    act_cut,
    output wire                    act_next,
    output wire                    act_set,
    output wire                    act_step,
    output wire [`ALK_STIME_W-1:0] act_time,
    output wire [`ALK_EPOCH_W-1:0] act_epoch
);

  localparam TW = `ALK_STIME_W;
  localparam EW = `ALK_EPOCH_W;
  localparam CW = `ALK_CYCLE_W;

  // a change time closer than this to the view time is refused, the walker may already be past it
  localparam [TW-1:0] CHANGE_MARGIN = 64'd64;

  localparam [2:0] DEST_R0 = 3'd0;
  localparam [2:0] DEST_R1 = 3'd1;
  localparam [2:0] DEST_R2 = 3'd2;
  localparam [2:0] DEST_R3 = 3'd3;
  localparam [2:0] DEST_CURRENT = 3'd4;
  localparam [2:0] DEST_CHANGE = 3'd5;
  localparam [2:0] DEST_POST = 3'd6;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_COMMIT_OP = 4'd1;
  localparam [3:0] ST_COMMIT_REQ = 4'd2;
  localparam [3:0] ST_COMMIT_RESP = 4'd3;
  localparam [3:0] ST_COMMIT_TIME = 4'd4;
  localparam [3:0] ST_COMMIT_CHECK = 4'd5;
  localparam [3:0] ST_COMMIT_LOCK = 4'd6;
  localparam [3:0] ST_COMMIT_END = 4'd7;
  localparam [3:0] ST_RELEASE = 4'd8;
  localparam [3:0] ST_STEP_LOCK = 4'd9;
  localparam [3:0] ST_STEP_OP = 4'd10;
  localparam [3:0] ST_STEP_CUT = 4'd11;
  localparam [3:0] ST_SET_LOCK = 4'd12;
  localparam [3:0] ST_STEP_SELECT = 4'd13;
  localparam [3:0] ST_STEP_DECIDE = 4'd14;
  localparam [3:0] ST_STEP_CALC = 4'd15;

  reg  [      3:0] state_reg;
  reg              resp_wait_reg;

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
  reg              r2_negative_reg;
  reg              r3_negative_reg;

  // admin parameters
  reg  [   TW-1:0] admin_base_reg;
  reg  [   CW-1:0] admin_cycle_reg;
  reg  [   CW-1:0] admin_ext_reg;
  reg  [     CW:0] admin_span_reg;
  reg  [     16:0] span_low_reg;
  reg  [LEN_W-1:0] admin_len_reg;
  reg              admin_enable_reg;

  // commit and change
  reg              commit_req_reg;
  reg  [   TW-1:0] commit_raw_reg;
  reg  [   TW-1:0] commit_offset_reg;
  reg              commit_shift_reg;
  reg  [   EW-1:0] commit_epoch_reg;
  reg  [   TW-1:0] current_time_reg;
  reg              change_due_reg;
  reg              change_known_reg;
  reg  [   TW-1:0] change_time_reg;
  reg  [   EW-1:0] change_epoch_reg;
  reg              error_reg;

  // position after a step or a set
  reg              post_valid_reg;
  reg              post_set_reg;
  reg  [   EW-1:0] post_epoch_reg;
  reg  [   TW-1:0] post_from_reg;
  reg              post_swap_reg;
  reg              post_run_reg;
  reg              post_future_reg;
  reg  [   TW-1:0] post_start_reg;

  // calculator request and answer
  reg              calc_valid_reg;
  reg  [   TW-1:0] calc_base_reg;
  reg  [   CW-1:0] calc_cycle_reg;
  reg  [   TW-1:0] calc_now_reg;
  reg              resp_future_reg;
  reg  [   TW-1:0] resp_start_reg;
  reg              resp_exact_reg;

  // lock actions
  reg              lock_req_reg;
  reg              act_drop_reg;
  reg              act_cut_reg;
  reg              act_next_reg;
  reg              act_set_reg;
  reg              act_step_reg;
  reg  [   TW-1:0] act_time_reg;
  reg  [   EW-1:0] act_epoch_reg;

  wire             admin_bad;
  wire             step_new;
  wire             set_seen;
  wire             cur_beyond;
  wire             cur_at;

  assign commit_taken   = commit_valid && !pending && !admin_bad;
  assign change_error   = error_reg;
  assign admin_base     = admin_base_reg;
  assign admin_cycle    = admin_cycle_reg;
  assign admin_ext      = admin_ext_reg;
  assign admin_span     = admin_span_reg;
  assign admin_len      = admin_len_reg;
  assign admin_enable   = admin_enable_reg;
  assign calc_req_valid = calc_valid_reg;
  assign calc_req_base  = calc_base_reg;
  assign calc_req_cycle = calc_cycle_reg;
  assign calc_req_now   = calc_now_reg;
  assign change_usable  = change_due_reg && change_known_reg;
  assign commit_wait    = change_due_reg && !change_known_reg;
  assign current_time   = current_time_reg;
  assign change_time    = change_time_reg;
  assign change_epoch   = change_epoch_reg;
  assign post_valid     = post_valid_reg;
  assign post_set       = post_set_reg;
  assign post_epoch     = post_epoch_reg;
  assign post_from      = post_from_reg;
  assign post_swap      = post_swap_reg;
  assign post_run       = post_run_reg;
  assign post_future    = post_future_reg;
  assign post_start     = post_start_reg;
  assign lock_req       = lock_req_reg;
  assign act_drop       = act_drop_reg;
  assign act_cut        = act_cut_reg;
  assign act_next       = act_next_reg;
  assign act_set        = act_set_reg;
  assign act_step       = act_step_reg;
  assign act_time       = act_time_reg;
  assign act_epoch      = act_epoch_reg;

  assign admin_bad      = (adm_cycle == {CW{1'b0}}) || (adm_enable && adm_len == {LEN_W{1'b0}});

  // a step is open while the walker still takes cycles of the epoch before it
  assign step_open      = step_pending && (step_epoch != run_epoch) && !post_set_reg;
  assign step_new       = step_open && !post_valid_reg;

  // an epoch change that no step announced is a time set
  assign set_seen       = seq_ready && (view_epoch != run_epoch) && !(step_open && view_epoch == step_epoch);

  // the cycle taken last runs past the instant in r1, or ends exactly there
  assign cur_beyond     = cur_valid && (cur_forever || (!r1_reg[63] && r1_reg != {TW{1'b0}}));
  assign cur_at         = cur_valid && !cur_forever && r1_reg == {TW{1'b0}};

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

  // commit capture, ignored while a change is pending
  always @(posedge clk) begin
    if (commit_taken) begin
      admin_base_reg    <= adm_base;
      admin_cycle_reg   <= adm_cycle;
      admin_ext_reg     <= adm_ext;
      admin_len_reg     <= adm_len;
      admin_enable_reg  <= adm_enable;
      commit_raw_reg    <= commit_time;
      commit_offset_reg <= step_offset;
      commit_shift_reg  <= step_pending && (sched_epoch != step_epoch);
      commit_epoch_reg  <= (step_pending && (sched_epoch != step_epoch)) ? step_epoch : sched_epoch;
    end
  end

  // span in two halves with a registered carry, ready long before the change can use it
  always @(posedge clk) begin
    span_low_reg   <= {1'b0, admin_cycle_reg[15:0]} + {1'b0, admin_ext_reg[15:0]};
    admin_span_reg <= {
      {1'b0, admin_cycle_reg[CW-1:16]} + {1'b0, admin_ext_reg[CW-1:16]} + {16'd0, span_low_reg[16]},
      span_low_reg[15:0]
    };
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= ST_IDLE;
      resp_wait_reg    <= 1'b0;
      add_issue_reg    <= 1'b0;
      commit_req_reg   <= 1'b0;
      change_due_reg   <= 1'b0;
      change_known_reg <= 1'b0;
      change_time_reg  <= {TW{1'b0}};
      change_epoch_reg <= {EW{1'b0}};
      current_time_reg <= {TW{1'b0}};
      error_reg        <= 1'b0;
      post_valid_reg   <= 1'b0;
      post_set_reg     <= 1'b0;
      calc_valid_reg   <= 1'b0;
      lock_req_reg     <= 1'b0;
      act_drop_reg     <= 1'b0;
      act_cut_reg      <= 1'b0;
      act_next_reg     <= 1'b0;
      act_set_reg      <= 1'b0;
    end else begin
      add_issue_reg <= 1'b0;
      error_reg     <= 1'b0;
      act_drop_reg  <= 1'b0;
      act_cut_reg   <= 1'b0;
      act_next_reg  <= 1'b0;
      act_set_reg   <= 1'b0;

      if (commit_valid && !pending) begin
        if (admin_bad) begin
          error_reg <= 1'b1;
        end else begin
          commit_req_reg <= 1'b1;
        end
      end

      if (add_valid) begin
        case (add_dest)
          DEST_R0:      r0_reg <= add_result;
          DEST_R1:      r1_reg <= add_result;
          DEST_R2:      r2_negative_reg <= add_result[63];
          DEST_R3:      r3_negative_reg <= add_result[63];
          DEST_CURRENT: current_time_reg <= add_result;
          DEST_CHANGE:  change_time_reg <= add_result;
          default:      post_from_reg <= add_result;
        endcase
      end

      // hand-over of the sequencer
      if (took_swap) begin
        change_due_reg   <= 1'b0;
        change_known_reg <= 1'b0;
      end
      if (took_step) begin
        post_valid_reg <= 1'b0;
        post_set_reg   <= 1'b0;
        if (change_epoch_reg != took_epoch) begin
          current_time_reg <= {TW{1'b0}};
          change_epoch_reg <= took_epoch;
        end
      end

      case (state_reg)
        ST_IDLE: begin
          if (set_seen) begin
            lock_req_reg <= 1'b1;
            state_reg    <= ST_SET_LOCK;
          end else if (commit_req_reg && seq_ready) begin
            commit_req_reg   <= 1'b0;
            change_due_reg   <= 1'b1;
            change_known_reg <= 1'b0;
            change_epoch_reg <= commit_epoch_reg;
            add_issue_reg    <= 1'b1;
            add_a_reg        <= commit_raw_reg;
            add_b_reg        <= commit_shift_reg ? commit_offset_reg : {TW{1'b0}};
            add_sub_reg      <= 1'b0;
            add_dest_reg     <= DEST_CURRENT;
            state_reg        <= ST_COMMIT_OP;
          end else if (step_new && seq_ready) begin
            post_epoch_reg <= step_epoch;
            add_issue_reg  <= 1'b1;
            add_a_reg      <= step_at;
            add_b_reg      <= step_offset;
            add_sub_reg    <= 1'b0;
            add_dest_reg   <= DEST_POST;
            lock_req_reg   <= 1'b1;
            state_reg      <= ST_STEP_LOCK;
          end
        end

        // change time from the commit's CurrentTime, moved into the next epoch when a step is pending.
        // The sequencer goes on handing out cycles while the calculator answers.
        ST_COMMIT_OP: begin
          if (!add_busy) begin
            calc_valid_reg <= 1'b1;
            calc_base_reg  <= admin_base_reg;
            calc_cycle_reg <= admin_cycle_reg;
            calc_now_reg   <= current_time_reg;
            state_reg      <= ST_COMMIT_REQ;
          end
        end

        ST_COMMIT_REQ: begin
          if (calc_req_ready) begin
            calc_valid_reg <= 1'b0;
            state_reg      <= ST_COMMIT_RESP;
          end
        end

        ST_COMMIT_RESP: begin
          if (calc_resp_valid) begin
            resp_future_reg <= calc_resp_future;
            resp_start_reg  <= calc_resp_start;
            resp_exact_reg  <= calc_resp_start == current_time_reg;
            state_reg       <= ST_COMMIT_TIME;
          end
        end

        ST_COMMIT_TIME: begin
          if (resp_future_reg) begin
            change_time_reg <= admin_base_reg;
          end else if (resp_exact_reg) begin
            change_time_reg <= resp_start_reg;
          end else begin
            add_issue_reg <= 1'b1;
            add_a_reg     <= resp_start_reg;
            add_b_reg     <= {{(TW - CW) {1'b0}}, admin_cycle_reg};
            add_sub_reg   <= 1'b0;
            add_dest_reg  <= DEST_CHANGE;
          end
          state_reg <= ST_COMMIT_CHECK;
        end

        ST_COMMIT_CHECK: begin
          if (!add_busy) begin
            add_issue_reg <= 1'b1;
            add_a_reg     <= change_time_reg;
            add_b_reg     <= ~view_time;
            add_sub_reg   <= 1'b1;
            add_dest_reg  <= DEST_R0;
            lock_req_reg  <= 1'b1;
            state_reg     <= ST_COMMIT_LOCK;
          end
        end

        ST_COMMIT_LOCK: begin
          if (lock_grant) begin
            add_issue_reg <= 1'b1;
            add_a_reg     <= cur_end;
            add_b_reg     <= ~change_time_reg;
            add_sub_reg   <= 1'b1;
            add_dest_reg  <= DEST_R1;
            state_reg     <= ST_COMMIT_END;
          end
        end

        // the cycle taken last is cut at the change or ends there, and a prepared one is redone
        ST_COMMIT_END: begin
          if (!add_busy) begin
            act_drop_reg <= 1'b1;
            act_step_reg <= 1'b0;
            act_time_reg <= change_time_reg;
            state_reg    <= ST_RELEASE;
            if (change_epoch_reg == view_epoch && (r0_reg[63] || r0_reg < CHANGE_MARGIN)) begin
              error_reg      <= 1'b1;
              change_due_reg <= 1'b0;
            end else begin
              change_known_reg <= 1'b1;
              if (change_epoch_reg == run_epoch && step_open) begin
                post_valid_reg <= 1'b0;
              end
              if (change_epoch_reg == run_epoch || land_match) begin
                act_cut_reg  <= cur_beyond;
                act_next_reg <= cur_at;
              end
            end
          end
        end

        ST_RELEASE: begin
          lock_req_reg <= 1'b0;
          state_reg    <= ST_IDLE;
        end

        // step: position after it, and a cut of the cycle taken last at step_at
        ST_STEP_LOCK: begin
          if (lock_grant) begin
            add_issue_reg <= 1'b1;
            add_a_reg     <= cur_end;
            add_b_reg     <= ~step_at;
            add_sub_reg   <= 1'b1;
            add_dest_reg  <= DEST_R1;
            state_reg     <= ST_STEP_OP;
          end
        end

        ST_STEP_OP: begin
          add_issue_reg <= 1'b1;
          add_a_reg     <= step_at;
          add_b_reg     <= ~change_time_reg;
          add_sub_reg   <= 1'b1;
          add_dest_reg  <= DEST_R2;
          state_reg     <= ST_STEP_CUT;
        end

        ST_STEP_CUT: begin
          if (!add_busy) begin
            add_issue_reg <= 1'b1;
            add_a_reg     <= post_from_reg;
            add_b_reg     <= ~change_time_reg;
            add_sub_reg   <= 1'b1;
            add_dest_reg  <= DEST_R3;
            act_drop_reg  <= 1'b1;
            act_cut_reg   <= cur_beyond;
            act_step_reg  <= 1'b1;
            act_time_reg  <= step_at;
            state_reg     <= ST_STEP_SELECT;
          end
        end

        // a time set: abandon the cycle in progress and re-derive at the current view time
        ST_SET_LOCK: begin
          if (lock_grant) begin
            act_set_reg    <= 1'b1;
            act_epoch_reg  <= view_epoch;
            post_set_reg   <= 1'b1;
            post_valid_reg <= 1'b0;
            post_epoch_reg <= view_epoch;
            post_from_reg  <= view_time;
            if (change_due_reg) begin
              current_time_reg <= {TW{1'b0}};
              change_epoch_reg <= view_epoch;
            end
            add_issue_reg <= 1'b1;
            add_a_reg     <= view_time;
            add_b_reg     <= ~change_time_reg;
            add_sub_reg   <= 1'b1;
            add_dest_reg  <= DEST_R3;
            state_reg     <= ST_STEP_SELECT;
          end
        end

        ST_STEP_SELECT: begin
          if (!add_busy) begin
            state_reg <= ST_STEP_DECIDE;
          end
        end

        // the change is made at the step when the step jumps to or past its change time
        ST_STEP_DECIDE: begin
          if (change_usable && (!r3_negative_reg ||
                                (!post_set_reg && change_epoch_reg == run_epoch && !r2_negative_reg))) begin
            post_swap_reg  <= 1'b1;
            post_run_reg   <= admin_enable_reg;
            calc_base_reg  <= admin_base_reg;
            calc_cycle_reg <= admin_cycle_reg;
            calc_valid_reg <= admin_enable_reg;
          end else begin
            post_swap_reg  <= 1'b0;
            post_run_reg   <= run_valid;
            calc_base_reg  <= run_base;
            calc_cycle_reg <= run_cycle;
            calc_valid_reg <= run_valid;
          end
          calc_now_reg <= post_from_reg;
          lock_req_reg <= 1'b0;
          resp_wait_reg <= 1'b0;
          state_reg    <= ST_STEP_CALC;
        end

        ST_STEP_CALC: begin
          if (!calc_valid_reg && !resp_wait_reg) begin
            post_valid_reg <= 1'b1;
            state_reg      <= ST_IDLE;
          end else if (calc_valid_reg && calc_req_ready) begin
            calc_valid_reg <= 1'b0;
            resp_wait_reg  <= 1'b1;
          end else if (resp_wait_reg && calc_resp_valid) begin
            post_future_reg <= calc_resp_future;
            post_start_reg  <= calc_resp_start;
            post_valid_reg  <= 1'b1;
            resp_wait_reg   <= 1'b0;
            state_reg       <= ST_IDLE;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

endmodule
