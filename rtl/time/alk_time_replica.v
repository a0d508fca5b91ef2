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
    output wire [   `ALK_TIME_W-1:0] mac_time,
    output wire                      mac_time_valid
);

  localparam GW = `ALK_TM_GEN_W;
  localparam PW = `ALK_TM_PERIOD_W;
  localparam AW = `ALK_TM_ADJ_W;
  localparam IW = `ALK_INCR_W;
  localparam SW = `ALK_SEC_W;
  localparam STEP_W = 19;
  localparam [AW-1:0] SLEW_MAX = 28'sd131072;
  localparam [AW-1:0] SLEW_MIN = -28'sd131072;

  reg  [              SW-1:0] sec_reg;
  reg  [              SW-1:0] sec_plus_reg;
  reg  [                31:0] ns_reg;
  reg  [                31:0] frac_reg;
  reg  [              IW-1:0] nom_reg;
  reg  [  `ALK_TM_TRIM_W-1:0] trim_reg;
  reg  [              IW-1:0] incr_reg;
  reg  [              IW-1:0] step_incr_reg;
  reg  [              AW-1:0] pend_reg;
  reg  [              GW-1:0] last_gen_reg;
  reg  [              GW-1:0] target_gen_reg;
  reg  [              GW-1:0] applied_gen_reg;
  reg                         load_pend_reg;
  reg  [`ALK_TIME_FULL_W-1:0] load_value_reg;
  reg  [              PW-1:0] load_period_reg;
  reg                         loaded_reg;
  reg  [                 2:0] phase_reg;
  reg  [              PW-1:0] period_reg;
  reg                         toggle_reg;
  reg                         send_reg;
  reg  [                95:0] mark_time_reg;
  reg  [              PW-1:0] mark_period_reg;
  reg  [              GW-1:0] mark_gen_reg;
  reg                         valid_reg;

  wire                        lock_mac;
  wire                        new_event;
  wire [              AW-1:0] adj_in;
  wire [          STEP_W-1:0] step;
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

  // correction intake
  assign new_event = corr_valid && (corr_data[`ALK_TM_CORR_GEN] != last_gen_reg);
  assign adj_in = (new_event && !corr_data[`ALK_TM_CORR_LOAD]) ? corr_data[`ALK_TM_CORR_ADJ] : {AW{1'b0}};
  assign load_arrive = new_event && corr_data[`ALK_TM_CORR_LOAD];
  assign target_gen_next = new_event ? corr_data[`ALK_TM_CORR_GEN] : target_gen_reg;

  // phase slew, at most 2 ns per cycle so the replica never runs backwards
  assign step = ($signed(
      pend_reg
  ) > $signed(
      SLEW_MAX
  )) ? SLEW_MAX[STEP_W-1:0] : ($signed(
      pend_reg
  ) < $signed(
      SLEW_MIN
  )) ? SLEW_MIN[STEP_W-1:0] : pend_reg[STEP_W-1:0];
  assign pend_next = pend_reg - {{(AW - STEP_W) {step[STEP_W-1]}}, step} + adj_in;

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
      step_incr_reg   <= {IW{1'b0}};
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
      step_incr_reg   <= incr_reg + {{(IW - STEP_W - 16) {step[STEP_W-1]}}, step, 16'b0};
      pend_reg        <= pend_next;
      target_gen_reg  <= target_gen_next;
      applied_gen_reg <= applied_gen_next;
      load_pend_reg   <= load_pend_next;
    end
  end

  always @(posedge clk) begin
    if (load_arrive) begin
      load_value_reg <= corr_data[`ALK_TM_CORR_VALUE];
    end
  end

  // replica count
  assign frac_sum = {1'b0, frac_reg} + {1'b0, step_incr_reg[31:0]};
  assign ns_sum = {1'b0, ns_reg} + {25'b0, step_incr_reg[IW-1:32]} + {32'b0, frac_sum[32]};
  assign ns_wrapped = ns_sum - {1'b0, `ALK_TM_NS_PER_SEC};
  assign wrap = !ns_wrapped[32];
  assign load_sec = load_value_reg[`ALK_TIME_FULL_W-1:64];

  assign frac_next = load_now ? load_value_reg[31:0] : frac_sum[31:0];
  assign ns_next = load_now ? load_value_reg[63:32] : (wrap ? ns_wrapped[31:0] : ns_sum[31:0]);
  assign sec_next = load_now ? load_sec : (wrap ? sec_plus_reg : sec_reg);

  always @(posedge clk) begin
    if (rst) begin
      sec_reg      <= {SW{1'b0}};
      sec_plus_reg <= {{(SW - 1) {1'b0}}, 1'b1};
      ns_reg       <= 32'd0;
      frac_reg     <= 32'd0;
      loaded_reg   <= 1'b0;
    end else begin
      sec_reg      <= sec_next;
      sec_plus_reg <= load_now ? load_sec + 1'b1 : sec_reg + 1'b1;
      ns_reg       <= ns_next;
      frac_reg     <= frac_next;
      if (load_now) begin
        loaded_reg <= 1'b1;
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
    end
  end

  assign mark_toggle = toggle_reg;
  assign mark_valid  = send_reg;
  assign mark_data   = {mark_gen_reg, mark_period_reg, mark_time_reg};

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
  assign mac_time_valid = valid_reg;

endmodule
