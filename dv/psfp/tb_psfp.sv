`timescale 1ns / 1ps
`include "alk_defs.vh"
`include "alk_psfp.vh"

module tb_psfp;

  import psfp_model_pkg::*;

  localparam int N = 16;
  localparam int C_CLIENT = 1;
  localparam u64 EPOCH_NS = 64'd1_700_000_000_000_000_000;
  localparam int MAX_OUTSTANDING = 6;
  // the receive port flags frames over its maximum length as too long
  localparam int PORT_MAX_LEN = 2000;
  localparam int N_CALC_CLIENTS_OTHER = N + 1;

  // clock, reset and schedule time
  logic clk = 1'b0;
  logic rst = 1'b1;
  u64 now_ps = 0;
  logic [63:0] sched_now;
  logic step_apply = 1'b0;
  logic step_pending = 1'b0;
  logic [63:0] step_at = '0;
  logic [63:0] step_offset = '0;
  logic [3:0] sched_epoch = '0;
  logic [3:0] step_epoch = '0;
  u64 step_total = 0;
  longint unsigned cycle_count = 0;

  always #0.9375 clk = ~clk;

  assign sched_now = EPOCH_NS + now_ps / 1000 + step_total;

  always @(posedge clk) begin
    now_ps <= now_ps + 1875;
    cycle_count <= cycle_count + 1;
  end

  // unit under test
  logic s_res_valid = 1'b0;
  logic [`ALK_RES_W-1:0] s_res_data = '0;
  logic [N-1:0] s_tail_valid = '0;
  logic [N-1:0] s_tail_ready;
  logic [N*`ALK_TAIL_W-1:0] s_tail_data = '0;
  logic [N-1:0] m_verdict_valid;
  logic [N*`ALK_VER_W-1:0] m_verdict_data;
  logic m_learn_valid;
  logic [`ALK_LEARN_W-1:0] m_learn_data;
  logic [N*8*3-1:0] cfg_pcp_map;
  logic tbl_cmd_valid = 1'b0;
  logic [`ALK_TBL_ID_W-1:0] tbl_cmd_table = '0;
  logic [`ALK_TBL_OP_W-1:0] tbl_cmd_op = '0;
  logic [`ALK_TBL_INDEX_W-1:0] tbl_cmd_index = '0;
  logic [`ALK_TBL_DATA_W-1:0] tbl_cmd_data = '0;
  logic tbl_done;
  logic [`ALK_TBL_ST_W-1:0] tbl_status;
  logic [`ALK_TBL_INDEX_W-1:0] tbl_index;
  logic [`ALK_TBL_DATA_W-1:0] tbl_rdata;
  logic init_done;
  logic commit_valid = 1'b0;
  logic [N+1:0] commit_mask = '0;
  logic [63:0] commit_time = '0;
  logic calc_req_valid;
  logic calc_req_ready = 1'b0;
  logic [63:0] calc_req_base;
  logic [31:0] calc_req_cycle;
  logic [63:0] calc_req_now;
  logic calc_resp_valid = 1'b0;
  logic calc_resp_future = 1'b0;
  logic [63:0] calc_resp_start = '0;
  logic sch_pending;
  logic evt_change_error;
  logic pst_valid;
  logic [`ALK_PST_W-1:0] pst_data;
  logic psfp_evt_blocked;

  alk_psfp #(
      .NUM_PORTS(N)
  ) u_psfp (
      .clk             (clk),
      .rst             (rst),
      .s_res_valid     (s_res_valid),
      .s_res_data      (s_res_data),
      .s_tail_valid    (s_tail_valid),
      .s_tail_ready    (s_tail_ready),
      .s_tail_data     (s_tail_data),
      .m_verdict_valid (m_verdict_valid),
      .m_verdict_data  (m_verdict_data),
      .m_learn_valid   (m_learn_valid),
      .m_learn_ready   (1'b1),
      .m_learn_data    (m_learn_data),
      .cfg_pcp_map     (cfg_pcp_map),
      .tbl_cmd_valid   (tbl_cmd_valid),
      .tbl_cmd_table   (tbl_cmd_table),
      .tbl_cmd_op      (tbl_cmd_op),
      .tbl_cmd_index   (tbl_cmd_index),
      .tbl_cmd_data    (tbl_cmd_data),
      .tbl_done        (tbl_done),
      .tbl_status      (tbl_status),
      .tbl_index       (tbl_index),
      .tbl_rdata       (tbl_rdata),
      .init_done       (init_done),
      .sched_now       (sched_now),
      .step_pending    (step_pending),
      .step_at         (step_at),
      .step_apply      (step_apply),
      .step_offset     (step_offset),
      .sched_epoch     (sched_epoch),
      .step_epoch      (step_epoch),
      .commit_valid    (commit_valid),
      .commit_mask     (commit_mask),
      .commit_time     (commit_time),
      .calc_req_valid  (calc_req_valid),
      .calc_req_ready  (calc_req_ready),
      .calc_req_base   (calc_req_base),
      .calc_req_cycle  (calc_req_cycle),
      .calc_req_now    (calc_req_now),
      .calc_resp_valid (calc_resp_valid),
      .calc_resp_future(calc_resp_future),
      .calc_resp_start (calc_resp_start),
      .sch_pending     (sch_pending),
      .evt_change_error(evt_change_error),
      .pst_valid       (pst_valid),
      .pst_data        (pst_data),
      .psfp_evt_blocked(psfp_evt_blocked)
  );

  int errors = 0;
  int checks = 0;

  function automatic void fail(string msg);
    $error("%s", msg);
    errors++;
  endfunction

  // class map: class = 7 - pcp on every port, so an IPV is visible in the class
  initial begin
    for (int p = 0; p < N; p++) for (int c = 0; c < 8; c++) cfg_pcp_map[(p*8+c)*3+:3] = 3'(7 - c);
  end

  // cycle-start calculator, answered after a random delay. With +calc_worst every answer takes
  // the calculator's longest latency, and the first request after a step is announced waits
  // behind one request of every other client.
  bit calc_worst = 0;
  bit calc_backlog = 0;
  longint unsigned step_seen_cycle = 0;
  longint unsigned step_armed_cycles = 0;

  always @(posedge clk) begin
    if (step_pending && !$past(step_pending)) begin
      calc_backlog <= calc_worst;
      step_seen_cycle <= cycle_count;
    end
    if (u_psfp.u_gate.step_armed && !$past(u_psfp.u_gate.step_armed))
      step_armed_cycles <= cycle_count - step_seen_cycle;
  end

  initial begin
    calc_worst = $test$plusargs("calc_worst");
    forever begin
      @(posedge clk);
      if (calc_req_valid && !calc_req_ready && (calc_worst || $urandom_range(3) == 0)) begin
        u64 base, now_v, start;
        int unsigned cyc;
        int wait_cycles;
        calc_req_ready <= 1'b1;
        base  = calc_req_base;
        now_v = calc_req_now;
        cyc   = calc_req_cycle;
        @(posedge clk);
        calc_req_ready <= 1'b0;
        if (cyc == 0) fail("calculator asked for a cycle of 0");
        wait_cycles = calc_worst ? `ALK_CALC_LATENCY - 2 : $urandom_range(38, 5);
        if (calc_backlog) begin
          wait_cycles += N_CALC_CLIENTS_OTHER * `ALK_CALC_LATENCY;
          calc_backlog <= 0;
        end
        repeat (wait_cycles) @(posedge clk);
        if (now_v < base) start = base;
        else start = base + ((now_v - base) / cyc) * cyc;
        calc_resp_valid  <= 1'b1;
        calc_resp_future <= now_v < base;
        calc_resp_start  <= start;
        @(posedge clk);
        calc_resp_valid <= 1'b0;
      end
    end
  end

  // table access
  task automatic tbl_cmd(input bit [3:0] table_id, input bit [2:0] op, input int index,
                         input bit [127:0] data, output bit [1:0] status, output bit [127:0] rdata);
    @(posedge clk);
    tbl_cmd_valid <= 1'b1;
    tbl_cmd_table <= table_id;
    tbl_cmd_op    <= op;
    tbl_cmd_index <= 16'(index);
    tbl_cmd_data  <= data;
    @(posedge clk);
    tbl_cmd_valid <= 1'b0;
    while (!tbl_done) @(posedge clk);
    status = tbl_status;
    rdata  = tbl_rdata;
  endtask

  task automatic tbl_expect(input bit [3:0] table_id, input bit [2:0] op, input int index,
                            input bit [127:0] data, input bit [1:0] want, string what);
    bit [  1:0] st;
    bit [127:0] rd;
    tbl_cmd(table_id, op, index, data, st, rd);
    checks++;
    if (st !== want)
      fail($sformatf(
           "%s: table %0d op %0d index %0d status %0d, expected %0d",
           what,
           table_id,
           op,
           index,
           st,
           want
           ));
  endtask

  // model state
  gate_entry_t pool_m[`ALK_SG_POOL];
  gate_param_t param_m[`ALK_SG_GATES];
  bit dirty_m[`ALK_SG_GATES];
  gate_commit_t commits_m[`ALK_SG_GATES][$];
  bit inv_flag_m[`ALK_SG_GATES];
  bit oct_flag_m[`ALK_SG_GATES];
  u64 budget_since_m[`ALK_SG_GATES];
  longint budget_left_m[`ALK_SG_GATES];
  meter_model meters_m[`ALK_MTR_METERS];
  bit [35:0] filter_m[1024];
  int changes_expected = 0;
  int changes_seen = 0;

  always @(posedge clk) if (evt_change_error && !rst) changes_seen++;

  function automatic bit [127:0] pool_word(gate_entry_t e);
    bit [127:0] w = '0;
    w[`ALK_SGE_OPEN] = e.open;
    w[`ALK_SGE_IPV] = e.ipv;
    w[`ALK_SGE_IPV_EN] = e.ipv_en;
    w[`ALK_SGE_INTERVAL] = e.interval;
    w[`ALK_SGE_OCTET_MAX] = e.octet_max;
    return w;
  endfunction

  task automatic pool_write(int index, gate_entry_t e);
    tbl_expect(`ALK_TBL_SGATE, `ALK_TBL_OP_WRITE, index, pool_word(e), `ALK_TBL_ST_OK,
               "pool write");
    pool_m[index] = e;
  endtask

  function automatic gate_entry_t entry(bit open, int unsigned interval, bit ipv_en = 0,
                                        bit [2:0] ipv = 0, int unsigned octet_max = 0);
    gate_entry_t e;
    e.open = open;
    e.interval = interval;
    e.ipv_en = ipv_en;
    e.ipv = ipv;
    e.octet_max = octet_max;
    return e;
  endfunction

  task automatic param_write(int gate, gate_param_t p);
    bit [127:0] w0 = '0;
    bit [127:0] w1 = '0;
    w0[`ALK_SGP_BASE] = p.base;
    w0[`ALK_SGP_CYCLE] = p.cycle;
    w0[`ALK_SGP_EXT] = p.ext;
    w1[`ALK_SGP_START] = p.start;
    w1[`ALK_SGP_LEN] = p.len;
    w1[`ALK_SGP_INIT_OPEN] = p.init_open;
    w1[`ALK_SGP_INIT_IPV] = p.init_ipv;
    w1[`ALK_SGP_INIT_IPV_EN] = p.init_ipv_en;
    w1[`ALK_SGP_ENABLE] = p.enable;
    w1[`ALK_SGP_INV_RX_EN] = p.inv_rx_en;
    w1[`ALK_SGP_OCTETS_EN] = p.octets_en;
    tbl_expect(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_WRITE, 2 * gate, w0, `ALK_TBL_ST_OK,
               "param word 0");
    tbl_expect(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_WRITE, 2 * gate + 1, w1, `ALK_TBL_ST_OK,
               "param word 1");
    param_m[gate] = p;
    dirty_m[gate] = 1;
  endtask

  function automatic gate_param_t param(u64 base, int unsigned cycle, int unsigned ext, int start,
                                        int len, bit enable = 1, bit inv_rx_en = 0,
                                        bit octets_en = 0);
    gate_param_t p;
    p.base = base;
    p.cycle = cycle;
    p.ext = ext;
    p.start = start;
    p.len = len;
    p.init_open = 1;
    p.init_ipv = 0;
    p.init_ipv_en = 0;
    p.enable = enable;
    p.inv_rx_en = inv_rx_en;
    p.octets_en = octets_en;
    return p;
  endfunction

  // joint commit of every gate written since the last one
  task automatic commit_gates(output u64 current);
    while (sch_pending) @(posedge clk);
    @(posedge clk);
    commit_valid <= 1'b1;
    commit_mask  <= (N + 2)'(1) << `ALK_SCH_SGATE;
    current = sched_now + `ALK_COMMIT_LEAD_NS;
    commit_time <= current;
    @(posedge clk);
    commit_valid <= 1'b0;
    // a commit taken while a step is pending has its CurrentTime moved by the step
    if (step_pending && current >= step_at) current += step_offset;
    for (int g = 0; g < `ALK_SG_GATES; g++) begin
      gate_commit_t c;
      if (!dirty_m[g]) continue;
      dirty_m[g] = 0;
      if (param_m[g].enable && param_m[g].len == 0) begin
        changes_expected++;
        continue;
      end
      c.current = current;
      c.param = param_m[g];
      c.change = param_m[g].enable ? change_time(param_m[g].base, param_m[g].cycle, current) :
          current;
      c.list.delete();
      for (int i = 0; i < param_m[g].len; i++) c.list.push_back(pool_m[param_m[g].start+i]);
      commits_m[g].push_back(c);
    end
    repeat (4) @(posedge clk);
  endtask

  // streams: stream s has DA 02-00-00-00-hi-lo, VID 100, handle s
  function automatic bit [47:0] stream_da(int s);
    return {32'h0200_0000, 16'(s)};
  endfunction

  task automatic stream_add(int s, bit gate_en, int gate, bit meter_en, int meter, int sdu = 0);
    bit [127:0] w = '0;
    bit [ 35:0] f = '0;
    w[`ALK_SIDE_DA] = stream_da(s);
    w[`ALK_SIDE_VID] = 12'd100;
    w[`ALK_SIDE_HANDLE] = 10'(s);
    tbl_expect(`ALK_TBL_STREAM_ID, `ALK_TBL_OP_INSERT, 0, w, `ALK_TBL_ST_OK, "stream insert");
    f[`ALK_SFE_VALID] = 1;
    f[`ALK_SFE_GATE_EN] = gate_en;
    f[`ALK_SFE_GATE] = 8'(gate);
    f[`ALK_SFE_METER_EN] = meter_en;
    f[`ALK_SFE_METER] = 8'(meter);
    f[`ALK_SFE_SDU] = 11'(sdu);
    tbl_expect(`ALK_TBL_FILTER, `ALK_TBL_OP_WRITE, s, {92'd0, f}, `ALK_TBL_ST_OK, "filter write");
    filter_m[s] = f;
  endtask

  task automatic meter_write(int m, meter_cfg_t c);
    bit [127:0] w = '0;
    w[`ALK_MTE_CIR] = c.cir;
    w[`ALK_MTE_EIR] = c.eir;
    w[`ALK_MTE_CBS] = c.cbs;
    w[`ALK_MTE_EBS] = c.ebs;
    w[`ALK_MTE_CF] = c.cf;
    w[`ALK_MTE_COLOR_AWARE] = c.color_aware;
    w[`ALK_MTE_DROP_YELLOW] = c.drop_yellow;
    w[`ALK_MTE_MAFR_EN] = c.mafr_en;
    w[`ALK_MTE_MAFR] = c.mafr;
    w[`ALK_MTE_VALID] = c.valid;
    tbl_expect(`ALK_TBL_METER, `ALK_TBL_OP_WRITE, m, w, `ALK_TBL_ST_OK, "meter write");
    meters_m[m].configure(c);
  endtask

  // frames
  typedef struct {
    int port;
    int stream;
    bit hit;
    bit [2:0] pcp;
    bit dei;
    u64 stamp;
    bit [3:0] epoch;
    u64 present;
    u64 stamped;
    int len;
    bit too_long;
  } frame_t;

  typedef struct {
    bit [`ALK_VER_W-1:0] verdict;
    bit pst;
    bit [`ALK_PST_W-1:0] pst_data;
  } expect_t;

  frame_t schedule_q[N][$];
  u64 stamp_shift = 0;
  frame_t header_q[N][$];
  int tail_wait[N][$];
  expect_t expect_q[N][$];
  bit [`ALK_PST_W-1:0] pst_expect_q[$];
  int frames_sent = 0;
  int late_frames = 0;
  int verdicts_seen = 0;
  int gate_drops = 0;
  int red_drops = 0;
  int yellows = 0;
  int passes = 0;

  function automatic void add_frame(int port, int stream, u64 stamp, int len, bit [2:0] pcp = 0,
                                    bit dei = 0, int lag = -1);
    frame_t f;
    int i;
    f.port = port;
    f.stream = stream;
    f.hit = stream >= 0;
    f.pcp = pcp;
    f.dei = dei;
    f.stamp = stamp;
    f.epoch = sched_epoch;
    f.len = len;
    f.too_long = len > PORT_MAX_LEN;
    f.stamped = stamp - stamp_shift;
    f.present = f.stamped + ((lag < 0) ? $urandom_range(800, 100) : lag);
    i = schedule_q[port].size();
    while (i > 0 && schedule_q[port][i-1].present > f.present) i--;
    schedule_q[port].insert(i, f);
  endfunction

  // header driver: one result per cycle, oldest presentation time first
  int rr = 0;

  always @(posedge clk) begin
    int pick;
    u64 best;
    s_res_valid <= 1'b0;
    pick = -1;
    best = '1;
    if (init_done && !rst) begin
      for (int k = 0; k < N; k++) begin
        automatic int p = (rr + k) % N;
        if (schedule_q[p].size() > 0 && schedule_q[p][0].present <= sched_now - step_total &&
            header_q[p].size() < MAX_OUTSTANDING && schedule_q[p][0].present < best) begin
          pick = p;
          best = schedule_q[p][0].present;
        end
      end
    end
    if (pick >= 0) begin
      automatic frame_t f = schedule_q[pick].pop_front();
      automatic bit [`ALK_RES_W-1:0] r = '0;
      // the header table holds the state in force only for frames within 1 us of their stamps
      if (f.hit && filter_m[f.stream][`ALK_SFE_GATE_EN] && sched_now - step_total > f.stamped + 1000)
        late_frames++;
      r[`ALK_RES_PORT] = 4'(pick);
      r[`ALK_RES_MASK] = 16'hffff ^ (16'd1 << pick);
      r[`ALK_RES_DA]   = f.hit ? stream_da(f.stream) : 48'h0200_00ff_ffff;
      r[`ALK_RES_SA]   = 48'h0400_0000_0000 | 48'(pick);
      r[`ALK_RES_VID]  = 12'd100;
      r[`ALK_RES_PCP]  = f.pcp;
      r[`ALK_RES_DEI]  = f.dei;
      r[`ALK_RES_TSNS] = f.stamp;
      r[`ALK_RES_EPOCH] = f.epoch;
      s_res_valid <= 1'b1;
      s_res_data  <= r;
      header_q[pick].push_back(f);
      tail_wait[pick].push_back($urandom_range(12, 3));
      frames_sent++;
      rr <= (pick + 1) % N;
    end
  end

  // tail driver and the model, evaluated when the tail is taken
  int most_outstanding = 0;

  always @(posedge clk) begin
    for (int p = 0; p < N; p++) begin
      bit want;
      if (s_tail_valid[p] && s_tail_ready[p]) begin
        automatic frame_t f = header_q[p].pop_front();
        void'(tail_wait[p].pop_front());
        model_frame(f, sched_now - step_total);
      end
      if (header_q[p].size() > most_outstanding) most_outstanding = header_q[p].size();
      if (tail_wait[p].size() > 0 && tail_wait[p][0] > 0) tail_wait[p][0]--;
      want = tail_wait[p].size() > 0 && tail_wait[p][0] == 0;
      s_tail_valid[p] <= want;
      begin
        automatic bit [`ALK_TAIL_W-1:0] tail = '0;
        if (want) begin
          tail[`ALK_TAIL_LEN]  = header_q[p][0].len;
          tail[`ALK_TAIL_LONG] = header_q[p][0].too_long;
        end
        s_tail_data[p*`ALK_TAIL_W+:`ALK_TAIL_W] <= tail;
      end
    end
  end

  function automatic void model_frame(frame_t f, u64 meter_now);
    bit [35:0] flt;
    bit apply, gate_en, meter_en, sdu_over, reach_gate, gate_drop, reach_meter, drop;
    int gate, meter;
    gate_state_t st;
    bit [1:0] color;
    bit [3:0] reason;
    bit [2:0] prio;
    expect_t e;
    flt = filter_m[f.stream<0?0 : f.stream];
    apply = f.hit && flt[`ALK_SFE_VALID];
    gate_en = apply && flt[`ALK_SFE_GATE_EN];
    meter_en = apply && flt[`ALK_SFE_METER_EN];
    gate = flt[`ALK_SFE_GATE];
    meter = flt[`ALK_SFE_METER];
    reason = `ALK_DROP_NONE;
    sdu_over = apply && flt[`ALK_SFE_SDU] != 0 && f.len > flt[`ALK_SFE_SDU];
    if (f.too_long) reason = `ALK_DROP_TOO_LONG;
    else if (sdu_over) reason = `ALK_DROP_SDU;
    reach_gate = gate_en && reason == `ALK_DROP_NONE;
    gate_drop = 0;
    st.open = 1;
    st.ipv_en = 0;
    st.ipv = 0;
    if (gate_en) st = state_at(commits_m[gate], f.stamp);
    if (reach_gate) begin
      if (!st.open || inv_flag_m[gate] || oct_flag_m[gate]) begin
        gate_drop = 1;
        if (param_m[gate].inv_rx_en) inv_flag_m[gate] = 1;
      end else if (st.octet_max != 0) begin
        if (budget_since_m[gate] != st.since) begin
          budget_since_m[gate] = st.since;
          budget_left_m[gate]  = st.octet_max;
        end
        if (budget_left_m[gate] >= f.len) budget_left_m[gate] -= f.len;
        else begin
          gate_drop = 1;
          if (param_m[gate].octets_en) oct_flag_m[gate] = 1;
        end
      end
    end
    if (gate_drop) reason = `ALK_DROP_GATE;
    reach_meter = meter_en && reason == `ALK_DROP_NONE;
    color = `ALK_COLOR_GREEN;
    if (reach_meter) color = meters_m[meter].color(meter_now, f.len, f.dei, 1);
    if (reach_meter && meters_m[meter].cfg.valid &&
        (color == `ALK_COLOR_RED || (color == `ALK_COLOR_YELLOW && meters_m[meter].cfg.drop_yellow)))
      reason = `ALK_DROP_RED;
    drop = reason != `ALK_DROP_NONE;
    prio = (gate_en && st.ipv_en) ? st.ipv : f.pcp;
    e.verdict = '0;
    e.verdict[`ALK_VER_DROP] = drop;
    e.verdict[`ALK_VER_REASON] = reason;
    e.verdict[`ALK_VER_MASK] = 16'hffff ^ (16'd1 << f.port);
    e.verdict[`ALK_VER_CLASS] = 3'(7 - prio);
    e.verdict[`ALK_VER_DE] = f.dei || color == `ALK_COLOR_YELLOW;
    e.verdict[`ALK_VER_LEN] = f.len;
    expect_q[f.port].push_back(e);
    if (apply) begin
      bit [`ALK_PST_W-1:0] r = '0;
      r[`ALK_PST_FILTER] = 10'(f.stream);
      r[`ALK_PST_PASS] = !f.too_long && !sdu_over && !gate_drop;
      r[`ALK_PST_SDU_PASS] = !sdu_over;
      r[`ALK_PST_RED] = color == `ALK_COLOR_RED;
      r[`ALK_PST_METER] = 8'(meter);
      r[`ALK_PST_METER_EN] = meter_en;
      r[`ALK_PST_COLOR] = color;
      pst_expect_q.push_back(r);
    end
    if (reason == `ALK_DROP_GATE) gate_drops++;
    if (reason == `ALK_DROP_RED) red_drops++;
    if (color == `ALK_COLOR_YELLOW) yellows++;
    if (!drop) passes++;
  endfunction


  // verdict and statistics monitors
  always @(posedge clk) begin
    for (int p = 0; p < N; p++) begin
      if (m_verdict_valid[p] && !rst) begin
        automatic bit [`ALK_VER_W-1:0] got = m_verdict_data[p*`ALK_VER_W+:`ALK_VER_W];
        verdicts_seen++;
        checks++;
        if (expect_q[p].size() == 0)
          fail($sformatf("port %0d: verdict %h without a frame", p, got));
        else begin
          automatic expect_t e = expect_q[p].pop_front();
          if (got !== e.verdict)
            fail($sformatf(
                 "port %0d: verdict %h (drop %0d reason %0d class %0d de %0d), expected %h (drop %0d reason %0d class %0d de %0d)",
                 p,
                 got,
                 got[`ALK_VER_DROP],
                 got[`ALK_VER_REASON],
                 got[`ALK_VER_CLASS],
                 got[`ALK_VER_DE],
                 e.verdict,
                 e.verdict[`ALK_VER_DROP],
                 e.verdict[`ALK_VER_REASON],
                 e.verdict[`ALK_VER_CLASS],
                 e.verdict[`ALK_VER_DE]
                 ));
        end
      end
    end
    if (pst_valid && !rst) begin
      checks++;
      if (pst_expect_q.size() == 0) fail("statistics record without a frame");
      else begin
        automatic bit [`ALK_PST_W-1:0] want = pst_expect_q.pop_front();
        if (pst_data !== want) fail($sformatf("statistics record %h, expected %h", pst_data, want));
      end
    end
  end

  task automatic drain();
    int idle = 0;
    while (idle < 400) begin
      @(posedge clk);
      idle++;
      for (int p = 0; p < N; p++) if (schedule_q[p].size() || header_q[p].size()) idle = 0;
    end
  endtask

  task automatic wait_until(u64 t);
    while (sched_now < t) @(posedge clk);
  endtask

  // frames stamped at every offset in near of each time in times, on stream s from port p
  function automatic void frames_around(int p, int s, u64 t, int len = 64);
    longint offsets[] = '{-100, -60, -20, -2, -1, 0, 1, 2, 20, 60, 100};
    foreach (offsets[i]) add_frame(p, s, t + offsets[i], len, 3'(i % 8));
  endfunction

  // tests
  string test_name;

  task automatic test_gate_change();
    u64 ct1, ct2, x0, b2, b3;
    // gate 0: truncation, gate 1: extension of the old schedule's last cycle
    pool_write(0, entry(1, 10000, 1, 3'd6));
    pool_write(1, entry(0, 6000));
    pool_write(4, entry(0, 3000, 1, 3'd5));
    pool_write(5, entry(1, 5000));
    pool_write(8, entry(1, 2000, 1, 3'd2));
    pool_write(9, entry(0, 2000));
    for (int g = 0; g < 3; g++) stream_add(g, 1, g, 0, 0);
    param_write(0, param(sched_now - 3000, 16000, 0, 0, 2));
    param_write(1, param(sched_now - 5000, 16000, 5000, 0, 2));
    param_write(2, param(sched_now + 40000, 4000, 0, 8, 2));
    commit_gates(ct1);
    for (int k = 0; k < 12; k++) begin
      frames_around(8, 2, commits_m[2][0].change - 8000 + k * 2000);
      frames_around(9, 0, commits_m[0][0].change + k * 2000 - 200);
    end
    wait_until(commits_m[0][0].change + 5000);
    // the next old cycle start after the second commit lead
    x0 = commits_m[0][0].change;
    while (x0 < sched_now + 40000) x0 += 16000;
    b2 = x0 + 4000;
    b3 = commits_m[1][0].change;
    while (b3 < sched_now + 40000) b3 += 16000;
    b3 += 19000;
    param_write(0, param(b2, 8000, 0, 4, 2));
    param_write(1, param(b3, 8000, 0, 4, 2));
    commit_gates(ct2);
    if (commits_m[0][1].change != b2 || commits_m[1][1].change != b3)
      fail("change times not as planned");
    for (int k = -2; k < 4; k++) begin
      for (int g = 0; g < 2; g++) begin
        u64 base = commits_m[g][1].change + longint'(k) * 8000;
        frames_around(g, g, base);
        frames_around(g + 2, g, base + 3000);
        frames_around(g + 4, g, base - 6000);
      end
    end
    frames_around(10, 0, x0);
    frames_around(11, 1, b3 - 3000);
    frames_around(12, 0, ct2);
    drain();
    wait_until(b3 + 30000);
    drain();
    // operational parameters after the change
    begin
      bit [  1:0] st;
      bit [127:0] rd;
      tbl_cmd(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_READ, 16'h8000 | 1, '0, st, rd);
      checks++;
      if (st != `ALK_TBL_ST_OK || rd[`ALK_SGP_START] != 4 || rd[`ALK_SGP_LEN] != 2 || !rd[`ALK_SGP_OPER] ||
          rd[`ALK_SGP_CHANGE] != b2)
        fail($sformatf("operational word 1 of gate 0: status %0d data %h", st, rd));
      tbl_cmd(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_READ, 16'h8000 | 2, '0, st, rd);
      checks++;
      if (rd[`ALK_SGP_BASE] != b3 || rd[`ALK_SGP_CYCLE] != 8000)
        fail($sformatf("operational word 0 of gate 1: %h", rd));
    end
  endtask

  task automatic test_short_cycle();
    u64 ct;
    pool_write(16, entry(1, 3000));
    pool_write(17, entry(0, 3000, 1, 3'd4));
    pool_write(18, entry(1, 3000, 1, 3'd1));
    stream_add(5, 1, 7, 0, 0);
    param_write(7, param(sched_now - 1000, 7000, 0, 16, 3));
    commit_gates(ct);
    for (int k = 0; k < 8; k++) begin
      u64 x = commits_m[7][0].change + k * 7000;
      frames_around(k % N, 5, x);
      frames_around((k + 1) % N, 5, x + 3000);
      frames_around((k + 2) % N, 5, x + 6000);
    end
    frames_around(3, 5, ct);
    drain();
  endtask

  task automatic test_many_gates();
    u64 ct;
    pool_write(100, entry(1, 2000, 1, 3'd3));
    pool_write(101, entry(0, 2000));
    for (int g = 0; g < 256; g++) begin
      stream_add(g, 1, g, 0, 0);
      param_write(g, param(EPOCH_NS + 15 * g, 4000, 0, 100, 2));
    end
    commit_gates(ct);
    for (int k = 0; k < 40; k++) begin
      int g = $urandom_range(255);
      u64 t = commits_m[g][0].change + $urandom_range(20) * 2000;
      frames_around(k % N, g, t);
    end
    wait_until(ct + 2000);
    for (int k = 0; k < 200; k++) begin
      int g = $urandom_range(255);
      u64 t = sched_now + 3000 + k * 200;
      u64 phase = (t - commits_m[g][0].change) % 2000;
      add_frame(k % N, g, t - phase + $urandom_range(200) - 100, 64, 3'(k));
    end
    drain();
  endtask

  task automatic test_octets();
    u64 ct;
    // gate 20 counts octets and closes on excess, gate 21 only drops, gate 22 closes on a closed hit
    pool_write(200, entry(1, 10000, 0, 0, 300));
    pool_write(201, entry(0, 4000));
    stream_add(30, 1, 20, 0, 0);
    stream_add(31, 1, 21, 0, 0);
    stream_add(32, 1, 22, 0, 0);
    pool_write(202, entry(1, 10000, 0, 0, 1000));
    pool_write(203, entry(0, 4000));
    stream_add(33, 1, 23, 0, 0);
    param_write(23, param(sched_now, 14000, 0, 202, 2));
    param_write(20, param(sched_now, 14000, 0, 200, 2, 1, 0, 1));
    param_write(21, param(sched_now, 14000, 0, 200, 2, 1, 0, 0));
    param_write(22, param(sched_now, 14000, 0, 200, 2, 1, 1, 0));
    commit_gates(ct);
    for (int k = 0; k < 3; k++) begin
      u64 x = commits_m[20][0].change + k * 14000;
      for (int i = 0; i < 5; i++) begin
        add_frame(1, 31, x + 1000 + i * 500, 100, 0, 0, 600);
        if (k == 0) add_frame(2, 30, x + 1000 + i * 500, 100, 0, 0, 600);
        add_frame(3, 32, x + 1000 + i * 500, 80, 0, 0, 600);
      end
      if (k == 1) add_frame(3, 32, x + 11000, 80, 0, 0, 600);
      // every port at once into one budget, so frames of the gate meet in consecutive cycles
      for (int p = 0; p < N; p++) add_frame(p, 33, x + 5000, 64 + 20 * p, 0, 0, 600);
    end
    drain();
    wait_until(commits_m[20][0].change + 3 * 14000 + 2000);
    drain();
    begin
      bit [1:0] st;
      bit [127:0] rd, w;
      tbl_cmd(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_READ, 2 * 20 + 1, '0, st, rd);
      checks++;
      if (!rd[`ALK_SGP_OCTETS] || rd[`ALK_SGP_INV_RX]) fail($sformatf("gate 20 flags %h", rd));
      tbl_cmd(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_READ, 2 * 22 + 1, '0, st, rd);
      checks++;
      if (!rd[`ALK_SGP_INV_RX] || rd[`ALK_SGP_OCTETS]) fail($sformatf("gate 22 flags %h", rd));
      // clear both flags by writing ones, which also marks the gates for the next commit
      w = rd;
      w[127:32] = '0;
      w[`ALK_SGP_INV_RX] = 1;
      tbl_expect(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_WRITE, 2 * 22 + 1, w, `ALK_TBL_ST_OK,
                 "flag clear");
      inv_flag_m[22] = 0;
      dirty_m[22] = 1;
      tbl_cmd(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_READ, 2 * 22 + 1, '0, st, rd);
      checks++;
      if (rd[`ALK_SGP_INV_RX]) fail("invalid receive flag not cleared");
    end
    begin
      u64 x = commits_m[20][0].change;
      while (x < sched_now + 2000) x += 14000;
      add_frame(4, 32, x + 1000, 80, 0, 0, 600);
      add_frame(4, 30, x + 1000, 80, 0, 0, 600);
    end
    drain();
  endtask

  // Frames past the longest forwarded length, flagged too long as the receive port sends them, on
  // streams with and without a maximum SDU, next to frames within it. Each verdict carries the
  // whole length and each statistics record the SDU outcome of that length.
  task automatic test_long();
    int sdus[4] = '{0, 100, 1500, 2047};
    int lengths[$] = '{2000, 2047, 2048, 2100, 4096, 9000, 65535, 1500, 1501};
    foreach (sdus[i]) stream_add(50 + i, 0, 0, 0, 0, sdus[i]);
    for (int k = 0; k < 4; k++) begin
      lengths.shuffle();
      foreach (lengths[i])
        add_frame((k * 5 + i) % N, 50 + (i + k) % 4, sched_now - step_total + 200 + 40 * i,
                  lengths[i], 3'(i), 0, 100);
      add_frame(k, -1, sched_now - step_total + 600, 9000, 0, 0, 100);
      drain();
    end
  endtask

  task automatic test_tables();
    bit [1:0] st;
    bit [127:0] rd;
    u64 ct;
    tbl_expect(`ALK_TBL_SGATE, `ALK_TBL_OP_WRITE, 300, pool_word(entry(1, 1999)),
               `ALK_TBL_ST_REFUSED, "short interval");
    tbl_expect(`ALK_TBL_SGATE, `ALK_TBL_OP_WRITE, 2048, pool_word(entry(1, 5000)),
               `ALK_TBL_ST_REFUSED, "pool index");
    tbl_expect(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_WRITE, 2 * 40, {32'd0, 32'd1999, 64'd0},
               `ALK_TBL_ST_REFUSED, "short cycle");
    tbl_expect(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_WRITE, 2 * 40 + 1, 128'(2040 | (20 << 12)),
               `ALK_TBL_ST_REFUSED, "list past the pool");
    tbl_expect(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_WRITE, 16'h8000 | 80, '0, `ALK_TBL_ST_REFUSED,
               "operational write");
    tbl_expect(`ALK_TBL_METER, `ALK_TBL_OP_WRITE, 256 + 3, '0, `ALK_TBL_ST_REFUSED,
               "meter state write");
    // an entry never written reads as the reset fills it
    tbl_cmd(`ALK_TBL_SGATE, `ALK_TBL_OP_READ, 1777, '0, st, rd);
    checks++;
    if (rd !== pool_word(entry(1, `ALK_SG_MIN_NS))) fail($sformatf("pool entry after reset %h", rd));
    pool_write(300, entry(1, 5000, 1, 3'd7, 1234));
    tbl_cmd(`ALK_TBL_SGATE, `ALK_TBL_OP_READ, 300, '0, st, rd);
    checks++;
    if (rd !== pool_word(pool_m[300])) fail($sformatf("pool read %h", rd));
    // an enabled gate with an empty list is refused at the commit
    param_write(41, param(sched_now, 4000, 0, 0, 0));
    param_write(42, param(sched_now, 4000, 0, 300, 1));
    commit_gates(ct);
    repeat (300) @(posedge clk);
    tbl_expect(`ALK_TBL_SGATE, `ALK_TBL_OP_WRITE, 301, pool_word(entry(1, 5000)),
               `ALK_TBL_ST_REFUSED, "pool write while pending");
    tbl_cmd(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_READ, 2 * 42 + 1, '0, st, rd);
    checks++;
    if (!rd[`ALK_SGP_PENDING] || rd[`ALK_SGP_CHANGE] != commits_m[42][0].change)
      fail($sformatf("pending gate 42: %h", rd));
    while (sch_pending) @(posedge clk);
    tbl_cmd(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_READ, 2 * 42 + 1, '0, st, rd);
    checks++;
    if (rd[`ALK_SGP_PENDING] || !rd[`ALK_SGP_OPER]) fail($sformatf("operational gate 42: %h", rd));
    tbl_cmd(`ALK_TBL_SGATE_PARAM, `ALK_TBL_OP_READ, 2 * 42, '0, st, rd);
    checks++;
    if (rd[`ALK_SGP_CYCLE] != 4000) fail($sformatf("admin word 0 of gate 42: %h", rd));
  endtask

  function automatic meter_cfg_t mcfg(real cir_gbps, real eir_gbps, int cbs, int ebs, bit cf = 0,
                                      bit aware = 0, bit doy = 0, bit mafr_en = 0);
    meter_cfg_t c;
    c.cir = 32'($rtoi(cir_gbps / 8.0 * 16777216.0));
    c.eir = 32'($rtoi(eir_gbps / 8.0 * 16777216.0));
    c.cbs = 24'(cbs);
    c.ebs = 24'(ebs);
    c.cf = cf;
    c.color_aware = aware;
    c.drop_yellow = doy;
    c.mafr_en = mafr_en;
    c.mafr = 0;
    c.valid = 1;
    return c;
  endfunction

  task automatic test_meters();
    meter_cfg_t cfgs[8];
    cfgs[0] = mcfg(1.0, 0.5, 3000, 2000);
    cfgs[1] = mcfg(1.0, 0.5, 3000, 2000, 1);
    cfgs[2] = mcfg(2.0, 1.0, 1600, 3200, 0, 1);
    cfgs[3] = mcfg(0.3, 0.3, 1600, 1600, 1, 1, 1);
    cfgs[4] = mcfg(0.5, 0.0, 2000, 0, 0, 0, 0, 1);
    cfgs[5] = mcfg(5.0, 2.0, 10000, 10000, 1);
    cfgs[6] = mcfg(0.01, 0.02, 1518, 1518, 1, 1);
    cfgs[7] = mcfg(9.0, 9.0, 200000, 200000);
    for (int m = 0; m < 8; m++) begin
      meter_write(m, cfgs[m]);
      stream_add(40 + m, 0, 0, 1, m);
    end
    // bursts from several ports into one meter, gaps and random lengths
    for (int burst = 0; burst < 6; burst++) begin
      u64 t0 = sched_now + 1000 + burst * 4000;
      for (int i = 0; i < 60; i++) begin
        int m = $urandom_range(7);
        int p = $urandom_range(N - 1);
        add_frame(p, 40 + m, t0 + $urandom_range(2000), $urandom_range(1518, 64), 3'($urandom),
                  1'($urandom), 200);
      end
      // back to back on one meter from every port
      for (int p = 0; p < N; p++)
      add_frame(p, 40 + (burst % 8), t0 + 2500, 64 + 100 * (p % 4), 0, p % 2, 200);
    end
    drain();
    // a step forward and one back must not change the accrual
    wait_until(sched_now + 2000);
    step_apply_now(64'd5_000_000);
    for (int i = 0; i < 40; i++)
      add_frame(i % N, 40 + (i % 8), sched_now - step_total + 500 + i * 50, 300, 0, 0, 100);
    drain();
    step_apply_now(-64'sd7_000_000);
    for (int i = 0; i < 40; i++)
      add_frame(i % N, 40 + (i % 8), sched_now - step_total + 500 + i * 50, 300, 0, 0, 100);
    drain();
    // meter state read back
    begin
      bit [  1:0] st;
      bit [127:0] rd;
      tbl_cmd(`ALK_TBL_METER, `ALK_TBL_OP_READ, 256 + 5, '0, st, rd);
      checks++;
      if (st != `ALK_TBL_ST_OK || rd[`ALK_MTS_COMMITTED] != meters_m[5].committed[31:0] ||
          rd[`ALK_MTS_EXCESS] != meters_m[5].excess[31:0])
        fail($sformatf(
             "meter 5 state %h, model C %0d E %0d", rd, meters_m[5].committed, meters_m[5].excess));
      tbl_cmd(`ALK_TBL_METER, `ALK_TBL_OP_READ, 4, '0, st, rd);
      checks++;
      if (rd[`ALK_MTE_MAFR] != meters_m[4].cfg.mafr)
        fail($sformatf("meter 4 MAFR %0d", rd[`ALK_MTE_MAFR]));
    end
  endtask

  longint long_offsets_before[] = '{900, 600, 300, 100, 20, 1};
  longint long_steps[] = '{64'sd3_300_123, -64'sd2_100_321, -64'sd1_230, 64'sd4_567};

  // The step is seen by the unit as a jump of sched_now with step_apply one cycle before it.
  task automatic step_apply_now(u64 offset);
    @(posedge clk);
    step_apply  <= 1'b1;
    step_offset <= offset;
    step_epoch  <= sched_epoch + 1'b1;
    @(posedge clk);
    step_apply  <= 1'b0;
    step_total  <= step_total + offset;
    sched_epoch <= step_epoch;
  endtask

  task automatic test_line_rate();
    u64 t0;
    int frames;
    for (int p = 0; p < N; p++) begin
      meter_write(p, mcfg(2.0 + p * 0.5, 1.5, 3000, 3000, p % 2, p % 3 == 0, p == 5));
      stream_add(60 + p, 0, 0, 1, p);
    end
    meter_write(16, mcfg(50.0, 20.0, 20000, 20000, 1));
    stream_add(80, 0, 0, 1, 16);
    if (!$value$plusargs("frames=%d", frames)) frames = 300;
    t0 = sched_now + 200;
    // 64 B frames every 67.2 ns on every port, every one metered
    for (int p = 0; p < N; p++) begin
      for (int i = 0; i < frames; i++) begin
        u64 t = t0 + (i * 672 + p * 37) / 10;
        add_frame(p, (i % 10 == 9 && p < 2) ? 80 : 60 + p, t, 64, 3'(i), 1'(i % 5 == 0), 300);
      end
    end
    drain();
    checks++;
    if (verdicts_seen != frames_sent)
      fail($sformatf("%0d verdicts for %0d frames", verdicts_seen, frames_sent));
    checks++;
    if (most_outstanding >= MAX_OUTSTANDING)
      fail($sformatf("a port had %0d frames waiting for their tail", most_outstanding));
  endtask

  // A timed step: announced one step lead ahead, applied when the schedule time reaches step_at.
  task automatic step_timed(u64 offset);
    @(posedge clk);
    step_pending <= 1'b1;
    step_at      <= sched_now + `ALK_STEP_LEAD_NS;
    step_offset  <= offset;
    step_epoch   <= sched_epoch + 1'b1;
    @(posedge clk);
    while (sched_now < step_at) @(posedge clk);
    step_apply <= 1'b1;
    @(posedge clk);
    step_apply   <= 1'b0;
    step_pending <= 1'b0;
    step_total   <= step_total + offset;
    sched_epoch  <= step_epoch;
    @(posedge clk);
  endtask

  // A step lands 100 ns after a gate event. Frames stamped before it in the old time and around
  // the events after it in the new time must get the state of the schedule at their stamps.
  task automatic step_around_event(longint offset, int settle);
    u64 e, after, target;
    longint old_offsets[] = '{-100, -60, -20, -1, 0, 1, 20, 60};
    longint new_offsets[] = '{0, 1, 20, 60, 100, 300, 600, 900};
    e = commits_m[50][0].change;
    while (e < sched_now + `ALK_STEP_LEAD_NS + 2000) e += 5000;
    e += 3000;
    wait_until(e + 100 - `ALK_STEP_LEAD_NS);
    // frames stamped before the step in the old epoch, presented up to 800 ns later
    foreach (old_offsets[i]) add_frame(i % N, 90, e + old_offsets[i], 64, 3'(i), 0, 100 + 100 * i);
    foreach (old_offsets[i])
    add_frame((i + 3) % N, 91, e + old_offsets[i] - 2500, 64, 3'(i), 0, 100 + 100 * i);
    step_timed(u64'(offset));
    target = sched_now;
    stamp_shift = step_total;
    if (settle == 0)
      foreach (new_offsets[i]) add_frame(i % N, 90, target + new_offsets[i], 64, 3'(i), 0, 300);
    after = commits_m[50][0].change;
    while (after < target + settle) after += 5000;
    for (int k = 0; k < 4; k++) begin
      frames_around(k, 90, after + k * 5000);
      frames_around(k + 4, 90, after + k * 5000 + 3000);
      frames_around(k + 8, 91, after + k * 5000 + 2500);
    end
    drain();
  endtask

  task automatic test_step();
    u64 ct;
    pool_write(400, entry(1, 3000, 1, 3'd2));
    pool_write(401, entry(0, 2000));
    pool_write(402, entry(0, 2500));
    pool_write(403, entry(1, 2500, 1, 3'd6));
    stream_add(90, 1, 50, 0, 0);
    stream_add(91, 1, 51, 0, 0);
    param_write(50, param(sched_now - 500, 5000, 0, 400, 2));
    param_write(51, param(sched_now - 500, 5000, 0, 402, 2));
    commit_gates(ct);
    wait_until(commits_m[50][0].change + 1000);
    step_around_event(64'sd1_000_250, 0);
    step_around_event(-64'sd2_000_123, 0);
    step_around_event(-64'sd3_100, 0);
    step_around_event(64'sd7_777, 0);
  endtask

  // frames on stream s stamped at t plus each offset, in the epoch of the time they are added in
  function automatic void frames_after(int p, int s, u64 t);
    longint offsets[] = '{0, 1, 50, 300, 700, 950};
    foreach (offsets[i]) add_frame((p + i) % N, s, t + offsets[i], 64, 3'(i), 0, 100 + 100 * i);
  endfunction

  // A forward step jumps over a pending change. From the landing on, the new list runs at the
  // entry in force there, counted from the change time, and not from its first entry.
  task automatic test_step_change();
    u64 ct, change, land, x;
    gate_param_t p;
    pool_write(600, entry(1, 3000, 1, 3'd1));
    pool_write(601, entry(0, 2000));
    pool_write(610, entry(0, 2000));
    pool_write(611, entry(1, 2000, 1, 3'd3));
    pool_write(612, entry(0, 2000));
    pool_write(613, entry(1, 2000, 1, 3'd5));
    stream_add(92, 1, 62, 0, 0);
    stream_add(93, 1, 63, 0, 0);
    param_write(62, param(sched_now - 700, 5000, 0, 600, 2));
    param_write(63, param(sched_now - 700, 5000, 0, 600, 2));
    commit_gates(ct);
    wait_until(commits_m[62][0].change + 1000);

    // The step is requested once the commit's lead has passed, as the register block requires.
    // Gate 62 changes about 7 us after the step's instant and the step lands 43 us after the
    // change, five cycles into the new list; gate 63 changes 4.7 us after gate 62.
    p = param(sched_now + 73_000, 8000, 0, 610, 4);
    param_write(62, p);
    p.base = sched_now + 73_000 + 4_700;
    param_write(63, p);
    commit_gates(ct);
    wait_until(ct + 200);
    change = commits_m[62][1].change;
    if (change < sched_now + `ALK_STEP_LEAD_NS + 1000) fail("test set-up: change not after the step");
    foreach (long_offsets_before[i])
    add_frame(i % N, 92, sched_now + `ALK_STEP_LEAD_NS - long_offsets_before[i], 64, 3'(i), 0,
              100 + 100 * i);
    step_timed(64'(change - (sched_now + `ALK_STEP_LEAD_NS) + 43_000));
    land = sched_now;
    stamp_shift = step_total;
    if (land <= commits_m[63][1].change || land < change + 42_000)
      fail("test set-up: the step does not jump over the changes");
    frames_after(0, 92, land);
    frames_after(6, 93, land);
    x = change;
    while (x < land) x += 2000;
    for (int k = 0; k < 6; k++) begin
      frames_around(k, 92, x + k * 2000);
      frames_around(k + 8, 93, commits_m[63][1].change + ((land - commits_m[63][1].change) / 2000 + 1 + k) * 2000);
    end
    drain();
  endtask

  // A backward step, requested after a commit's lead, lands inside that lead, and the gate
  // already showed the commit's initial state in the old time. Until the commit's CurrentTime
  // comes again the gate shows its state from before the commit. A second commit, taken while
  // a step back is pending, has its CurrentTime moved by the step; the register block refuses
  // such a commit, the unit does not.
  task automatic test_step_init();
    u64 ct, land;
    gate_param_t p;
    pool_write(620, entry(1, 2000, 1, 3'd4));
    pool_write(621, entry(0, 3000));
    stream_add(94, 1, 64, 0, 0);
    stream_add(95, 1, 65, 0, 0);

    // gate 64 is enabled with a closed initial state and a change well after the step
    p = param(sched_now + 90_000, 5000, 0, 620, 2);
    p.init_open = 0;
    p.init_ipv_en = 1;
    p.init_ipv = 3'd6;
    param_write(64, p);
    commit_gates(ct);
    wait_until(ct + 500);
    foreach (long_offsets_before[i])
    add_frame(i % N, 94, ct + 1500 + long_offsets_before[i], 64, 3'(i), 0, 100 + 100 * i);
    step_timed(-64'(sched_now + `ALK_STEP_LEAD_NS - ct + 6000));
    land = sched_now;
    stamp_shift = step_total;
    if (!(land < ct && land + 6100 > ct)) fail("test set-up: the step does not land in the lead");
    frames_after(0, 94, land);
    frames_around(6, 94, ct);
    frames_around(7, 94, ct + 2000);
    frames_around(8, 94, commits_m[64][0].change);
    frames_around(9, 94, commits_m[64][0].change + 2000);
    drain();

    // gate 65 is committed while a step of -9 us is pending
    wait_until(commits_m[64][0].change + 3000);
    p = param(sched_now + 50_000, 5000, 0, 620, 2);
    p.init_open = 0;
    param_write(65, p);
    fork
      step_timed(-64'sd9_000);
      begin
        repeat (200) @(posedge clk);
        commit_gates(ct);
      end
    join
    land = sched_now;
    stamp_shift = step_total;
    if (ct != commits_m[65][0].current) fail("test set-up: commit model");
    frames_after(0, 95, land);
    frames_around(6, 95, ct);
    frames_around(7, 95, commits_m[65][0].change);
    drain();
  endtask

  // Every gate runs a list of up to 2,048 entries of one shared pool, and steps land deep
  // inside them while the calculator answers as late as it may.
  task automatic test_step_long();
    u64 ct, last_change, e, target;
    int unsigned sum[`ALK_SG_POOL+1];
    sum[0] = 0;
    for (int i = 0; i < `ALK_SG_POOL; i++) begin
      pool_write(i, entry(1'($urandom), 2000 + $urandom_range(4000), 1'($urandom), 3'($urandom)));
      sum[i+1] = sum[i] + pool_m[i].interval;
    end
    for (int g = 0; g < `ALK_SG_GATES; g++) begin
      int start = (g == 0) ? 0 : $urandom_range(1536);
      int len = (g == 0) ? `ALK_SG_POOL : `ALK_SG_POOL - start - $urandom_range(200);
      int unsigned total = sum[start+len] - sum[start];
      int unsigned cycle = (g % 4 == 3) ? total - $urandom_range(total / 8) : total;
      stream_add(g, 1, g, 0, 0);
      param_write(g, param(sched_now + 60000 + $urandom_range(20000), cycle, 0, start, len));
    end
    commit_gates(ct);
    last_change = 0;
    for (int g = 0; g < `ALK_SG_GATES; g++)
    if (commits_m[g][0].change > last_change) last_change = commits_m[g][0].change;
    wait_until(last_change + 3000);
    foreach (long_steps[k]) begin
      e = sched_now + `ALK_STEP_LEAD_NS;
      wait_until(e - `ALK_STEP_LEAD_NS + 200);
      e = sched_now + `ALK_STEP_LEAD_NS - 2;
      for (int i = 0; i < 40; i++) begin
        int g = $urandom_range(255);
        add_frame(i % N, g, e - $urandom_range(900), 64, 3'(i), 0, 100 + $urandom_range(700));
      end
      step_timed(u64'(long_steps[k]));
      $display("step %0d ns: gates ready %0d cycles after the announcement", long_steps[k],
               step_armed_cycles);
      target = sched_now;
      stamp_shift = step_total;
      for (int i = 0; i < 120; i++) begin
        int g = $urandom_range(255);
        add_frame(i % N, g, target + ((i < 60) ? $urandom_range(900) : $urandom_range(20000)), 64,
                  3'(i), 0, 100 + $urandom_range(600));
      end
      drain();
    end
  endtask

  // A timed step of about approx ns, moved so that the landing falls at position within the cycles of
  // a list counted from origin.
  task automatic step_landing(longint approx, u64 origin, u64 cycle, u64 position, output u64 landing);
    u64 at;
    longint phase;
    longint offset;
    @(posedge clk);
    at = sched_now + `ALK_STEP_LEAD_NS;
    phase = (longint'(at) + approx - longint'(origin)) % longint'(cycle);
    if (phase < 0) phase += longint'(cycle);
    // the landing nearest to the requested step
    offset = longint'(position) - phase;
    if (offset > longint'(cycle / 2)) offset -= longint'(cycle);
    if (offset <= -longint'(cycle / 2)) offset += longint'(cycle);
    offset += approx;
    landing = u64'(longint'(at) + offset);
    step_pending <= 1'b1;
    step_at      <= at;
    step_offset  <= u64'(offset);
    step_epoch   <= sched_epoch + 1'b1;
    @(posedge clk);
    while (sched_now < step_at) @(posedge clk);
    step_apply <= 1'b1;
    @(posedge clk);
    step_apply   <= 1'b0;
    step_pending <= 1'b0;
    step_total   <= step_total + u64'(offset);
    sched_epoch  <= step_epoch;
    @(posedge clk);
  endtask

  // Every gate runs the whole pool as one list of the shortest intervals. Each step lands 5 ns into
  // the last entry of gate 0, on the start of the first entry of gate 1, in the last ns of the cycle of
  // gate 2, on the start of the last entry of gate 3 and in the last ns of the first entry of gate 4.
  task automatic test_step_deep();
    u64 ct, origin, cycle, land, first_change, last_change, next;
    longint shift[`ALK_SG_GATES];
    u64 position[`ALK_SG_GATES];
    longint deep_steps[] = '{64'sd9_000_000, -64'sd4_500_000, -64'sd40_000, 64'sd4_100_000};
    longint after_landing[] = '{0, 1, 2, 20, 100, 400, 900};
    longint around_next[] = '{-20, -1, 0, 1, 20};
    for (int i = 0; i < `ALK_SG_POOL; i++)
      pool_write(i, entry(i % 3 != 1, `ALK_SG_MIN_NS, i % 2 == 0, 3'(i)));
    cycle = `ALK_SG_POOL * `ALK_SG_MIN_NS;
    position[0] = cycle - `ALK_SG_MIN_NS + 5;
    position[1] = 0;
    position[2] = cycle - 1;
    position[3] = cycle - `ALK_SG_MIN_NS;
    position[4] = `ALK_SG_MIN_NS - 1;
    // the other gates land within the last 50 entries or the first three, so every change falls
    // within 100 us of the commit
    for (int g = 5; g < `ALK_SG_GATES; g++)
      position[g] = (position[0] + cycle - $urandom_range(100_000)) % cycle;
    // the parameter writes take about 10 us before the commit
    origin = sched_now + 60_000;
    for (int g = 0; g < `ALK_SG_GATES; g++) begin
      shift[g] = longint'(position[0]) - longint'(position[g]);
      if (shift[g] > longint'(cycle / 2)) shift[g] -= longint'(cycle);
      if (shift[g] < -longint'(cycle / 2)) shift[g] += longint'(cycle);
      stream_add(g, 1, g, 0, 0);
      param_write(g, param(u64'(longint'(origin) + shift[g]), cycle, 0, 0, `ALK_SG_POOL));
    end
    commit_gates(ct);
    first_change = '1;
    last_change = 0;
    for (int g = 0; g < `ALK_SG_GATES; g++) begin
      if (commits_m[g][0].change < first_change) first_change = commits_m[g][0].change;
      if (commits_m[g][0].change > last_change) last_change = commits_m[g][0].change;
    end
    if (first_change != origin - 3994 || last_change > origin + 100_000)
      fail("test set-up: the lists do not start as planned");
    wait_until(last_change + 3000);
    foreach (deep_steps[k]) begin
      u64 e = sched_now + `ALK_STEP_LEAD_NS;
      wait_until(e - `ALK_STEP_LEAD_NS + 200);
      e = sched_now + `ALK_STEP_LEAD_NS - 2;
      for (int i = 0; i < 40; i++) begin
        int g = (i < 20) ? i % 5 : $urandom_range(255);
        add_frame(i % N, g, e - $urandom_range(900), 64, 3'(i), 0, 100 + $urandom_range(700));
      end
      step_landing(deep_steps[k], origin, cycle, position[0], land);
      stamp_shift = step_total;
      $display("step %0d ns: landing %0d, gates ready %0d cycles after the announcement",
               longint'(land) - longint'(step_at), land, step_armed_cycles);
      checks++;
      if ((land - origin) % cycle != position[0]) fail("test set-up: gate 0 does not land as planned");
      for (int g = 0; g < 5; g++) begin
        foreach (after_landing[i]) add_frame((g + i) % N, g, land + after_landing[i], 64, 3'(i), 0, 300);
        next = land + `ALK_SG_MIN_NS - position[g] % `ALK_SG_MIN_NS;
        foreach (around_next[i]) begin
          if (longint'(next) + around_next[i] >= longint'(land))
            add_frame((g + i + 7) % N, g, u64'(longint'(next) + around_next[i]), 64, 3'(i), 0, 300);
          add_frame((g + i + 11) % N, g, u64'(longint'(next) + `ALK_SG_MIN_NS + around_next[i]), 64, 3'(i),
                    0, 300);
        end
      end
      for (int i = 0; i < 40; i++)
        add_frame(i % N, $urandom_range(255), land + $urandom_range(20_000), 64, 3'(i), 0,
                  100 + $urandom_range(600));
      drain();
    end
  endtask

  // A budget stored with sequence s must not serve the interval 256 events later, which has the
  // same sequence and the same list entry.
  task automatic test_budget_wrap();
    u64 ct, x;
    pool_write(500, entry(1, 2000, 0, 0, 300));
    pool_write(501, entry(1, 2000, 0, 0, 300));
    stream_add(34, 1, 24, 0, 0);
    param_write(24, param(sched_now, 4000, 0, 500, 2));
    commit_gates(ct);
    x = commits_m[24][0].change;
    while (x < sched_now + 3000) x += 4000;
    for (int k = 0; k < 3; k++) begin
      add_frame(k, 34, x + 500, 200, 0, 0, 300);
      add_frame(k, 34, x + 900, 64, 0, 0, 300);
      add_frame(k + 4, 34, x + 256 * 2000 + 500, 200, 0, 0, 300);
      add_frame(k + 4, 34, x + 256 * 2000 + 700, 200, 0, 0, 300);
      x += 512 * 2000 + 4000;
    end
    drain();
  endtask

  initial begin
    for (int m = 0; m < `ALK_MTR_METERS; m++) begin
      meters_m[m] = new();
      meters_m[m].cfg = '0;
    end
    for (int g = 0; g < `ALK_SG_GATES; g++) begin
      param_m[g] = '0;
      param_m[g].init_open = 1;
      budget_since_m[g] = '1;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "gate_change";
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    while (!init_done) @(posedge clk);
    repeat (3) @(posedge clk);
    case (test_name)
      "gate_change": test_gate_change();
      "short_cycle": test_short_cycle();
      "many_gates": test_many_gates();
      "octets": test_octets();
      "tables": test_tables();
      "long": test_long();
      "meters": test_meters();
      "line_rate": test_line_rate();
      "step": test_step();
      "step_long": test_step_long();
      "step_deep": test_step_deep();
      "step_change": test_step_change();
      "step_init": test_step_init();
      "budget_wrap": test_budget_wrap();
      default: fail({"unknown test ", test_name});
    endcase
    drain();
    repeat (50) @(posedge clk);
    for (int p = 0; p < N; p++)
    if (expect_q[p].size())
      fail($sformatf("port %0d: %0d verdicts missing", p, expect_q[p].size()));
    if (pst_expect_q.size()) fail($sformatf("%0d statistics records missing", pst_expect_q.size()));
    checks++;
    if (late_frames != 0) fail($sformatf("%0d gated frames reached the unit over 1 us after their stamps", late_frames));
    checks++;
    if (changes_seen != changes_expected)
      fail($sformatf("%0d change errors, expected %0d", changes_seen, changes_expected));
    $display("most frames of one port between header and verdict %0d", most_outstanding);
    $display(
        "frames %0d verdicts %0d passed %0d gate drops %0d red drops %0d yellow %0d checks %0d errors %0d",
        frames_sent, verdicts_seen, passes, gate_drops, red_drops, yellows, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #8ms;
    fail("time-out");
    $finish;
  end

endmodule
