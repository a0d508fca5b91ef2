`include "alk_defs.vh"

module tb_walker;
  `include "walker_model.svh"

  localparam int NP = 16;
  localparam longint unsigned LOOKAHEAD = 2000;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  logic clk = 0;
  logic rst = 1;
  always #0.9375 clk = !clk;

  string test;
  int errors = 0;
  int trace_port = -1;

  // schedule time
  longint unsigned cycles = 0;
  longint unsigned time_origin = 64'd1_700_000_000_000_000_000;
  longint signed stepped = 0;
  logic [63:0] sched_now;
  logic [3:0] sched_epoch = 0;
  logic step_pending = 0;
  logic [63:0] step_at = 0;
  logic [63:0] step_offset = 0;
  logic [3:0] step_epoch = 0;
  logic step_apply = 0;

  assign sched_now = time_origin + (cycles * 15) / 8 + stepped;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    step_apply <= 0;
    if (step_pending && sched_now + 1 >= step_at && !step_apply) step_apply <= 1;
    if (step_apply) begin
      stepped <= stepped + $signed(step_offset);
      sched_epoch <= step_epoch;
      step_pending <= 0;
    end
  end

  task automatic request_step(longint signed offset);
    @(posedge clk);
    step_at <= sched_now + `ALK_STEP_LEAD_NS;
    step_offset <= offset;
    step_epoch <= sched_epoch + 1;
    step_pending <= 1;
    @(posedge clk);
    wait (!step_pending);
    @(posedge clk);
  endtask

  // a step of about the given offset, moved so that the landing falls at position within cycles of
  // length cycle counted from origin
  task automatic request_step_to(longint signed approx, longint unsigned origin, longint unsigned cycle,
                                 longint unsigned position);
    longint unsigned at;
    longint signed offset;
    longint signed phase;
    @(posedge clk);
    at = sched_now + `ALK_STEP_LEAD_NS;
    phase = longint'(at) + approx - longint'(origin);
    phase = phase % longint'(cycle);
    if (phase < 0) phase += longint'(cycle);
    // the landing nearest to the requested step
    offset = longint'(position) - phase;
    if (offset > longint'(cycle / 2)) offset -= longint'(cycle);
    if (offset <= -longint'(cycle / 2)) offset += longint'(cycle);
    offset += approx;
    step_at <= at;
    step_offset <= offset;
    step_epoch <= sched_epoch + 1;
    step_pending <= 1;
    $display("step at %0d by %0d ns", at, offset);
    @(posedge clk);
    wait (!step_pending);
    // when the master jumps, every port has sent its change points up to the normal lead past the landing
    for (int p = 0; p < NP; p++) begin
      automatic byte unsigned gate;
      automatic bit [1:0] operation;
      automatic longint unsigned since, next;
      if (last_epoch[p] != sched_epoch) begin
        $error("port %0d: no event of the new epoch at the step", p);
        errors++;
        continue;
      end
      model[p].at(last_time[p], gate, operation, since, next);
      if (next < sched_now + 1900) begin
        $error("port %0d: at the step only change points before %0d sent, landing %0d", p, next, sched_now);
        errors++;
      end
      if (next - sched_now < min_sent_at_step) min_sent_at_step = next - sched_now;
    end
    @(posedge clk);
  endtask

  // per-port signals
  logic commit_valid[NP];
  logic [63:0] commit_time;
  logic [63:0] adm_base[NP];
  logic [31:0] adm_cycle[NP], adm_ext[NP];
  logic [10:0] adm_len[NP];
  logic [8:0] adm_ctrl[NP];
  logic calc_req_valid[NP], calc_req_ready[NP];
  logic [63:0] calc_req_base[NP], calc_req_now[NP];
  logic [31:0] calc_req_cycle[NP];
  logic calc_resp_valid[NP];
  logic calc_resp_future;
  logic [63:0] calc_resp_start;
  logic tbl_cmd_valid = 0;
  logic [3:0] tbl_cmd_table;
  logic [2:0] tbl_cmd_op;
  logic [15:0] tbl_cmd_index;
  logic [127:0] tbl_cmd_data;
  logic tbl_done[NP];
  logic [1:0] tbl_status[NP];
  logic [15:0] tbl_index[NP];
  logic [127:0] tbl_rdata[NP];
  logic port_rst[NP];
  logic m_gev_valid[NP], m_gev_ready[NP];
  logic [`ALK_GEV_W-1:0] m_gev_data[NP];
  logic sch_pending[NP], sch_oper_valid[NP], evt_change_error[NP];
  logic [63:0] sch_change_time[NP], sch_oper_base[NP];
  logic [31:0] sch_oper_cycle[NP], sch_oper_ext[NP];
  logic [10:0] sch_oper_len[NP];
  int ready_percent = 100;

  for (genvar p = 0; p < NP; p++) begin : g_port
    alk_tsel_walker #(
        .PORT_ID(p)
    ) u_walker (
        .clk             (clk),
        .rst             (rst),
        .port_rst        (port_rst[p]),
        .sched_now       (sched_now),
        .sched_epoch     (sched_epoch),
        .step_pending    (step_pending),
        .step_at         (step_at),
        .step_offset     (step_offset),
        .step_epoch      (step_epoch),
        .step_apply      (step_apply),
        .commit_valid    (commit_valid[p]),
        .commit_time     (commit_time),
        .adm_base        (adm_base[p]),
        .adm_cycle       (adm_cycle[p]),
        .adm_ext         (adm_ext[p]),
        .adm_len         (adm_len[p]),
        .adm_ctrl        (adm_ctrl[p]),
        .calc_req_valid  (calc_req_valid[p]),
        .calc_req_ready  (calc_req_ready[p]),
        .calc_req_base   (calc_req_base[p]),
        .calc_req_cycle  (calc_req_cycle[p]),
        .calc_req_now    (calc_req_now[p]),
        .calc_resp_valid (calc_resp_valid[p]),
        .calc_resp_future(calc_resp_future),
        .calc_resp_start (calc_resp_start),
        .tbl_cmd_valid   (tbl_cmd_valid),
        .tbl_cmd_table   (tbl_cmd_table),
        .tbl_cmd_op      (tbl_cmd_op),
        .tbl_cmd_index   (tbl_cmd_index),
        .tbl_cmd_data    (tbl_cmd_data),
        .tbl_done        (tbl_done[p]),
        .tbl_status      (tbl_status[p]),
        .tbl_index       (tbl_index[p]),
        .tbl_rdata       (tbl_rdata[p]),
        .m_gev_valid     (m_gev_valid[p]),
        .m_gev_ready     (m_gev_ready[p]),
        .m_gev_data      (m_gev_data[p]),
        .sch_pending     (sch_pending[p]),
        .sch_change_time (sch_change_time[p]),
        .sch_oper_base   (sch_oper_base[p]),
        .sch_oper_cycle  (sch_oper_cycle[p]),
        .sch_oper_ext    (sch_oper_ext[p]),
        .sch_oper_len    (sch_oper_len[p]),
        .sch_oper_valid  (sch_oper_valid[p]),
        .evt_change_error(evt_change_error[p])
    );
  end

  // calculator: one request at a time, round robin, 5 to 40 cycles each
  int calc_turn = 0;
  initial begin
    for (int p = 0; p < NP; p++) begin
      calc_req_ready[p] = 0;
      calc_resp_valid[p] = 0;
    end
    forever begin
      automatic int chosen = -1;
      automatic longint unsigned base, now, cycle;
      @(posedge clk);
      for (int i = 0; i < NP && chosen < 0; i++) begin
        automatic int p = (calc_turn + i) % NP;
        if (!rst && calc_req_valid[p]) chosen = p;
      end
      if (chosen < 0) continue;
      calc_turn = (chosen + 1) % NP;
      base = calc_req_base[chosen];
      now = calc_req_now[chosen];
      cycle = calc_req_cycle[chosen];
      calc_req_ready[chosen] <= 1;
      @(posedge clk);
      calc_req_ready[chosen] <= 0;
      if (calc_hold > 0) begin
        repeat (calc_hold) @(posedge clk);
        calc_hold = 0;
      end
      if (cycle == 0) begin
        $error("calculator asked with cycle 0 by port %0d", chosen);
        errors++;
        cycle = 1;
      end
      repeat ($urandom_range(38, 3) + calc_extra) @(posedge clk);
      calc_resp_valid[chosen] <= 1;
      calc_resp_future <= now < base;
      calc_resp_start <= (now < base) ? base : base + ((now - base) / cycle) * cycle;
      @(posedge clk);
      calc_resp_valid[chosen] <= 0;
    end
  end

  // table 7
  int tbl_answers;
  logic [1:0] tbl_got_status;
  logic [15:0] tbl_got_index;
  logic [127:0] tbl_got_rdata;

  task automatic table_cmd(logic [2:0] op, logic [15:0] index, logic [127:0] data);
    int waited = 0;
    tbl_cmd_valid <= 1;
    tbl_cmd_table <= `ALK_TBL_GCL;
    tbl_cmd_op <= op;
    tbl_cmd_index <= index;
    tbl_cmd_data <= data;
    @(posedge clk);
    tbl_cmd_valid <= 0;
    tbl_answers = 0;
    while (tbl_answers == 0 && waited < 100) begin
      @(negedge clk);
      for (int p = 0; p < NP; p++) begin
        if (tbl_done[p]) begin
          tbl_answers++;
          tbl_got_status = tbl_status[p];
          tbl_got_index = tbl_index[p];
          tbl_got_rdata = tbl_rdata[p];
          if (p != index[11:8]) begin
            $error("port %0d answered a command for port %0d", p, index[11:8]);
            errors++;
          end
        end else if (tbl_status[p] != 0 || tbl_index[p] != 0 || tbl_rdata[p] != 0) begin
          $error("port %0d drives its table answer outside done", p);
          errors++;
        end
      end
      waited++;
    end
    if (tbl_answers != 1) begin
      $error("table command %0d index %04x: %0d answers", op, index, tbl_answers);
      errors++;
    end
    @(posedge clk);
  endtask

  function automatic logic [127:0] entry_data(byte unsigned gate, bit [1:0] operation, longint unsigned ns);
    logic [127:0] data = 0;
    data[`ALK_GCE_STATES] = gate;
    data[`ALK_GCE_OP] = operation;
    data[`ALK_GCE_INTERVAL] = ns;
    return data;
  endfunction

  task automatic write_entry(int p, int index, byte unsigned gate, bit [1:0] operation, longint unsigned ns,
                             logic [1:0] expect_status);
    table_cmd(`ALK_TBL_OP_WRITE, 16'(p * 256 + index), entry_data(gate, operation, ns));
    if (tbl_got_status != expect_status) begin
      $error("write port %0d entry %0d: status %0d, expected %0d", p, index, tbl_got_status, expect_status);
      errors++;
    end
  endtask

  task automatic check_read(int p, int index, bit oper, byte unsigned gate, bit [1:0] operation,
                            longint unsigned ns);
    table_cmd(`ALK_TBL_OP_READ, 16'(p * 256 + index) | (oper ? 16'h8000 : 16'h0), 0);
    if (tbl_got_status != `ALK_TBL_ST_OK || tbl_got_rdata != entry_data(gate, operation, ns) ||
        tbl_got_index != (16'(p * 256 + index) | (oper ? 16'h8000 : 16'h0))) begin
      $error("read port %0d entry %0d bank %0d: status %0d data %h", p, index, oper, tbl_got_status,
             tbl_got_rdata);
      errors++;
    end
  endtask

  // model of every port
  walker_model model[NP];
  int list_seg[NP];
  longint unsigned oper_ext_model[NP];
  bit oper_model[NP];
  longint unsigned change_model[NP];

  // admin list of a port: written through table 7 and kept for the model
  longint unsigned adm_iv[NP][256];
  byte unsigned adm_st[NP][256];
  bit [1:0] adm_op[NP][256];

  task automatic write_list(int p, int len, int low, int high);
    for (int i = 0; i < len; i++) begin
      adm_iv[p][i] = $urandom_range(high, low);
      adm_st[p][i] = 8'($urandom);
      adm_op[p][i] = 2'($urandom_range(2));
      write_entry(p, i, adm_st[p][i], adm_op[p][i], adm_iv[p][i], `ALK_TBL_ST_OK);
    end
  endtask

  function automatic longint unsigned list_sum(int p, int len);
    longint unsigned sum = 0;
    for (int i = 0; i < len; i++) sum += adm_iv[p][i];
    return sum;
  endfunction

  // commit of a set of ports; the model follows the 802.1Qbv List Config rules at CurrentTime
  task automatic commit(bit mask[NP]);
    longint unsigned ct;
    @(posedge clk);
    ct = sched_now + `ALK_COMMIT_LEAD_NS;
    commit_time <= ct;
    $display("commit with CurrentTime %0d", ct);
    for (int p = 0; p < NP; p++) commit_valid[p] <= mask[p];
    @(posedge clk);
    for (int p = 0; p < NP; p++) begin
      automatic longint unsigned base = adm_base[p], cycle = adm_cycle[p], change;
      automatic bit enable = adm_ctrl[p][`ALK_SCH_ENABLE];
      automatic int seg;
      commit_valid[p] <= 0;
      if (!mask[p]) continue;
      change = (base >= ct) ? base : base + ((ct - base + cycle - 1) / cycle) * cycle;
      change_model[p] = change;
      if (trace_port == p) $display("port %0d: change at %0d", p, change);
      if (oper_model[p]) begin
        model[p].end_segment(list_seg[p], change, oper_ext_model[p], ct);
      end else begin
        model[p].end_segment(model[p].segments - 1, (enable && change > ct) ? ct : change, 0, 0);
        if (enable && change > ct) begin
          seg = model[p].add_idle(ct, adm_ctrl[p][7:0]);
          model[p].end_segment(seg, change, 0, 0);
        end
      end
      if (enable) begin
        list_seg[p] = model[p].add_list(change, cycle, adm_len[p], 0);
        for (int i = 0; i < adm_len[p]; i++)
          model[p].set_entry(list_seg[p], i, adm_iv[p][i], adm_st[p][i], adm_op[p][i]);
        oper_ext_model[p] = adm_ext[p];
      end else begin
        void'(model[p].add_idle(change, 8'hFF));
      end
      oper_model[p] = enable;
    end
  endtask

  // checks on every gate event
  longint unsigned last_time[NP];
  logic [3:0] last_epoch[NP];
  bit started[NP];
  bit expect_now[NP];
  int events[NP];
  int now_events[NP];
  longint signed min_lead = 64'sh7FFF_FFFF_FFFF_FFFF;
  // a walk that no commit or step interrupts keeps its events the lookahead ahead, less the view pipeline;
  // while the list timer waits for the calculator the walk can fall behind, by at most the queue
  longint signed min_lead_allowed = 1900;
  longint signed min_now_lead = 64'sh7FFF_FFFF_FFFF_FFFF;
  longint unsigned min_sent_at_step = 64'hFFFF_FFFF_FFFF_FFFF;
  int calc_extra = 0;
  int calc_hold = 0;
  bit measure_lead = 0;

  function automatic longint unsigned view_of(logic [3:0] epoch);
    if (step_pending && epoch == step_epoch && step_epoch != sched_epoch) return sched_now + step_offset;
    return sched_now;
  endfunction

  for (genvar p = 0; p < NP; p++) begin : g_check
    always @(posedge clk) begin
      if (!rst && m_gev_valid[p] && m_gev_ready[p]) begin
        automatic logic [63:0] t = m_gev_data[p][`ALK_GEV_TIME];
        automatic logic [7:0] gate = m_gev_data[p][`ALK_GEV_STATES];
        automatic logic [1:0] operation = m_gev_data[p][`ALK_GEV_OP];
        automatic logic [3:0] epoch = m_gev_data[p][`ALK_GEV_EPOCH];
        automatic logic now_flag = m_gev_data[p][`ALK_GEV_NOW];
        automatic byte unsigned want_gate;
        automatic bit [1:0] want_op;
        automatic longint unsigned since, next, view;
        automatic longint signed lead;
        view = view_of(epoch);
        lead = longint'(t) - longint'(view);
        events[p]++;
        if (trace_port == p) $display("port %0d: now %0d event %0d states %02x now %0d epoch %0d", p, sched_now, t, gate, now_flag, epoch);
        if (t > view + LOOKAHEAD) begin
          $error("port %0d: event at %0d sent more than the lookahead ahead of %0d", p, t, view);
          errors++;
        end
        if ((!started[p] || expect_now[p] || epoch != last_epoch[p]) && !now_flag) begin
          $error("port %0d: first event of an epoch or after a reset is not NOW (t=%0d)", p, t);
          errors++;
        end
        if (now_flag) begin
          now_events[p]++;
          // the first event after a step, so every change point of the old epoch before the step was sent
          if (started[p] && !expect_now[p] && epoch != last_epoch[p] && epoch == step_epoch) begin
            model[p].at(last_time[p], want_gate, want_op, since, next);
            if (next < step_at) begin
              $error("port %0d: change point %0d before the step at %0d never sent", p, next, step_at);
              errors++;
            end
            if (measure_lead && lead < min_now_lead) min_now_lead = lead;
          end
          model[p].at(t, want_gate, want_op, since, next);
          if (expect_now[p] && (t > sched_now || next + 32 < sched_now)) begin
            $error("port %0d: resend starts at %0d, not with the event in force at %0d", p, t, sched_now);
            errors++;
          end
        end else begin
          if (measure_lead && lead < min_lead) min_lead = lead;
          if (measure_lead && lead < 1900) $display("port %0d: event at %0d sent %0d ns ahead", p, t, lead);
          model[p].at(last_time[p], want_gate, want_op, since, next);
          if (t != next) begin
            $error("port %0d: event at %0d, expected the change point %0d", p, t, next);
            errors++;
          end
        end
        model[p].at(t, want_gate, want_op, since, next);
        if (gate != want_gate || operation != want_op) begin
          $error("port %0d: at %0d states %02x op %0d, expected %02x op %0d", p, t, gate, operation, want_gate,
                 want_op);
          errors++;
        end
        if (step_pending && epoch != step_epoch && t >= step_at) begin
          $error("port %0d: event at %0d of the old epoch at or past the step", p, t);
          errors++;
        end
        started[p] <= 1;
        expect_now[p] <= 0;
        last_time[p] <= t;
        last_epoch[p] <= epoch;
      end
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_ready
    always @(posedge clk) m_gev_ready[p] <= !port_rst[p] && ($urandom_range(99) < ready_percent);
  end

  int change_errors = 0;
  always @(posedge clk) for (int p = 0; p < NP; p++) if (!rst && evt_change_error[p]) change_errors++;

  task automatic check_progress();
    for (int p = 0; p < NP; p++) begin
      automatic byte unsigned gate;
      automatic bit [1:0] operation;
      automatic longint unsigned since, next;
      model[p].at(last_time[p], gate, operation, since, next);
      if (next != NEVER && next + 64 < view_of(last_epoch[p]) + LOOKAHEAD) begin
        $error("port %0d: walker behind, change point %0d not sent, view %0d", p, next, view_of(last_epoch[p]));
        errors++;
      end
    end
  endtask

  task automatic check_oper(int p);
    if (sch_pending[p] || !sch_oper_valid[p] || sch_oper_base[p] != adm_base[p] || sch_oper_cycle[p] != adm_cycle[p]
        || sch_oper_ext[p] != adm_ext[p] || sch_oper_len[p] != adm_len[p] || sch_change_time[p] != change_model[p]) begin
      $error("port %0d: pending %0d oper %0d base %0d cycle %0d len %0d change %0d, expected change %0d", p,
             sch_pending[p], sch_oper_valid[p], sch_oper_base[p], sch_oper_cycle[p], sch_oper_len[p],
             sch_change_time[p], change_model[p]);
      errors++;
    end
  endtask

  // admin parameters of port p: a list of len entries and a cycle
  task automatic set_admin(int p, longint unsigned base, longint unsigned cycle, longint unsigned ext, int len,
                           bit enable);
    adm_base[p] = base;
    adm_cycle[p] = cycle;
    adm_ext[p] = ext;
    adm_len[p] = len;
    adm_ctrl[p] = {enable, 8'($urandom)};
  endtask

  task automatic wait_change();
    longint unsigned latest = 0;
    for (int p = 0; p < NP; p++) if (change_model[p] > latest) latest = change_model[p];
    wait (sched_now > latest + 100);
    repeat (8) @(posedge clk);
  endtask

  bit all[NP];
  bit none[NP];

  task automatic commit_all_lists(int len, int low, int high, bit past);
    for (int p = 0; p < NP; p++) begin
      automatic longint unsigned sum;
      write_list(p, len, low, high);
      sum = list_sum(p, len);
      set_admin(p, past ? sched_now - 1_000_000_000 - p * 777 : sched_now + 40_000 + p * 100,
                (p % 3 == 0) ? sum : (p % 3 == 1) ? sum * 3 / 4 + 1 : sum + 500 + p, 0, len, 1);
    end
    commit(all);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "past";
    void'($value$plusargs("trace=%d", trace_port));
    for (int p = 0; p < NP; p++) begin
      all[p] = 1;
      none[p] = 0;
      port_rst[p] = 0;
      commit_valid[p] = 0;
      started[p] = 0;
      expect_now[p] = 0;
      events[p] = 0;
      now_events[p] = 0;
      last_epoch[p] = 0;
      oper_model[p] = 0;
      model[p] = new();
      void'(model[p].add_idle(0, 8'hFF));
      set_admin(p, 0, 1000, 0, 1, 0);
    end
    repeat (10) @(posedge clk);
    rst <= 0;
    repeat (50) @(posedge clk);

    case (test)
      "past": begin
        // base time far in the past, a write while pending is refused, the banks swap at the change
        commit_all_lists(12, 128, 900, 1);
        for (int p = 0; p < NP; p += 5) write_entry(p, 3, 8'h55, 2'd0, 1000, `ALK_TBL_ST_REFUSED);
        measure_lead = 1;
        wait_change();
        for (int p = 0; p < NP; p++) check_oper(p);
        for (int p = 0; p < NP; p += 3) begin
          check_read(p, 5, 1, adm_st[p][5], adm_op[p][5], adm_iv[p][5]);
          write_entry(p, 5, 8'h3C, 2'd1, 4321, `ALK_TBL_ST_OK);
          check_read(p, 5, 0, 8'h3C, 2'd1, 4321);
          check_read(p, 5, 1, adm_st[p][5], adm_op[p][5], adm_iv[p][5]);
        end
        repeat (20_000) @(posedge clk);
      end
      "ext": begin
        min_lead_allowed = 200;
        // a running list, then a change that extends its last cycle (odd ports) or truncates it (even ports)
        for (int p = 0; p < NP; p++) begin
          automatic longint unsigned sum;
          write_list(p, 6, 128, 700);
          sum = list_sum(p, 6);
          set_admin(p, sched_now - 5_000_000 - 13 * p, sum + 100, (sum + 100) / 2, 6, 1);
        end
        commit(all);
        wait_change();
        for (int p = 0; p < NP; p++) begin
          automatic longint unsigned c = adm_cycle[p], x = adm_ext[p], grid, base = adm_base[p];
          automatic longint unsigned target = sched_now + `ALK_COMMIT_LEAD_NS + 5000 + 3 * c;
          grid = base + ((target - base + c - 1) / c) * c;
          write_list(p, 4, 128, 500);
          set_admin(p, (p % 2 == 1) ? grid + x - 50 - 3 * p : grid + x + 50 + 3 * p, list_sum(p, 4) + 77, 0, 4, 1);
        end
        measure_lead = 1;
        commit(all);
        wait_change();
        for (int p = 0; p < NP; p++) check_oper(p);
        repeat (20_000) @(posedge clk);
      end
      "len256": begin
        commit_all_lists(256, 128, 300, 1);
        measure_lead = 1;
        wait_change();
        repeat (60_000) @(posedge clk);
      end
      "one": begin
        for (int p = 0; p < NP; p++) begin
          write_list(p, 1, 128, (p % 2 == 0) ? 128 : 3000);
          set_admin(p, sched_now - 1_000_000 + 11 * p, (p % 4 < 2) ? adm_iv[p][0] : 700, 0, 1, 1);
        end
        commit(all);
        measure_lead = 1;
        wait_change();
        repeat (20_000) @(posedge clk);
      end
      "short16": begin
        commit_all_lists(16, 128, 128, 1);
        measure_lead = 1;
        wait_change();
        repeat (40_000) @(posedge clk);
      end
      "step": begin
        // the cycle cut at the step is short, and the next one is prepared only after it is handed out
        min_lead_allowed = 1500;
        commit_all_lists(20, 128, 800, 1);
        wait_change();
        // once running, a step back past the base shows the admin gate states until the base returns
        for (int p = 0; p < NP; p++) begin
          model[p] = new();
          void'(model[p].add_idle(0, adm_ctrl[p][7:0]));
          list_seg[p] = model[p].add_list(adm_base[p], adm_cycle[p], adm_len[p], 0);
          for (int i = 0; i < adm_len[p]; i++)
            model[p].set_entry(list_seg[p], i, adm_iv[p][i], adm_st[p][i], adm_op[p][i]);
        end
        measure_lead = 1;
        request_step(1_000_123);
        repeat (3000) @(posedge clk);
        request_step(-777);
        repeat (3000) @(posedge clk);
        request_step(-2_000_000_000);
        repeat (3000) @(posedge clk);
        request_step(64);
        repeat (3000) @(posedge clk);
      end
      "step_deep": begin
        // full lists of the shortest entries; the landing of every step falls on a chosen entry of each port,
        // 5 ns into the last entry on port 0, on the first entry's start on port 1, the last ns of the cycle
        // on port 2, the start of the last entry on port 3, the last ns of the first entry on port 4
        automatic longint unsigned cycle = 256 * `ALK_GCE_MIN_NS;
        automatic longint unsigned origin = sched_now - 1_000_000_000;
        automatic longint unsigned position[NP];
        position[0] = 255 * `ALK_GCE_MIN_NS + 5;
        position[1] = 0;
        position[2] = cycle - 1;
        position[3] = 255 * `ALK_GCE_MIN_NS;
        position[4] = `ALK_GCE_MIN_NS - 1;
        for (int p = 5; p < NP; p++) position[p] = (p * 2311) % cycle;
        min_lead_allowed = 1500;
        for (int p = 0; p < NP; p++) begin
          write_list(p, 256, `ALK_GCE_MIN_NS, `ALK_GCE_MIN_NS);
          set_admin(p, origin + (position[0] + cycle - position[p]) % cycle, cycle, 0, 256, 1);
        end
        commit(all);
        wait_change();
        for (int p = 0; p < NP; p++) begin
          model[p] = new();
          void'(model[p].add_idle(0, adm_ctrl[p][7:0]));
          list_seg[p] = model[p].add_list(adm_base[p], adm_cycle[p], adm_len[p], 0);
          for (int i = 0; i < adm_len[p]; i++)
            model[p].set_entry(list_seg[p], i, adm_iv[p][i], adm_st[p][i], adm_op[p][i]);
        end
        measure_lead = 1;
        request_step_to(1_200_000, origin, cycle, position[0]);
        repeat (3000) @(posedge clk);
        request_step_to(-1_100_000, origin, cycle, position[0]);
        repeat (3000) @(posedge clk);
        request_step_to(-40_000, origin, cycle, position[0]);
        repeat (3000) @(posedge clk);
        request_step_to(70_000, origin, cycle, position[0]);
        repeat (3000) @(posedge clk);
        $display("smallest lead of the first event after a step: %0d ns", min_now_lead);
        $display("at the step every port had sent its change points up to at least %0d ns past the landing",
                 min_sent_at_step);
        if (min_now_lead < min_lead_allowed) begin
          $error("first event after a step sent only %0d ns ahead", min_now_lead);
          errors++;
        end
        for (int p = 0; p < NP; p++) begin
          if (now_events[p] < 5) begin
            $error("port %0d: %0d NOW events, expected one per step", p, now_events[p]);
            errors++;
          end
        end
      end
      "reset": begin
        min_lead_allowed = -50;
        measure_lead = 1;
        commit_all_lists(20, 128, 800, 1);
        wait_change();
        ready_percent = 60;
        for (int r = 0; r < 24; r++) begin
          automatic int p = $urandom_range(NP - 1);
          port_rst[p] <= 1;
          repeat ($urandom_range(3000, 1)) @(posedge clk);
          port_rst[p] <= 0;
          expect_now[p] <= 1;
          repeat ($urandom_range(2000, 10)) @(posedge clk);
        end
        ready_percent = 100;
        repeat (3000) @(posedge clk);
      end
      "table": begin
        min_lead_allowed = 200;
        // refusals: short interval, bad operation, index bits, other tables ignored; then gates disabled
        write_entry(3, 0, 8'h0F, 2'd0, 127, `ALK_TBL_ST_REFUSED);
        write_entry(3, 0, 8'h0F, 2'd3, 1000, `ALK_TBL_ST_REFUSED);
        table_cmd(`ALK_TBL_OP_WRITE, 16'h1300, entry_data(8'h0F, 2'd0, 1000));
        if (tbl_got_status != `ALK_TBL_ST_REFUSED) begin
          $error("write with index bit 12 set was not refused");
          errors++;
        end
        table_cmd(`ALK_TBL_OP_WRITE, 16'h8300, entry_data(8'h0F, 2'd0, 1000));
        if (tbl_got_status != `ALK_TBL_ST_REFUSED) begin
          $error("write to the operational bank was not refused");
          errors++;
        end
        table_cmd(`ALK_TBL_OP_INSERT, 16'h0300, entry_data(8'h0F, 2'd0, 1000));
        if (tbl_got_status != `ALK_TBL_ST_REFUSED) begin
          $error("insert was not refused");
          errors++;
        end
        write_entry(3, 255, 8'hA5, 2'd2, 128, `ALK_TBL_ST_OK);
        check_read(3, 255, 0, 8'hA5, 2'd2, 128);
        commit_all_lists(3, 128, 2000, 1);
        measure_lead = 1;
        wait_change();
        // a list longer than 256 entries is a change error and changes nothing
        adm_len[2] = 257;
        change_errors = 0;
        @(posedge clk);
        commit_time <= sched_now + `ALK_COMMIT_LEAD_NS;
        commit_valid[2] <= 1;
        @(posedge clk);
        commit_valid[2] <= 0;
        repeat (10) @(posedge clk);
        if (change_errors != 1 || sch_pending[2]) begin
          $error("a list of 257 entries gave %0d change errors, pending %0d", change_errors, sch_pending[2]);
          errors++;
        end
        adm_len[2] = 3;
        // GateEnabled false: all gates open from the change on
        for (int p = 0; p < NP; p++) set_admin(p, sched_now + 50_000, 1000, 0, 3, 0);
        commit(all);
        wait_change();
        for (int p = 0; p < NP; p++) begin
          if (sch_oper_valid[p]) begin
            $error("port %0d: still operational with gates disabled", p);
            errors++;
          end
        end
        repeat (5_000) @(posedge clk);
      end
      "past_running": begin
        // a running list with extension, then a new list whose base is in the past
        for (int p = 0; p < NP; p++) begin
          automatic longint unsigned sum;
          write_list(p, 7, 128, 900);
          sum = list_sum(p, 7);
          set_admin(p, sched_now - 2_000_000 - 17 * p, sum + 13 * p, (sum + 13 * p) / 2, 7, 1);
        end
        commit(all);
        wait_change();
        min_lead_allowed = 200;
        measure_lead = 1;
        for (int p = 0; p < NP; p++) begin
          write_list(p, 5, 128, 1200);
          set_admin(p, sched_now - 1_000_000_000 + 101 * p, list_sum(p, 5) + 31 * p, 0, 5, 1);
        end
        commit(all);
        wait_change();
        for (int p = 0; p < NP; p++) check_oper(p);
        repeat (10_000) @(posedge clk);
      end
      "calc_queue": begin
        // the commit finds the calculator queue at its worst, 20.5 us, while every list runs
        commit_all_lists(8, 128, 600, 1);
        wait_change();
        min_lead_allowed = 200;
        measure_lead = 1;
        for (int p = 0; p < NP; p++) begin
          write_list(p, 8, 128, 600);
          set_admin(p, sched_now - 3_000_000 + p, list_sum(p, 8), 0, 8, 1);
        end
        calc_hold = 10_933 - NP * 40;
        commit(all);
        wait_change();
        repeat (5_000) @(posedge clk);
      end
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase

    check_progress();
    if (test != "table" && change_errors != 0) begin
      $error("%0d change errors", change_errors);
      errors++;
    end
    if (measure_lead) begin
      $display("smallest lead of a change point: %0d ns", min_lead);
      if (min_lead < min_lead_allowed) begin
        $error("change point sent only %0d ns ahead", min_lead);
        errors++;
      end
    end
    for (int p = 0; p < NP; p++) $display("port %0d: %0d events, %0d NOW", p, events[p], now_events[p]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
