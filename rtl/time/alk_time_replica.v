`include "alk_defs.vh"
`include "alk_time.vh"

module alk_time_replica (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      corr_valid,
    input  wire [`ALK_TM_CORR_W-1:0] corr_data,
    output wire                      mark_valid,
    input  wire                      mark_ready,
    output wire [`ALK_TM_MARK_W-1:0] mark_data,
    output wire                      mark_toggle,
    input  wire                      lock_core,
    input  wire                      step_valid,
    input  wire [`ALK_TM_STEP_W-1:0] step_data,
    output wire [   `ALK_TIME_W-1:0] mac_time,
    output wire [  `ALK_STIME_W-1:0] mac_sched_ns,
    output wire [  `ALK_EPOCH_W-1:0] mac_epoch,
    output wire                      mac_step_pending,
    output wire [  `ALK_STIME_W-1:0] mac_step_at,
    output wire                      mac_time_valid
);

  localparam GW = `ALK_TM_GEN_W;
  localparam PW = `ALK_TM_PERIOD_W;
  localparam AW = `ALK_TM_ADJ_W;
  localparam IW = `ALK_INCR_W;
  localparam SW = `ALK_SEC_W;
  localparam SLEW_W = 19;
  localparam [AW-1:0] SLEW_MAX = 28'sd131072;
  localparam [AW-1:0] SLEW_MIN = -28'sd131072;
  localparam [33:0] ONE_SECOND = 34'd1000000000;
  localparam [33:0] TWO_SECONDS = 34'd2000000000;
  localparam [1:0] ARM_IDLE = 2'd0;
  localparam [1:0] ARM_OFFSET = 2'd1;
  localparam [1:0] ARM_READY = 2'd2;
  localparam [1:0] ARM_SEC = 2'd3;

  reg  [              SW-1:0] sec_reg;
  reg  [              SW-1:0] sec_plus_reg;
  reg  [                31:0] ns_reg;
  reg  [                31:0] frac_reg;
  reg  [              IW-1:0] nom_reg;
  reg  [  `ALK_TM_TRIM_W-1:0] trim_reg;
  reg  [              IW-1:0] incr_reg;
  reg  [              IW-1:0] count_incr_reg;
  reg  [              AW-1:0] pend_reg;
  reg  [              GW-1:0] last_gen_reg;
  reg  [              GW-1:0] target_gen_reg;
  reg  [              GW-1:0] applied_gen_reg;
  reg                         load_pend_reg;
  reg  [`ALK_TIME_FULL_W-1:0] load_value_reg;
  reg  [    `ALK_STIME_W-1:0] load_flat_reg;
  reg  [    `ALK_STIME_W-1:0] flat_reg;
  reg  [    `ALK_EPOCH_W-1:0] epoch_reg;
  reg  [              PW-1:0] load_period_reg;
  reg                         loaded_reg;
  reg  [                 2:0] phase_reg;
  reg  [              PW-1:0] period_reg;
  reg                         toggle_reg;
  reg                         send_reg;
  reg  [                95:0] mark_time_reg;
  reg  [              PW-1:0] mark_period_reg;
  reg  [              GW-1:0] mark_gen_reg;
  reg  [    `ALK_EPOCH_W-1:0] mark_epoch_reg;
  reg                         valid_reg;
  reg  [    `ALK_EPOCH_W-1:0] load_epoch_reg;
  reg                         load_done_reg;

  // pending step and the shadow count that runs the offset ahead
  reg                         held_reg;
  reg  [                 1:0] arm_reg;
  reg  [              SW-1:0] jump_sec_reg;
  reg  [              SW-1:0] jump_sec_step_reg;
  reg  [                31:0] jump_ns_reg;
  reg  [    `ALK_STIME_W-1:0] jump_flat_reg;
  reg  [    `ALK_STIME_W-1:0] remain_reg;
  reg  [                 1:0] offset_wraps_reg;

  wire                        lock_mac;
  wire                        new_event;
  wire [              AW-1:0] adj_in;
  wire [          SLEW_W-1:0] slew;
  wire [              AW-1:0] pend_next;
  wire                        load_arrive;
  wire [              PW-1:0] load_distance;
  wire                        load_now;
  wire                        load_late;
  wire                        load_pend_next;
  wire [              GW-1:0] target_gen_next;
  wire [              GW-1:0] applied_gen_next;
  wire [                32:0] frac_sum;
  wire [                32:0] ns_sum;
  wire [                32:0] ns_wrapped;
  wire                        wrap;
  wire [              SW-1:0] sec_next;
  wire [                31:0] ns_next;
  wire [                31:0] frac_next;
  wire [              SW-1:0] load_sec;
  wire                        period_end;
  wire                        mark_go;
  wire [                 8:0] advance;
  wire [    `ALK_STIME_W-1:0] flat_count;
  wire [              SW-1:0] sec_count;
  wire [                31:0] ns_count;
  wire [    `ALK_STIME_W-1:0] flat_next;
  wire [              SW-1:0] sec_plus_next;
  wire [    `ALK_EPOCH_W-1:0] epoch_next;

  wire [    `ALK_STIME_W-1:0] step_at;
  wire [    `ALK_STIME_W-1:0] step_offset;
  wire [              SW-1:0] step_sec;
  wire [                29:0] step_ns;
  wire [    `ALK_EPOCH_W-1:0] step_epoch;
  wire                        step_follows;
  wire                        arm_go;
  wire                        due;
  wire                        apply;
  wire [                32:0] jump_ns_sum;
  wire [                32:0] jump_ns_wrapped;
  wire                        jump_wrap;
  wire [              SW-1:0] jump_sec_next;
  wire [              SW-1:0] jump_sec_plus;
  (* keep *)wire [              SW-1:0] jump_sec_one;
  (* keep *)wire [              SW-1:0] jump_sec_two;
  (* keep *)wire [              SW-1:0] jump_step_sec;
  (* keep *)wire [              SW-1:0] jump_step_sec_one;
  wire [                31:0] jump_ns_next;
  wire [    `ALK_STIME_W-1:0] jump_flat_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the sign and the low 32 bits of the candidates are used
  wire [                33:0] offset_sum0;
  wire [                33:0] offset_sum1;
  wire [                33:0] offset_sum2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 1:0] offset_wraps;
  wire [                31:0] offset_ns;

  // correction intake
  assign new_event = corr_valid && (corr_data[`ALK_TM_CORR_GEN] != last_gen_reg);
  assign adj_in = (new_event && !corr_data[`ALK_TM_CORR_LOAD]) ? corr_data[`ALK_TM_CORR_ADJ] : {AW{1'b0}};
  assign load_arrive = new_event && corr_data[`ALK_TM_CORR_LOAD];
  assign target_gen_next = new_event ? corr_data[`ALK_TM_CORR_GEN] : target_gen_reg;

  // phase slew, at most 2 ns per cycle so the replica never runs backwards
  assign slew = ($signed(
      pend_reg
  ) > $signed(
      SLEW_MAX
  )) ? SLEW_MAX[SLEW_W-1:0] : ($signed(
      pend_reg
  ) < $signed(
      SLEW_MIN
  )) ? SLEW_MIN[SLEW_W-1:0] : pend_reg[SLEW_W-1:0];
  assign pend_next = pend_reg - {{(AW - SLEW_W) {slew[SLEW_W-1]}}, slew} + adj_in;

  // load of an absolute time at a period boundary
  assign period_end = (phase_reg == 3'd7);
  assign load_distance = load_period_reg - period_reg - 1'b1;
  assign load_now = load_pend_reg && period_end && (load_distance == {PW{1'b0}});
  assign load_late = load_pend_reg && load_distance[PW-1];
  assign load_pend_next = load_arrive || (load_pend_reg && !load_now && !load_late);

  // a generation counts as applied once its slew or load is done
  assign applied_gen_next = (!load_pend_next && (pend_next == {AW{1'b0}})) ? target_gen_next
                                                                          : applied_gen_reg;

  always @(posedge clk) begin
    if (rst) begin
      nom_reg         <= {IW{1'b0}};
      trim_reg        <= {`ALK_TM_TRIM_W{1'b0}};
      incr_reg        <= {IW{1'b0}};
      count_incr_reg  <= {IW{1'b0}};
      pend_reg        <= {AW{1'b0}};
      last_gen_reg    <= {GW{1'b0}};
      target_gen_reg  <= {GW{1'b0}};
      applied_gen_reg <= {GW{1'b0}};
      load_pend_reg   <= 1'b0;
      load_period_reg <= {PW{1'b0}};
    end else begin
      if (corr_valid) begin
        nom_reg  <= corr_data[`ALK_TM_CORR_NOM];
        trim_reg <= corr_data[`ALK_TM_CORR_TRIM];
      end
      if (new_event) begin
        last_gen_reg <= corr_data[`ALK_TM_CORR_GEN];
      end
      if (load_arrive) begin
        load_period_reg <= corr_data[`ALK_TM_CORR_PERIOD];
      end
      incr_reg        <= nom_reg + {{(IW - `ALK_TM_TRIM_W) {trim_reg[`ALK_TM_TRIM_W-1]}}, trim_reg};
      count_incr_reg  <= incr_reg + {{(IW - SLEW_W - 16) {slew[SLEW_W-1]}}, slew, 16'b0};
      pend_reg        <= pend_next;
      target_gen_reg  <= target_gen_next;
      applied_gen_reg <= applied_gen_next;
      load_pend_reg   <= load_pend_next;
    end
  end

  always @(posedge clk) begin
    if (load_arrive) begin
      load_value_reg <= corr_data[`ALK_TM_CORR_VALUE];
      load_flat_reg  <= corr_data[`ALK_TM_CORR_FLAT];
    end
  end

  // replica count
  assign frac_sum = {1'b0, frac_reg} + {1'b0, count_incr_reg[31:0]};
  assign advance = {1'b0, count_incr_reg[IW-1:32]} + {8'd0, frac_sum[32]};
  assign ns_sum = {1'b0, ns_reg} + {24'b0, advance};
  assign ns_wrapped = ns_sum - {1'b0, `ALK_TM_NS_PER_SEC};
  assign wrap = !ns_wrapped[32];
  assign load_sec = load_value_reg[`ALK_TIME_FULL_W-1:64];

  // the plain count, without a load or a step
  assign ns_count = wrap ? ns_wrapped[31:0] : ns_sum[31:0];
  assign sec_count = wrap ? sec_plus_reg : sec_reg;
  assign flat_count = flat_reg + {{(`ALK_STIME_W - 9) {1'b0}}, advance};

  assign frac_next = load_now ? load_value_reg[31:0] : frac_sum[31:0];
  assign ns_next = load_now ? load_value_reg[63:32] : (apply ? jump_ns_next : ns_count);
  assign sec_next = load_now ? load_sec : (apply ? jump_sec_next : sec_count);
  assign flat_next = load_now ? load_flat_reg : (apply ? jump_flat_next : flat_count);
  assign sec_plus_next = load_now ? load_sec + 1'b1 : (apply ? jump_sec_plus : sec_reg + 1'b1);
  assign epoch_next = load_now ? load_epoch_reg : (apply ? step_epoch : epoch_reg);

  always @(posedge clk) begin
    if (load_arrive) begin
      load_epoch_reg <= corr_data[`ALK_TM_CORR_EPOCH];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sec_reg       <= {SW{1'b0}};
      sec_plus_reg  <= {{(SW - 1) {1'b0}}, 1'b1};
      ns_reg        <= 32'd0;
      frac_reg      <= 32'd0;
      flat_reg      <= {`ALK_STIME_W{1'b0}};
      epoch_reg     <= {`ALK_EPOCH_W{1'b0}};
      loaded_reg    <= 1'b0;
      load_done_reg <= 1'b0;
    end else begin
      sec_reg       <= sec_next;
      sec_plus_reg  <= sec_plus_next;
      ns_reg        <= ns_next;
      frac_reg      <= frac_next;
      flat_reg      <= flat_next;
      epoch_reg     <= epoch_next;
      load_done_reg <= load_now;
      if (load_now) begin
        loaded_reg <= 1'b1;
      end
    end
  end

  // pending step, held as long as the crossing shows it
  assign step_at = step_data[`ALK_TM_STEP_AT];
  assign step_offset = step_data[`ALK_TM_STEP_OFFSET];
  assign step_sec = step_data[`ALK_TM_STEP_SEC];
  assign step_ns = step_data[`ALK_TM_STEP_NS];
  assign step_epoch = step_data[`ALK_TM_STEP_EPOCH];
  assign step_follows = held_reg && (step_epoch == epoch_reg + 1'b1);

  // the shadow is armed from a loaded count, when the step arrives or after a load
  assign arm_go = loaded_reg && !load_now &&
      ((step_valid && step_data[`ALK_TM_STEP_PENDING]) || (load_done_reg && held_reg && !step_valid));

  // the step applies in the cycle whose advance takes the schedule time to step_at or beyond
  assign due = remain_reg[`ALK_STIME_W-1] ||
      ((remain_reg[`ALK_STIME_W-2:9] == {(`ALK_STIME_W - 10) {1'b0}}) && (remain_reg[8:0] <= advance));
  assign apply = (arm_reg == ARM_READY) && step_follows && due && !load_now && !step_valid;

  // shadow count: the plain count plus the step
  assign jump_ns_sum = {1'b0, jump_ns_reg} + {24'b0, advance};
  assign jump_ns_wrapped = jump_ns_sum - {1'b0, `ALK_TM_NS_PER_SEC};
  assign jump_wrap = !jump_ns_wrapped[32];
  assign jump_ns_next = jump_wrap ? jump_ns_wrapped[31:0] : jump_ns_sum[31:0];
  assign jump_sec_next = jump_wrap ? jump_sec_one : jump_sec_reg;
  assign jump_sec_plus = jump_wrap ? jump_sec_two : jump_sec_one;
  assign jump_flat_next = jump_flat_reg + {{(`ALK_STIME_W - 9) {1'b0}}, advance};

  // The sums of the seconds are kept whole, so that the late wrap only picks one of them.
  // Without the keep, synthesis takes the wrap as the carry into a ripple of 48 bits.
  assign jump_sec_one = jump_sec_reg + 1'b1;
  assign jump_sec_two = jump_sec_reg + {{(SW - 2) {1'b0}}, 2'd2};
  assign jump_step_sec = jump_sec_step_reg + {{(SW - 2) {1'b0}}, offset_wraps_reg};
  assign jump_step_sec_one = jump_step_sec + 1'b1;

  // adding the offset can wrap the ns twice
  assign offset_sum0 = {2'b0, jump_ns_reg} + {25'b0, advance} + {4'b0, step_ns};
  assign offset_sum1 = offset_sum0 - ONE_SECOND;
  assign offset_sum2 = offset_sum0 - TWO_SECONDS;
  assign offset_wraps = !offset_sum2[33] ? 2'd2 : (!offset_sum1[33] ? 2'd1 : 2'd0);
  assign offset_ns = !offset_sum2[33] ? offset_sum2[31:0] :
      (!offset_sum1[33] ? offset_sum1[31:0] : offset_sum0[31:0]);

  always @(posedge clk) begin
    if (rst) begin
      held_reg <= 1'b0;
      arm_reg  <= ARM_IDLE;
    end else begin
      if (step_valid) begin
        held_reg <= step_data[`ALK_TM_STEP_PENDING];
      end else if (apply) begin
        held_reg <= 1'b0;
      end
      if (arm_go) begin
        arm_reg <= ARM_OFFSET;
      end else if (load_now || apply || (step_valid && !step_data[`ALK_TM_STEP_PENDING])) begin
        arm_reg <= ARM_IDLE;
      end else if (arm_reg == ARM_OFFSET) begin
        arm_reg <= ARM_SEC;
      end else if (arm_reg == ARM_SEC) begin
        arm_reg <= ARM_READY;
      end
    end
  end

  always @(posedge clk) begin
    if (arm_go) begin
      jump_sec_reg  <= sec_count;
      jump_ns_reg   <= ns_count;
      jump_flat_reg <= flat_count;
      remain_reg    <= step_at - flat_reg - {{(`ALK_STIME_W - 9) {1'b0}}, advance};
    end else begin
      remain_reg <= remain_reg - {{(`ALK_STIME_W - 9) {1'b0}}, advance};
      // The seconds of the offset follow a cycle after its ns, so the wrap count is registered
      // between the ns adds and the seconds add. The seconds of the step are added in the cycle
      // before, and the wrap of the count only picks one of two sums, because it comes late
      // behind the fraction carry.
      if (arm_reg == ARM_OFFSET) begin
        jump_sec_step_reg <= jump_sec_reg + step_sec;
        jump_ns_reg       <= offset_ns;
        jump_flat_reg     <= jump_flat_reg + {{(`ALK_STIME_W - 9) {1'b0}}, advance} + step_offset;
        offset_wraps_reg  <= offset_wraps;
      end else if (arm_reg == ARM_SEC) begin
        jump_sec_reg  <= jump_wrap ? jump_step_sec_one : jump_step_sec;
        jump_ns_reg   <= jump_ns_next;
        jump_flat_reg <= jump_flat_next;
      end else begin
        jump_sec_reg  <= jump_sec_next;
        jump_ns_reg   <= jump_ns_next;
        jump_flat_reg <= jump_flat_next;
      end
    end
  end

  // marks, one every eight cycles while the crossing is free
  assign mark_go = period_end && mark_ready && !send_reg;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg  <= 3'd0;
      period_reg <= {PW{1'b0}};
      toggle_reg <= 1'b0;
      send_reg   <= 1'b0;
    end else begin
      phase_reg <= phase_reg + 3'd1;
      if (period_end) begin
        period_reg <= period_reg + 1'b1;
      end
      if (mark_go) begin
        toggle_reg <= ~toggle_reg;
        send_reg   <= 1'b1;
      end else if (mark_ready) begin
        send_reg <= 1'b0;
      end
    end
  end

  // the captured time is the value the replica takes at the marked edge
  always @(posedge clk) begin
    if (mark_go) begin
      mark_time_reg   <= {sec_next, ns_next, frac_next[31:16]};
      mark_period_reg <= period_reg + 1'b1;
      mark_gen_reg    <= applied_gen_next;
      mark_epoch_reg  <= epoch_next;
    end
  end

  assign mark_toggle = toggle_reg;
  assign mark_valid  = send_reg;
  assign mark_data   = {mark_epoch_reg, mark_gen_reg, mark_period_reg, mark_time_reg};

  // lock state
  alk_sync_bit u_sync_lock (
      .clk(clk),
      .d  (lock_core),
      .q  (lock_mac)
  );

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= lock_mac && loaded_reg;
    end
  end

  assign mac_time = {sec_reg, ns_reg};
  assign mac_sched_ns = flat_reg;
  assign mac_epoch = epoch_reg;
  assign mac_step_pending = step_follows;
  assign mac_step_at = step_at;
  assign mac_time_valid = valid_reg;

endmodule
