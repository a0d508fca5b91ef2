`include "alk_defs.vh"
`include "alk_time.vh"

module alk_time #(
    parameter NUM_PORTS = 16
) (
    input  wire                                  clk_core,
    input  wire                                  rst_core,
    input  wire [                 NUM_PORTS-1:0] mac_clk,
    input  wire [                 NUM_PORTS-1:0] port_rst_mac,
    input  wire [                 NUM_PORTS-1:0] port_rst_core,
    input  wire [               `ALK_INCR_W-1:0] cfg_incr,
    input  wire                                  set_valid,
    input  wire [          `ALK_TIME_FULL_W-1:0] set_value,
    output wire [          `ALK_TIME_FULL_W-1:0] time_now,
    input  wire                                  step_req,
    input  wire [              `ALK_STIME_W-1:0] step_req_offset,
    output wire [              `ALK_STIME_W-1:0] sched_now,
    output wire [              `ALK_EPOCH_W-1:0] sched_epoch,
    output wire                                  step_pending,
    output wire [              `ALK_STIME_W-1:0] step_at,
    output wire [              `ALK_STIME_W-1:0] step_offset,
    output wire [              `ALK_EPOCH_W-1:0] step_epoch,
    output wire                                  step_apply,
    output wire                                  evt_step_applied,
    output wire                                  evt_step_refused,
    output wire                                  set_busy,
    output wire [                 NUM_PORTS-1:0] replica_locked,
    output wire [    NUM_PORTS*`ALK_STIME_W-1:0] mac_sched_ns,
    output wire [    NUM_PORTS*`ALK_EPOCH_W-1:0] mac_epoch,
    output wire [                 NUM_PORTS-1:0] mac_step_pending,
    output wire [    NUM_PORTS*`ALK_STIME_W-1:0] mac_step_at,
    input  wire [                 NUM_PORTS+1:0] calc_req_valid,
    output wire [                 NUM_PORTS+1:0] calc_req_ready,
    input  wire [(NUM_PORTS+2)*`ALK_STIME_W-1:0] calc_req_base,
    input  wire [(NUM_PORTS+2)*`ALK_CYCLE_W-1:0] calc_req_cycle,
    input  wire [(NUM_PORTS+2)*`ALK_STIME_W-1:0] calc_req_now,
    output wire [                 NUM_PORTS+1:0] calc_resp_valid,
    output wire                                  calc_resp_future,
    output wire [              `ALK_STIME_W-1:0] calc_resp_start,
    output wire [     NUM_PORTS*`ALK_TIME_W-1:0] mac_time,
    output wire [                 NUM_PORTS-1:0] mac_time_valid,
    input  wire [                 NUM_PORTS-1:0] s_rxts_valid,
    input  wire [    NUM_PORTS*`ALK_TSREC_W-1:0] s_rxts_data,
    input  wire [                 NUM_PORTS-1:0] s_txts_valid,
    input  wire [    NUM_PORTS*`ALK_TSREC_W-1:0] s_txts_data,
    input  wire                                  ts_rd_req,
    input  wire [               `ALK_PORT_W-1:0] ts_rd_port,
    input  wire                                  ts_rd_dir,
    output wire                                  ts_rd_valid,
    output wire [           `ALK_TBL_DATA_W-1:0] ts_rd_data,
    output wire [               2*NUM_PORTS-1:0] ts_pending,
    output wire [               2*NUM_PORTS-1:0] ts_overflow,
    output wire                                  pps
);

  // reset stage
  wire rst_core_local;

  alk_reset_stage u_reset_stage (
      .clk    (clk_core),
      .rst_in (rst_core),
      .rst_out(rst_core_local)
  );

  localparam N = NUM_PORTS;
  localparam CALC_IDX_W = $clog2(N + 2);
  localparam IW = `ALK_INCR_W;
  localparam SW = `ALK_SEC_W;
  localparam RW = `ALK_TSREC_W;
  localparam HALF_W = 24;
  localparam [31:0] HALF_SECOND = 32'd500000000;
  localparam [32:0] NS_PER_SEC = {1'b0, `ALK_TM_NS_PER_SEC};
  localparam [31:0] NS_LAST_START = `ALK_TM_NS_PER_SEC - 32'd512;

  reg  [              IW-1:0] incr_reg;
  reg  [                31:0] frac_reg;
  reg  [                31:0] ns_reg;
  reg  [              SW-1:0] sec_reg;
  reg                         carry_reg;
  reg  [          HALF_W-1:0] sec_plus_low_reg;
  reg                         sec_low_full_reg;
  reg  [          HALF_W-1:0] sec_plus_high_reg;
  reg                         set_event_reg;
  reg                         pps_reg;

  wire [                32:0] frac_sum;
  wire [                 8:0] ns_low_sum;
  wire [                23:0] ns_high_plus;
  wire [                31:0] ns_wrapped;
  wire                        ns_near_end;
  wire                        wrap;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the carries of these sums are used
  wire [                33:0] frac_ahead;
  wire [                 1:0] carry_ahead;
  wire [                31:0] ns_sum;
  wire [                32:0] set_frac_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              SW-1:0] set_sec;
  wire [              IW-1:0] mac_incr;

  // schedule time and steps
  reg  [                31:0] flat_low_reg;
  reg  [                31:0] flat_high_reg;
  reg  [                31:0] flat_high_plus_reg;
  reg                         flat_carry_reg;
  reg                         flat_carry_last_reg;
  reg  [    `ALK_EPOCH_W-1:0] epoch_reg;
  reg                         applied_reg;
  reg  [                32:0] jump_inc_reg;
  reg  [                33:0] jump_inc_less1_reg;
  reg  [                33:0] jump_inc_less2_reg;
  reg  [                32:0] low_jump_inc_reg;
  reg                         sec_moved_reg;
  reg  [            8*SW-1:0] sec_jump_reg;
  reg  [            8*32-1:0] high_jump_reg;
  wire [                 8:0] ns_advance;
  wire [                32:0] flat_low_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the sign and the low 32 bits of the candidate sums are used
  wire [                33:0] jump_sum0;
  wire [                33:0] jump_sum1;
  wire [                33:0] jump_sum2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 2:0] jump_sec_next;
  wire [                 2:0] jump_high_next;
  wire [                 1:0] jump_wraps;
  wire [                31:0] jump_ns;
  wire [                 2:0] jump_sec_index;
  wire [              SW-1:0] jump_sec;
  wire [              SW-1:0] jump_sec_plus;
  wire [                33:0] jump_low_sum;
  wire [                 2:0] jump_high_index;
  wire [                31:0] jump_high;
  wire [                31:0] jump_high_plus;
  wire [              SW-1:0] jump_step_sec;
  wire [                29:0] jump_step_ns;
  wire                        set_apply;
  wire [`ALK_TIME_FULL_W-1:0] set_time;
  wire [    `ALK_STIME_W-1:0] set_flat;
  wire [    `ALK_EPOCH_W-1:0] set_epoch;
  wire                        step_ready;
  wire                        step_near;
  reg                         step_ready_last_reg;
  wire                        step_announce;
  wire [  `ALK_TM_STEP_W-1:0] step_bundle;

  // master increment: the fraction carry of the next step is found one cycle ahead, so the
  // ns add never waits on the fraction add
  assign frac_sum     = {1'b0, frac_reg} + {1'b0, incr_reg[31:0]};
  assign frac_ahead   = {2'b0, frac_reg} + {2'b0, incr_reg[31:0]} + {2'b0, cfg_incr[31:0]};
  assign carry_ahead  = frac_ahead[33:32] - {1'b0, frac_sum[32]};

  // ns advance: the low byte is added and the high part incremented beside it. The ns stay below
  // 10^9 and advance by at most 256, so only the last 512 ns of a second can wrap, and these form
  // one 1024-aligned block. The wrap is therefore found without a full-width compare.
  assign ns_low_sum   = {1'b0, ns_reg[7:0]} + {1'b0, incr_reg[IW-1:32]} + {8'd0, carry_reg};
  assign ns_high_plus = ns_reg[31:8] + 24'd1;
  assign ns_sum       = {ns_low_sum[8] ? ns_high_plus : ns_reg[31:8], ns_low_sum[7:0]};
  assign ns_near_end  = (ns_reg[31:10] == NS_LAST_START[31:10]);
  assign wrap         = ns_near_end && (ns_reg[9] ^ (ns_reg[8] && ns_low_sum[8]));
  assign ns_wrapped   = {24'd0, ns_low_sum[7:0]};

  assign set_frac_sum = {1'b0, set_time[31:0]} + {1'b0, cfg_incr[31:0]};
  assign set_sec      = set_time[`ALK_TIME_FULL_W-1:64];

  always @(posedge clk_core) begin
    incr_reg <= cfg_incr;
  end

  always @(posedge clk_core) begin
    if (rst_core_local) begin
      frac_reg          <= 32'd0;
      ns_reg            <= 32'd0;
      sec_reg           <= {SW{1'b0}};
      carry_reg         <= 1'b0;
      sec_plus_low_reg  <= {{(HALF_W - 1) {1'b0}}, 1'b1};
      sec_low_full_reg  <= 1'b0;
      sec_plus_high_reg <= {HALF_W{1'b0}};
      set_event_reg     <= 1'b0;
    end else if (set_apply) begin
      frac_reg          <= set_time[31:0];
      ns_reg            <= set_time[63:32];
      sec_reg           <= set_sec;
      carry_reg         <= set_frac_sum[32];
      sec_plus_low_reg  <= set_sec[HALF_W-1:0] + 1'b1;
      sec_low_full_reg  <= &set_sec[HALF_W-1:0];
      sec_plus_high_reg <= set_sec[SW-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, &set_sec[HALF_W-1:0]};
      set_event_reg     <= 1'b1;
    end else if (step_apply) begin
      frac_reg          <= frac_sum[31:0];
      ns_reg            <= jump_ns;
      carry_reg         <= carry_ahead[0];
      sec_reg           <= jump_sec;
      sec_plus_low_reg  <= jump_sec_plus[HALF_W-1:0];
      sec_low_full_reg  <= &jump_sec[HALF_W-1:0];
      sec_plus_high_reg <= jump_sec_plus[SW-1:HALF_W];
      set_event_reg     <= 1'b0;
    end else begin
      frac_reg      <= frac_sum[31:0];
      ns_reg        <= wrap ? ns_wrapped : ns_sum;
      carry_reg     <= carry_ahead[0];
      set_event_reg <= 1'b0;
      if (wrap) begin
        sec_reg <= {sec_plus_high_reg, sec_plus_low_reg};
      end
      // seconds plus one in two halves, settled two cycles after any change
      sec_plus_low_reg  <= sec_reg[HALF_W-1:0] + 1'b1;
      sec_low_full_reg  <= &sec_reg[HALF_W-1:0];
      sec_plus_high_reg <= sec_reg[SW-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, sec_low_full_reg};
    end
  end

  assign time_now = {sec_reg, ns_reg, frac_reg};

  // schedule time: the flat ns count beside the master, high half with a registered carry
  assign ns_advance = {1'b0, incr_reg[IW-1:32]} + {8'd0, carry_reg};
  assign flat_low_sum = {1'b0, flat_low_reg} + {24'd0, ns_advance};
  assign sched_now = {flat_carry_reg ? flat_high_plus_reg : flat_high_reg, flat_low_reg};
  assign sched_epoch = epoch_reg;

  // a 32-bit value plus a 34-bit one and a carry, the upper part added for both carries beside
  // the lower one
  function automatic [33:0] split_sum(input [31:0] value, input [33:0] addend, input carry);
    reg [16:0] low;
    reg [17:0] high;
    reg [17:0] high_carry;
    begin
      low = {1'b0, value[15:0]} + {1'b0, addend[15:0]} + {16'd0, carry};
      high = {2'b0, value[31:16]} + addend[33:16];
      high_carry = {2'b0, value[31:16]} + addend[33:16] + 18'd1;
      split_sum = {low[16] ? high_carry : high, low[15:0]};
    end
  endfunction

  // step jump terms, settled long before the step applies: the ns of the step with the wrap
  // found from three sums, the seconds and high half taken from sums formed one cycle earlier
  assign jump_sum0 = split_sum(ns_reg, {1'b0, jump_inc_reg}, carry_reg);
  assign jump_sum1 = split_sum(ns_reg, jump_inc_less1_reg, carry_reg);
  assign jump_sum2 = split_sum(ns_reg, jump_inc_less2_reg, carry_reg);
  assign jump_wraps = !jump_sum2[33] ? 2'd2 : (!jump_sum1[33] ? 2'd1 : 2'd0);
  assign jump_ns = !jump_sum2[33] ? jump_sum2[31:0] : (!jump_sum1[33] ? jump_sum1[31:0] : jump_sum0[31:0]);
  assign jump_sec_index = {1'b0, jump_wraps} + {2'd0, sec_moved_reg};
  assign jump_sec_next = jump_sec_index + 3'd1;
  assign jump_sec = sec_jump_reg[jump_sec_index*SW+:SW];
  assign jump_sec_plus = sec_jump_reg[jump_sec_next*SW+:SW];
  assign jump_low_sum = split_sum(flat_low_reg, {1'b0, low_jump_inc_reg}, carry_reg);
  assign jump_high_index = {1'b0, jump_low_sum[33:32]} + {2'd0, flat_carry_last_reg} + {2'd0, flat_carry_reg};
  assign jump_high = high_jump_reg[jump_high_index*32+:32];
  assign jump_high_next = jump_high_index + 3'd1;
  assign jump_high_plus = high_jump_reg[jump_high_next*32+:32];

  always @(posedge clk_core) begin
    jump_inc_reg <= {24'd0, incr_reg[IW-1:32]} + {3'd0, jump_step_ns};
    jump_inc_less1_reg <= {26'd0, incr_reg[IW-1:32]} + {4'd0, jump_step_ns} - {3'd0, NS_PER_SEC[30:0]};
    jump_inc_less2_reg <= {26'd0, incr_reg[IW-1:32]} + {4'd0, jump_step_ns} - {2'd0, NS_PER_SEC[30:0], 1'b0};
    low_jump_inc_reg <= {24'd0, incr_reg[IW-1:32]} + {1'b0, step_offset[31:0]};
    sec_moved_reg <= wrap || set_apply || step_apply;
    flat_carry_last_reg <= flat_carry_reg;
  end

  genvar j;
  generate
    // eight sums, although at most five are ever chosen, so every index reads a defined entry
    for (j = 0; j < 8; j = j + 1) begin : g_jump
      always @(posedge clk_core) begin
        sec_jump_reg[j*SW+:SW]  <= sec_reg + jump_step_sec + j;
        high_jump_reg[j*32+:32] <= flat_high_reg + step_offset[63:32] + j;
      end
    end
  endgenerate

  always @(posedge clk_core) begin
    if (rst_core_local) begin
      flat_low_reg       <= 32'd0;
      flat_high_reg      <= 32'd0;
      flat_high_plus_reg <= 32'd1;
      flat_carry_reg     <= 1'b0;
      epoch_reg          <= {`ALK_EPOCH_W{1'b0}};
      applied_reg        <= 1'b0;
    end else begin
      applied_reg <= step_apply;
      if (set_apply) begin
        flat_low_reg       <= set_flat[31:0];
        flat_high_reg      <= set_flat[63:32];
        flat_high_plus_reg <= set_flat[63:32] + 32'd1;
        flat_carry_reg     <= 1'b0;
        epoch_reg          <= set_epoch;
      end else if (step_apply) begin
        flat_low_reg       <= jump_low_sum[31:0];
        flat_high_reg      <= jump_high;
        flat_high_plus_reg <= jump_high_plus;
        flat_carry_reg     <= 1'b0;
        epoch_reg          <= step_epoch;
      end else begin
        flat_low_reg       <= flat_low_sum[31:0];
        flat_carry_reg     <= flat_low_sum[32];
        flat_high_plus_reg <= flat_high_reg + 32'd1;
        if (flat_carry_reg) begin
          flat_high_reg <= flat_high_plus_reg;
        end
      end
    end
  end

  assign evt_step_applied = applied_reg;

  alk_time_step u_step (
      .clk             (clk_core),
      .rst             (rst_core_local),
      .sched_now       (sched_now),
      .sched_epoch     (epoch_reg),
      .ns_advance      (ns_advance),
      .advance_carry   (carry_reg),
      .next_incr_ns    (cfg_incr[IW-1:32]),
      .step_req        (step_req),
      .step_req_offset (step_req_offset),
      .set_valid       (set_valid),
      .set_value       (set_value),
      .step_pending    (step_pending),
      .step_ready      (step_ready),
      .step_near       (step_near),
      .step_at         (step_at),
      .step_offset     (step_offset),
      .step_epoch      (step_epoch),
      .step_apply      (step_apply),
      .step_sec        (jump_step_sec),
      .step_ns         (jump_step_ns),
      .evt_step_refused(evt_step_refused),
      .set_apply       (set_apply),
      .set_busy        (set_busy),
      .set_time        (set_time),
      .set_flat        (set_flat),
      .set_epoch       (set_epoch)
  );

  alk_time_calc #(
      .CLIENTS(N + 2),
      .IDX_W  (CALC_IDX_W)
  ) u_calc (
      .clk        (clk_core),
      .rst        (rst_core_local),
      .req_valid  (calc_req_valid),
      .req_ready  (calc_req_ready),
      .req_base   (calc_req_base),
      .req_cycle  (calc_req_cycle),
      .req_now    (calc_req_now),
      .resp_valid (calc_resp_valid),
      .resp_future(calc_resp_future),
      .resp_start (calc_resp_start)
  );

  // the pending step goes to every replica once its seconds and ns are known, and a time set
  // cancels it there; a port reset sends the current state again
  always @(posedge clk_core) begin
    if (rst_core_local) begin
      step_ready_last_reg <= 1'b0;
    end else begin
      step_ready_last_reg <= step_ready;
    end
  end

  assign step_announce = (step_ready && !step_ready_last_reg) || set_event_reg;
  assign step_bundle = {step_ready, step_epoch, jump_step_ns, jump_step_sec, step_offset, step_at};

  // pulse per second, high for the first half of every second
  always @(posedge clk_core) begin
    if (rst_core_local) begin
      pps_reg <= 1'b0;
    end else begin
      pps_reg <= (ns_reg < HALF_SECOND);
    end
  end

  assign pps = pps_reg;

  // MAC increment, shared by the replicas
  alk_time_scale u_scale (
      .clk     (clk_core),
      .rst     (rst_core_local),
      .cfg_incr(incr_reg),
      .mac_incr(mac_incr)
  );

  // replicas and time stamp queues
  wire [N-1:0]    rx_wr_ready;
  wire [N-1:0]    rx_rd_valid;
  wire [N*RW-1:0] rx_rd_data;
  wire [N-1:0]    tx_cross_raw;
  wire [N-1:0]    tx_cross_valid;
  wire [N*RW-1:0] tx_cross_data;
  wire [N-1:0]    tx_wr_ready;
  wire [N-1:0]    tx_rd_valid;
  wire [N*RW-1:0] tx_rd_data;
  wire [2*N-1:0]  pop;
  reg  [2*N-1:0]  overflow_reg;

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_port
      // reset stages of the port slice
      wire rst_core_port;
      wire port_rst_core_local;
      wire port_rst_mac_local;

      alk_reset_stage u_core_reset_stage (
          .clk    (clk_core),
          .rst_in (rst_core),
          .rst_out(rst_core_port)
      );

      alk_reset_stage u_port_reset_stage (
          .clk    (clk_core),
          .rst_in (port_rst_core[p]),
          .rst_out(port_rst_core_local)
      );

      alk_reset_stage u_mac_reset_stage (
          .clk    (mac_clk[p]),
          .rst_in (port_rst_mac[p]),
          .rst_out(port_rst_mac_local)
      );
      wire                      mark_toggle;
      wire                      mark_src_valid;
      wire                      mark_src_ready;
      wire [`ALK_TM_MARK_W-1:0] mark_src_data;
      wire                      mark_dst_valid;
      wire [`ALK_TM_MARK_W-1:0] mark_dst_data;
      wire                      corr_src_valid;
      wire                      corr_src_ready;
      wire [`ALK_TM_CORR_W-1:0] corr_src_data;
      wire                      corr_dst_valid;
      wire [`ALK_TM_CORR_W-1:0] corr_dst_data;
      wire                      lock;
      reg                       step_need_reg;
      wire                      step_src_ready;
      wire                      step_dst_valid;
      wire [`ALK_TM_STEP_W-1:0] step_dst_data;

      always @(posedge clk_core) begin
        if (port_rst_core_local) begin
          step_need_reg <= 1'b1;
        end else if (step_announce) begin
          step_need_reg <= 1'b1;
        end else if (step_src_ready) begin
          step_need_reg <= 1'b0;
        end
      end

      alk_cdc_bundle #(
          .WIDTH(`ALK_TM_STEP_W)
      ) u_step_cross (
          .src_clk  (clk_core),
          .src_rst  (port_rst_core_local),
          .src_valid(step_need_reg),
          .src_ready(step_src_ready),
          .src_data (step_bundle),
          .dst_clk  (mac_clk[p]),
          .dst_rst  (port_rst_mac_local),
          .dst_valid(step_dst_valid),
          .dst_data (step_dst_data)
      );

      alk_time_replica u_replica (
          .clk             (mac_clk[p]),
          .rst             (port_rst_mac_local),
          .corr_valid      (corr_dst_valid),
          .corr_data       (corr_dst_data),
          .mark_valid      (mark_src_valid),
          .mark_ready      (mark_src_ready),
          .mark_data       (mark_src_data),
          .mark_toggle     (mark_toggle),
          .lock_core       (lock),
          .step_valid      (step_dst_valid),
          .step_data       (step_dst_data),
          .mac_time        (mac_time[p*`ALK_TIME_W+:`ALK_TIME_W]),
          .mac_sched_ns    (mac_sched_ns[p*`ALK_STIME_W+:`ALK_STIME_W]),
          .mac_epoch       (mac_epoch[p*`ALK_EPOCH_W+:`ALK_EPOCH_W]),
          .mac_step_pending(mac_step_pending[p]),
          .mac_step_at     (mac_step_at[p*`ALK_STIME_W+:`ALK_STIME_W]),
          .mac_time_valid  (mac_time_valid[p])
      );

      alk_cdc_bundle #(
          .WIDTH(`ALK_TM_MARK_W)
      ) u_mark_cross (
          .src_clk  (mac_clk[p]),
          .src_rst  (port_rst_mac_local),
          .src_valid(mark_src_valid),
          .src_ready(mark_src_ready),
          .src_data (mark_src_data),
          .dst_clk  (clk_core),
          .dst_rst  (port_rst_core_local),
          .dst_valid(mark_dst_valid),
          .dst_data (mark_dst_data)
      );

      alk_time_loop u_loop (
          .clk        (clk_core),
          .rst        (port_rst_core_local),
          .time_now   (time_now),
          .sched_now  (sched_now),
          .sched_epoch(epoch_reg),
          .step_near  (step_near),
          .incr       (incr_reg),
          .mac_incr   (mac_incr),
          .set_event  (set_event_reg),
          .mark_toggle(mark_toggle),
          .mark_valid (mark_dst_valid),
          .mark_data  (mark_dst_data),
          .corr_valid (corr_src_valid),
          .corr_ready (corr_src_ready),
          .corr_data  (corr_src_data),
          .lock       (lock)
      );

      assign replica_locked[p] = lock;

      alk_cdc_bundle #(
          .WIDTH(`ALK_TM_CORR_W)
      ) u_corr_cross (
          .src_clk  (clk_core),
          .src_rst  (port_rst_core_local),
          .src_valid(corr_src_valid),
          .src_ready(corr_src_ready),
          .src_data (corr_src_data),
          .dst_clk  (mac_clk[p]),
          .dst_rst  (port_rst_mac_local),
          .dst_valid(corr_dst_valid),
          .dst_data (corr_dst_data)
      );

      // rx records arrive in the core domain
      /* verilator lint_off UNUSEDSIGNAL */
      // the queues report emptiness through rd_valid, the counts and the crossing's ready go unused
      wire [4:0] rx_count;
      wire [4:0] tx_count;
      wire       tx_cross_ready;
      /* verilator lint_on UNUSEDSIGNAL */

      alk_fifo #(
          .WIDTH (RW),
          .ADDR_W(4)
      ) u_rx_queue (
          .clk     (clk_core),
          .rst     (rst_core_port),
          .wr_valid(s_rxts_valid[p]),
          .wr_ready(rx_wr_ready[p]),
          .wr_data (s_rxts_data[p*RW+:RW]),
          .rd_valid(rx_rd_valid[p]),
          .rd_ready(pop[2*p]),
          .rd_data (rx_rd_data[p*RW+:RW]),
          .count   (rx_count)
      );

      // tx records cross from the MAC domain first; the crossing is drained every core cycle
      alk_async_fifo #(
          .WIDTH (RW),
          .ADDR_W(2)
      ) u_tx_cross (
          .wr_clk  (mac_clk[p]),
          .wr_rst  (port_rst_mac_local),
          .wr_valid(s_txts_valid[p] && !port_rst_mac_local),
          .wr_ready(tx_cross_ready),
          .wr_data (s_txts_data[p*RW+:RW]),
          .rd_clk  (clk_core),
          .rd_rst  (port_rst_core_local),
          .rd_valid(tx_cross_raw[p]),
          .rd_ready(1'b1),
          .rd_data (tx_cross_data[p*RW+:RW])
      );

      assign tx_cross_valid[p] = tx_cross_raw[p] && !port_rst_core_local;

      alk_fifo #(
          .WIDTH (RW),
          .ADDR_W(4)
      ) u_tx_queue (
          .clk     (clk_core),
          .rst     (rst_core_port),
          .wr_valid(tx_cross_valid[p]),
          .wr_ready(tx_wr_ready[p]),
          .wr_data (tx_cross_data[p*RW+:RW]),
          .rd_valid(tx_rd_valid[p]),
          .rd_ready(pop[2*p+1]),
          .rd_data (tx_rd_data[p*RW+:RW]),
          .count   (tx_count)
      );

      assign pop[2*p]          = ts_rd_req && (ts_rd_port == p) && !ts_rd_dir;
      assign pop[2*p+1]        = ts_rd_req && (ts_rd_port == p) && ts_rd_dir;
      assign ts_pending[2*p]   = rx_rd_valid[p];
      assign ts_pending[2*p+1] = tx_rd_valid[p];

      always @(posedge clk_core) begin
        if (rst_core_port) begin
          overflow_reg[2*p+:2] <= 2'b00;
        end else begin
          overflow_reg[2*p]   <= s_rxts_valid[p] && !rx_wr_ready[p];
          overflow_reg[2*p+1] <= tx_cross_valid[p] && !tx_wr_ready[p];
        end
      end
    end
  endgenerate

  assign ts_overflow = overflow_reg;

  // record read, answered in the next cycle
  localparam SLOTS = 1 << `ALK_PORT_W;

  reg                        rd_valid_reg;
  reg  [`ALK_TBL_DATA_W-1:0] rd_data_reg;
  wire [        2*SLOTS-1:0] slot_valid;
  wire [     2*SLOTS*RW-1:0] slot_data;
  wire [      `ALK_PORT_W:0] slot;
  wire                       rd_found;
  wire [             RW-1:0] rd_record;

  genvar q;
  generate
    for (q = 0; q < SLOTS; q = q + 1) begin : g_slot
      if (q < N) begin : g_used
        assign slot_valid[2*q]           = rx_rd_valid[q];
        assign slot_valid[2*q+1]         = tx_rd_valid[q];
        assign slot_data[(2*q)*RW+:RW]   = rx_rd_data[q*RW+:RW];
        assign slot_data[(2*q+1)*RW+:RW] = tx_rd_data[q*RW+:RW];
      end else begin : g_empty
        assign slot_valid[2*q+:2]        = 2'b00;
        assign slot_data[(2*q)*RW+:2*RW] = {2 * RW{1'b0}};
      end
    end
  endgenerate

  assign slot      = {ts_rd_port, ts_rd_dir};
  assign rd_found  = slot_valid[slot];
  assign rd_record = slot_data[slot*RW+:RW];

  always @(posedge clk_core) begin
    if (rst_core_local) begin
      rd_valid_reg <= 1'b0;
      rd_data_reg  <= {`ALK_TBL_DATA_W{1'b0}};
    end else begin
      rd_valid_reg <= ts_rd_req;
      if (ts_rd_req) begin
        rd_data_reg <= {
          rd_found, {(`ALK_TBL_DATA_W - RW - 1) {1'b0}}, rd_found ? rd_record : {RW{1'b0}}
        };
      end
    end
  end

  assign ts_rd_valid = rd_valid_reg;
  assign ts_rd_data  = rd_data_reg;

endmodule
