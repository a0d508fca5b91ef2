`include "alk_defs.vh"
`include "alk_time.vh"

module alk_time_loop (
    input  wire                        clk,
    input  wire                        rst,
    input  wire [`ALK_TIME_FULL_W-1:0] time_now,
    input  wire [    `ALK_STIME_W-1:0] sched_now,
    input  wire [    `ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                        step_near,
    /* verilator lint_off UNUSEDSIGNAL */
    // the detection delay is taken to 16 fraction bits
    input  wire [     `ALK_INCR_W-1:0] incr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `ALK_INCR_W-1:0] mac_incr,
    input  wire                        set_event,
    input  wire                        mark_toggle,
    input  wire                        mark_valid,
    input  wire [  `ALK_TM_MARK_W-1:0] mark_data,
    output wire                        corr_valid,
    input  wire                        corr_ready,
    output wire [  `ALK_TM_CORR_W-1:0] corr_data,
    output wire                        lock
);

  localparam GW = `ALK_TM_GEN_W;
  localparam PW = `ALK_TM_PERIOD_W;
  localparam AW = `ALK_TM_ADJ_W;
  localparam TRW = `ALK_TM_TRIM_W;
  localparam IW = `ALK_INCR_W;
  localparam SW = `ALK_SEC_W;
  localparam TFW = `ALK_TIME_FULL_W;
  localparam ACC_W = 34;
  localparam WINDOW_LOG = 6;
  localparam [PW-1:0] LOAD_LEAD = 8'd16;
  // the replica is held half a ns ahead, so its whole ns are the master rounded to nearest
  localparam [23:0] HALF_NS = 24'd32768;
  localparam [32:0] NS_PER_SEC = {1'b0, `ALK_TM_NS_PER_SEC};
  // window mean limits in ns with 16 fraction bits: 0.25 ns to lock, 1 ns to lose it
  localparam [AW-1:0] LOCK_BOUND = 28'd16384;
  localparam [AW-1:0] UNLOCK_BOUND = 28'd65536;
  localparam [TRW-1:0] TRIM_MAX = 32'sd67108864;
  localparam [TRW-1:0] TRIM_MIN = -32'sd67108864;

  reg                   toggle_prev_reg;
  reg  [       TFW-1:0] master_reg;
  reg  [          63:0] master_flat_reg;
  reg  [           3:0] master_epoch_reg;
  reg                   master_near_reg;
  reg  [          63:0] s1_flat_reg;
  reg  [          32:0] s2_flat_low_reg;
  reg  [          31:0] s2_flat_high_reg;
  reg  [          63:0] s3_flat_reg;
  reg  [          63:0] s4_flat_reg;
  reg  [           3:0] s1_epoch_reg;
  reg  [           3:0] s2_epoch_reg;
  reg  [           3:0] s3_epoch_reg;
  reg  [           3:0] s4_epoch_reg;
  reg                   s1_near_reg;
  reg                   s2_near_reg;
  reg                   s3_near_reg;
  reg                   s4_near_reg;
  reg  [           3:0] s1_mark_epoch_reg;
  reg  [           3:0] s2_mark_epoch_reg;
  reg  [           3:0] s3_mark_epoch_reg;
  reg  [           3:0] s4_mark_epoch_reg;
  reg  [          63:0] flat_value_reg;
  reg  [           3:0] epoch_value_reg;
  reg                   master_valid_reg;

  // quasi-static terms
  reg  [          20:0] total_low_reg;
  reg  [          19:0] total_high_a_reg;
  reg  [          19:0] total_high_b_reg;
  // each loop keeps its own copies, because one shared register would reach every port; they hold
  // in the loop's own mark cycles, so no two loops' copies are the same register and none are merged
  (* keep *)reg  [          23:0] incr_copy_reg;
  (* keep *)reg  [          23:0] offset_reg;
  (* keep *)reg  [        IW-1:0] mac_incr_copy_reg;
  reg  [          21:0] lead_low_reg;
  reg  [          41:0] lead_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // the lead is below 1024 ns, so the top of the sum is never needed
  wire [          39:0] total;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          41:0] lead_a;
  wire [          41:0] lead_b;

  // measurement pipeline
  reg                   s1_valid_reg;
  reg  [        PW-1:0] s1_period_reg;
  reg  [        GW-1:0] s1_gen_reg;
  reg  [          24:0] s1_sec_low_reg;
  reg  [          23:0] s1_replica_sec_high_reg;
  reg  [          32:0] s1_dns_reg;
  reg  [          16:0] s1_dfrac_reg;
  reg  [        SW-1:0] s1_master_sec_reg;
  reg  [          31:0] s1_master_ns_reg;
  reg  [          31:0] s1_value_frac_reg;
  reg                   s1_value_carry_reg;

  reg                   s2_valid_reg;
  reg  [        PW-1:0] s2_period_reg;
  reg  [        GW-1:0] s2_gen_reg;
  reg  [          23:0] s2_sec_low_reg;
  reg  [          23:0] s2_sec_high_reg;
  reg  [          32:0] s2_en_zero_reg;
  reg  [          32:0] s2_en_plus_reg;
  reg  [          32:0] s2_en_minus_reg;
  reg  [        AW-1:0] s2_dfrac_reg;
  reg  [        SW-1:0] s2_master_sec_reg;
  reg  [          24:0] s2_master_sec_plus_low_reg;
  reg  [          32:0] s2_value_ns_reg;
  reg  [          31:0] s2_value_frac_reg;

  reg                   s3_valid_reg;
  reg  [        PW-1:0] s3_period_reg;
  reg  [        GW-1:0] s3_gen_reg;
  reg                   s3_far_reg;
  reg  [          10:0] s3_en_reg;
  reg  [        AW-1:0] s3_dfrac_reg;
  reg  [        SW-1:0] s3_master_sec_reg;
  reg  [        SW-1:0] s3_master_sec_plus_reg;
  reg  [          31:0] s3_value_ns_reg;
  reg                   s3_value_wrap_reg;
  reg  [          31:0] s3_value_frac_reg;

  reg                   s4_valid_reg;
  reg  [        PW-1:0] s4_period_reg;
  reg  [        GW-1:0] s4_gen_reg;
  reg                   s4_far_reg;
  reg  [        AW-1:0] s4_error_reg;
  reg  [       TFW-1:0] s4_value_reg;

  // loop state
  reg                   acquire_reg;
  reg  [        GW-1:0] gen_reg;
  reg  [     ACC_W-1:0] acc_reg;
  reg  [WINDOW_LOG-1:0] count_reg;
  reg                   window_end_reg;
  reg  [        AW-1:0] mean_reg;
  reg  [       TRW-1:0] trim_reg;
  reg  [        AW-1:0] adj_reg;
  reg                   load_reg;
  reg  [       TFW-1:0] value_reg;
  reg  [        PW-1:0] load_period_reg;
  reg  [           1:0] good_reg;
  reg                   lock_reg;
  reg                   need_reg;
  reg  [        IW-1:0] nom_sent_reg;
  reg                   mismatch_reg;

  wire                  toggle_sync;
  wire                  detect;
  wire                  pair;
  wire                  s3_zero;
  wire                  s3_plus;
  wire                  s3_minus;
  wire [          32:0] s3_en;
  wire                  s3_small;
  wire                  fresh;
  wire                  straddle;
  wire                  want_load;
  wire                  take;
  wire                  start_load;
  wire [     ACC_W-1:0] acc_next;
  wire [        AW-1:0] mean_abs;
  wire [       TRW+1:0] trim_wide;
  wire [       TRW+1:0] trim_step;
  wire [       TFW-1:0] pair_master;

  // mark detection: the master is read two core edges after the first one that can see the mark
  alk_sync_bit u_sync_mark (
      .clk(clk),
      .d  (mark_toggle),
      .q  (toggle_sync)
  );

  assign detect = toggle_sync != toggle_prev_reg;
  assign pair = mark_valid && master_valid_reg && !set_event;
  assign pair_master = master_reg;

  always @(posedge clk) begin
    if (rst) begin
      toggle_prev_reg  <= 1'b0;
      master_valid_reg <= 1'b0;
    end else begin
      toggle_prev_reg <= toggle_sync;
      if (set_event) begin
        master_valid_reg <= 1'b0;
      end else if (detect) begin
        master_valid_reg <= 1'b1;
      end else if (mark_valid) begin
        master_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (detect) begin
      master_reg       <= time_now;
      master_flat_reg  <= sched_now;
      master_epoch_reg <= sched_epoch;
      master_near_reg  <= step_near;
    end
  end

  // load lead: sixteen periods of the MAC increment, less the mean detection delay and the
  // half ns of rounding
  assign total = {
    total_high_a_reg + total_high_b_reg + {19'b0, total_low_reg[20]}, total_low_reg[19:0]
  };
  assign lead_a = {total[34:0], 7'b0};
  assign lead_b = {2'b0, offset_reg, 16'b0};

  always @(posedge clk) begin
    if (!detect) begin
      incr_copy_reg <= incr[39:16];
      offset_reg <= incr_copy_reg + {1'b0, incr_copy_reg[23:1]} - HALF_NS;
      mac_incr_copy_reg <= mac_incr;
    end
  end

  always @(posedge clk) begin
    total_low_reg <= {1'b0, mac_incr_copy_reg[19:0]} + {1'b0, trim_reg[19:0]};
    total_high_a_reg <= mac_incr_copy_reg[39:20];
    total_high_b_reg <= {{8{trim_reg[TRW-1]}}, trim_reg[31:20]};
    lead_low_reg <= {1'b0, lead_a[20:0]} - {1'b0, lead_b[20:0]};
    lead_reg <= {lead_a[41:21] - lead_b[41:21] - {20'b0, lead_low_reg[21]}, lead_low_reg[20:0]};
  end

  // flat load value beside the {seconds, ns} one, with the same lead and carry
  always @(posedge clk) begin
    s1_flat_reg <= master_flat_reg;
    s1_epoch_reg <= master_epoch_reg;
    s1_near_reg <= master_near_reg;
    s1_mark_epoch_reg <= mark_data[`ALK_TM_MARK_EPOCH];
    s2_flat_low_reg  <= {1'b0, s1_flat_reg[31:0]} + {23'b0, lead_reg[41:32]} + {32'b0, s1_value_carry_reg};
    s2_flat_high_reg <= s1_flat_reg[63:32];
    s2_epoch_reg <= s1_epoch_reg;
    s2_near_reg <= s1_near_reg;
    s2_mark_epoch_reg <= s1_mark_epoch_reg;
    s3_flat_reg <= {s2_flat_high_reg + {31'd0, s2_flat_low_reg[32]}, s2_flat_low_reg[31:0]};
    s3_epoch_reg <= s2_epoch_reg;
    s3_near_reg <= s2_near_reg;
    s3_mark_epoch_reg <= s2_mark_epoch_reg;
    s4_flat_reg <= s3_flat_reg;
    s4_epoch_reg <= s3_epoch_reg;
    s4_near_reg <= s3_near_reg;
    s4_mark_epoch_reg <= s3_mark_epoch_reg;
  end

  // stage 1: differences of the low parts, load fraction
  always @(posedge clk) begin
    s1_period_reg <= mark_data[`ALK_TM_MARK_PERIOD];
    s1_gen_reg <= mark_data[`ALK_TM_MARK_GEN];
    s1_sec_low_reg <= {1'b0, mark_data[71:48]} - {1'b0, pair_master[87:64]};
    s1_replica_sec_high_reg <= mark_data[95:72];
    s1_dns_reg <= {1'b0, mark_data[`ALK_TM_MARK_NS]} - {1'b0, pair_master[63:32]};
    s1_dfrac_reg <= {1'b0, mark_data[`ALK_TM_MARK_FRAC]} - {1'b0, pair_master[31:16]};
    s1_master_sec_reg <= pair_master[TFW-1:64];
    s1_master_ns_reg <= pair_master[63:32];
    {s1_value_carry_reg, s1_value_frac_reg} <= {1'b0, pair_master[31:0]} + {1'b0, lead_reg[31:0]};
  end

  // stage 2: seconds difference, the three candidate ns errors, load ns
  always @(posedge clk) begin
    s2_period_reg <= s1_period_reg;
    s2_gen_reg <= s1_gen_reg;
    s2_sec_low_reg <= s1_sec_low_reg[23:0];
    s2_sec_high_reg   <= s1_replica_sec_high_reg - s1_master_sec_reg[47:24]
                         - {23'b0, s1_sec_low_reg[24]};
    s2_en_zero_reg <= s1_dns_reg;
    s2_en_plus_reg <= s1_dns_reg + NS_PER_SEC;
    s2_en_minus_reg <= s1_dns_reg - NS_PER_SEC;
    // the quasi-static offset is added here rather than in stage 4, off the error sum
    s2_dfrac_reg <= {{(AW - 17) {s1_dfrac_reg[16]}}, s1_dfrac_reg} + {4'b0, offset_reg};
    s2_master_sec_reg <= s1_master_sec_reg;
    s2_master_sec_plus_low_reg <= {1'b0, s1_master_sec_reg[23:0]} + 25'd1;
    s2_value_ns_reg   <= {1'b0, s1_master_ns_reg} + {23'b0, lead_reg[41:32]}
                         + {32'b0, s1_value_carry_reg};
    s2_value_frac_reg <= s1_value_frac_reg;
  end

  // stage 3: pick the error for a seconds difference of -1, 0 or +1, anything else is far
  assign s3_zero = ({s2_sec_high_reg, s2_sec_low_reg} == 48'd0);
  assign s3_plus = ({s2_sec_high_reg, s2_sec_low_reg} == 48'd1);
  assign s3_minus = ({s2_sec_high_reg, s2_sec_low_reg} == {48{1'b1}});
  assign s3_en = s3_plus ? s2_en_plus_reg : (s3_minus ? s2_en_minus_reg : s2_en_zero_reg);
  assign s3_small = (s3_en[32:10] == {23{1'b0}}) || (s3_en[32:10] == {23{1'b1}});

  always @(posedge clk) begin
    s3_period_reg <= s2_period_reg;
    s3_gen_reg <= s2_gen_reg;
    s3_far_reg <= !(s3_zero || s3_plus || s3_minus) || !s3_small;
    s3_en_reg <= s3_en[10:0];
    s3_dfrac_reg <= s2_dfrac_reg;
    s3_master_sec_reg <= s2_master_sec_reg;
    s3_master_sec_plus_reg <= {
      s2_master_sec_reg[47:24] + {23'd0, s2_master_sec_plus_low_reg[24]},
      s2_master_sec_plus_low_reg[23:0]
    };
    if (s2_value_ns_reg >= NS_PER_SEC) begin
      s3_value_ns_reg   <= s2_value_ns_reg[31:0] - `ALK_TM_NS_PER_SEC;
      s3_value_wrap_reg <= 1'b1;
    end else begin
      s3_value_ns_reg   <= s2_value_ns_reg[31:0];
      s3_value_wrap_reg <= 1'b0;
    end
    s3_value_frac_reg <= s2_value_frac_reg;
  end

  // stage 4: error in ns with 16 fraction bits against the master at the mark plus half a ns
  always @(posedge clk) begin
    s4_period_reg <= s3_period_reg;
    s4_gen_reg <= s3_gen_reg;
    s4_far_reg <= s3_far_reg;
    s4_error_reg <= {{1{s3_en_reg[10]}}, s3_en_reg, 16'b0} + s3_dfrac_reg;
    s4_value_reg <= {
      s3_value_wrap_reg ? s3_master_sec_plus_reg : s3_master_sec_reg,
      s3_value_ns_reg,
      s3_value_frac_reg
    };
  end

  always @(posedge clk) begin
    if (rst || set_event) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= pair;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  // a mark whose epoch differs from the master's at its sample straddles a step and is dropped;
  // two such marks in a row mean the replica missed a step, and it is loaded again
  assign fresh = s4_valid_reg && (s4_gen_reg == gen_reg);
  assign straddle = (s4_mark_epoch_reg != s4_epoch_reg) && !acquire_reg;

  // a load is not started from a sample close before a step, because it could land after it
  assign want_load = acquire_reg || s4_far_reg || straddle;
  assign take = fresh && (!straddle || mismatch_reg) && !(want_load && s4_near_reg);
  assign start_load = take && want_load;

  // loop filter: mean over 64 marks, the phase takes the whole mean and the rate half of it
  assign acc_next = acc_reg + {{(ACC_W - AW) {s4_error_reg[AW-1]}}, s4_error_reg};
  assign mean_abs = mean_reg[AW-1] ? -mean_reg : mean_reg;
  assign trim_step = {mean_reg, 6'b0};
  assign trim_wide = {{2{trim_reg[TRW-1]}}, trim_reg} - trim_step;

  always @(posedge clk) begin
    if (rst) begin
      acquire_reg     <= 1'b1;
      gen_reg         <= {GW{1'b0}};
      acc_reg         <= {ACC_W{1'b0}};
      count_reg       <= {WINDOW_LOG{1'b0}};
      window_end_reg  <= 1'b0;
      mean_reg        <= {AW{1'b0}};
      trim_reg        <= {TRW{1'b0}};
      adj_reg         <= {AW{1'b0}};
      load_reg        <= 1'b0;
      load_period_reg <= {PW{1'b0}};
      good_reg        <= 2'd0;
      lock_reg        <= 1'b0;
      need_reg        <= 1'b0;
      nom_sent_reg    <= {IW{1'b0}};
      mismatch_reg    <= 1'b0;
    end else begin
      window_end_reg <= 1'b0;

      if (set_event || start_load) begin
        mismatch_reg <= 1'b0;
      end else if (fresh) begin
        mismatch_reg <= straddle;
      end

      if (set_event) begin
        acquire_reg <= 1'b1;
        lock_reg    <= 1'b0;
        good_reg    <= 2'd0;
        acc_reg     <= {ACC_W{1'b0}};
        count_reg   <= {WINDOW_LOG{1'b0}};
      end else if (start_load) begin
        acquire_reg     <= 1'b0;
        lock_reg        <= 1'b0;
        good_reg        <= 2'd0;
        acc_reg         <= {ACC_W{1'b0}};
        count_reg       <= {WINDOW_LOG{1'b0}};
        gen_reg         <= gen_reg + 1'b1;
        load_reg        <= 1'b1;
        adj_reg         <= {AW{1'b0}};
        load_period_reg <= s4_period_reg + LOAD_LEAD;
        need_reg        <= 1'b1;
      end else if (take) begin
        count_reg <= count_reg + 1'b1;
        if (count_reg == {WINDOW_LOG{1'b1}}) begin
          acc_reg        <= {ACC_W{1'b0}};
          mean_reg       <= acc_next[WINDOW_LOG+:AW];
          window_end_reg <= 1'b1;
        end else begin
          acc_reg <= acc_next;
        end
      end

      // window result, one cycle after the last mark
      if (window_end_reg) begin
        gen_reg  <= gen_reg + 1'b1;
        load_reg <= 1'b0;
        adj_reg  <= -mean_reg;
        if ($signed(trim_wide) > $signed({{2{TRIM_MAX[TRW-1]}}, TRIM_MAX})) begin
          trim_reg <= TRIM_MAX;
        end else if ($signed(trim_wide) < $signed({{2{TRIM_MIN[TRW-1]}}, TRIM_MIN})) begin
          trim_reg <= TRIM_MIN;
        end else begin
          trim_reg <= trim_wide[TRW-1:0];
        end
        need_reg <= 1'b1;
        if (mean_abs <= LOCK_BOUND) begin
          if (good_reg == 2'd1) begin
            lock_reg <= 1'b1;
          end else begin
            good_reg <= good_reg + 2'd1;
          end
        end else begin
          good_reg <= 2'd0;
          if (mean_abs > UNLOCK_BOUND) begin
            lock_reg <= 1'b0;
          end
        end
      end

      // a new MAC increment is sent as it is, without a new generation
      if (mac_incr != nom_sent_reg) begin
        need_reg <= 1'b1;
      end
      if (need_reg && corr_ready) begin
        nom_sent_reg <= mac_incr;
        if (!(start_load || window_end_reg)) begin
          need_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start_load) begin
      value_reg      <= s4_value_reg;
      flat_value_reg <= s4_flat_reg;
    end
    if (rst) begin
      epoch_value_reg <= 4'd0;
    end else if (start_load) begin
      epoch_value_reg <= s4_epoch_reg;
    end
  end

  assign corr_valid = need_reg;
  assign corr_data = {
    epoch_value_reg,
    flat_value_reg,
    gen_reg,
    load_period_reg,
    value_reg,
    load_reg,
    adj_reg,
    trim_reg,
    mac_incr
  };
  assign lock = lock_reg;

endmodule
