// Options of one port's transmission selection, written to its TSEL words. The guard band always
// applies, guard_skip lets a preemptable frame start over a close that holds the MAC.
class alk_tsel_options;
  bit guard_skip = 0;
  int hold_advance = 0;
  int release_advance = 0;
  int cbs_class[2] = '{-1, -1};
  real idle_slope[2] = '{0.0, 0.0};
  int hi_credit[2] = '{0, 0};
  int lo_credit[2] = '{0, 0};
endclass

class alk_sched_tests;
  alk_env env;
  alk_sched_model model;
  alk_resv_checker resv_check;
  alk_gate_checker gate_check;
  int num_ports;
  int errors;

  localparam int TableResv = 6;
  localparam int TableGcl = 7;
  localparam int OpWrite = 1;
  localparam int CodeRefused = 3;
  localparam longint CommitLead = 32768;
  localparam longint StepLead = 32768;
  localparam int GopSet = 0;
  localparam int GopHold = 1;
  localparam int GopRelease = 2;

  // scheduled frames: the gate-open time each must start at, and where
  bit [15:0] sched_port[int unsigned];
  real sched_open[int unsigned];
  real sched_latest[int unsigned];
  real worst_start;
  int sched_late;

  // traffic feeders, one per input
  bit feeding[16];
  bit be_on[16];
  int be_dest[16][$];
  int be_pcp_low = 0;
  int be_pcp_high = 6;
  int be_len_low = 64;
  int be_len_high = 1518;
  alk_frame inject[16][$];
  realtime inject_due[16][$];
  int be_sent;
  bit track_be;
  bit be_fit;

  int step_epoch;
  real step_marks[$];
  bit class7_stop;

  function new(alk_env env);
    this.env = env;
    num_ports = env.num_ports;
    model = new(num_ports);
    resv_check = new(env, model);
    gate_check = new(env, model);
  endfunction

  function void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  static function bit known(string name);
    case (name)
      "sched_time", "sched_tables", "resv_lend", "resv_early", "resv_before", "resv_burst", "resv_step",
          "resv_min", "sched_change", "sched_change_bases", "sched_change_cut", "uc1_guard", "uc1_preempt",
          "uc1_pfc_guard", "uc1_pfc_preempt",
          "gate_guard", "gate_flush", "gate_mac_reset", "gate_preempt_toggle", "cbs":
      return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name, int frames);
    case (name)
      "sched_time": sched_time();
      "sched_tables": sched_tables();
      "resv_lend": resv_lend(frames > 0 ? frames : 40);
      "resv_early": resv_early(frames > 0 ? frames : 60);
      "resv_before": resv_before(frames > 0 ? frames : 60);
      "resv_burst": resv_burst(frames > 0 ? frames : 20);
      "resv_step": resv_step();
      "resv_min": resv_min(frames > 0 ? frames : 150);
      "sched_change": sched_change(0);
      "sched_change_bases": sched_change(1);
      "sched_change_cut": sched_change(2);
      "uc1_guard": use_case_1(0, frames > 0 ? frames : 2000);
      "uc1_preempt": use_case_1(1, frames > 0 ? frames : 2000);
      "uc1_pfc_guard": use_case_1(0, frames > 0 ? frames : 400, 1);
      "uc1_pfc_preempt": use_case_1(1, frames > 0 ? frames : 400, 1);
      "gate_guard": gate_guard();
      "gate_flush": gate_flush();
      "gate_mac_reset": gate_mac_reset();
      "gate_preempt_toggle": gate_preempt_toggle(frames > 0 ? frames : 8);
      "cbs": cbs(frames > 0 ? frames : 100);
      default: fail($sformatf("unknown schedule test %s", name));
    endcase
    env.slot_obs = null;
    resv_check.report();
    env.errors += errors;
  endtask

  function int other_port(int p);
    int q = $urandom_range(num_ports - 2, 0);
    return (q >= p) ? q + 1 : q;
  endfunction

  function alk_ts_record find_record(int port, int dir, bit [15:0] seqid);
    foreach (env.ts_records[i]) begin
      alk_ts_record r = env.ts_records[i];
      if (!r.used && r.port == port && r.dir == dir && r.seqid == seqid) begin
        r.used = 1;
        return r;
      end
    end
    return null;
  endfunction

  // register access

  function bit [15:0] block_reg(int s, bit [15:0] offset);
    return ALK_REG_SCH_BASE + ALK_REG_SCH_STRIDE * s + offset;
  endfunction

  task write64(bit [15:0] addr, longint value);
    env.axil.write_ok(addr, value[31:0]);
    env.axil.write_ok(addr + 4, value[63:32]);
  endtask

  task read64(bit [15:0] addr, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    env.axil.read_ok(addr, low);
    env.axil.read_ok(addr + 4, high);
    value = {high, low};
  endtask

  function real ptp_now();
    return env.ptp.at($realtime);
  endfunction

  // Schedule time read through SCHED_TIME against the ideal clock over the span of the read.
  task check_sched_time(string when);
    longint value;
    real span_start;
    real span_end;
    span_start = ptp_now();
    read64(ALK_REG_SCHED_TIME_LO, value);
    span_end = ptp_now();
    if (value < longint'($floor(span_start)) - 1 || value > longint'($ceil(span_end)) + 1) begin
      fail($sformatf("%s: SCHED_TIME %0d outside the ideal %.1f to %.1f", when, value, span_start, span_end));
    end
  endtask

  // an interrupt status bit must be set; it is then cleared
  task expect_irq(int bit_index, string what);
    bit [31:0] status;
    env.axil.read_ok(ALK_REG_IRQ_STATUS, status);
    if (!status[bit_index]) fail($sformatf("IRQ_STATUS bit %0d (%s) not set: %08h", bit_index, what, status));
    env.axil.write_ok(ALK_REG_IRQ_STATUS, 32'd1 << bit_index);
    env.axil.read_ok(ALK_REG_IRQ_STATUS, status);
    if (status[bit_index]) fail($sformatf("IRQ_STATUS bit %0d (%s) did not clear", bit_index, what));
  endtask

  // tables

  task write_window(int index, alk_list_entry e, output int code);
    bit [127:0] data = 0;
    int result_index;
    data[31:0] = e.interval[31:0];
    data[39:32] = e.classes;
    for (int o = 0; o < 16; o++) if (e.pair[o] >= 0) data[40+5*o+:5] = {1'b1, 4'(e.pair[o])};
    env.table_command(TableResv, OpWrite, index, data, code, result_index);
  endtask

  task write_gate_entry(int port, int index, alk_list_entry e, output int code);
    bit [127:0] data = 0;
    int result_index;
    data[7:0] = e.states;
    data[9:8] = e.op[1:0];
    data[63:32] = e.interval[31:0];
    env.table_command(TableGcl, OpWrite, port * 256 + index, data, code, result_index);
  endtask

  // the whole admin list and admin parameters of schedule s
  task program_schedule(int s, alk_list_config c);
    int code;
    foreach (c.entries[i]) begin
      if (s == 0) write_window(i, c.entries[i], code);
      else write_gate_entry(s - 2, i, c.entries[i], code);
      if (code != 0) fail($sformatf("schedule %0d entry %0d refused (code %0d)", s, i, code));
    end
    write64(block_reg(s, ALK_REG_SCH_ADMIN_BASE_LO), c.base);
    env.axil.write_ok(block_reg(s, ALK_REG_SCH_ADMIN_CYCLE), c.cycle[31:0]);
    env.axil.write_ok(block_reg(s, ALK_REG_SCH_ADMIN_CYCLE_EXT), c.ext[31:0]);
    env.axil.write_ok(block_reg(s, ALK_REG_SCH_ADMIN_LEN), c.entries.size());
    env.axil.write_ok(block_reg(s, ALK_REG_SCH_ADMIN_CTRL), {23'd0, c.enable, c.admin_states});
  endtask

  // Programs and commits the schedules together. The commit time is read back and must be the
  // schedule time of the write plus the commit lead.
  task commit(alk_list_config cfgs[int], output bit refused, output longint current_time,
              input bit program_lists = 1, input real write_at = -1.0);
    bit [31:0] mask = 0;
    bit [31:0] status;
    real span_start;
    real span_end;
    longint change_times[int];
    if (program_lists) foreach (cfgs[s]) program_schedule(s, cfgs[s]);
    foreach (cfgs[s]) mask |= (s < 2) ? (32'd1 << s) : (32'd1 << (16 + s - 2));
    env.axil.write_ok(ALK_REG_COMMIT_MASK, mask);
    if (write_at > 0) env.wait_ptp(write_at);
    span_start = ptp_now();
    env.axil.write_ok(ALK_REG_COMMIT_CTRL, 1);
    span_end = ptp_now();
    env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
    refused = status[1];
    current_time = 0;
    if (refused) return;
    read64(ALK_REG_COMMIT_TIME_LO, current_time);
    if (current_time - CommitLead < longint'($floor(span_start)) - 1 ||
        current_time - CommitLead > longint'($ceil(span_end)) + 1)
      fail($sformatf("commit time %0d, the write was between %.1f and %.1f plus the lead", current_time,
                     span_start, span_end));
    model.commit(cfgs, current_time, change_times);
    foreach (change_times[s])
      $display("schedule %0d committed at %0d, changes at %0d", s, current_time, change_times[s]);
  endtask

  // Waits until every committed change has passed, then reads back the operational parameters.
  task wait_change(alk_list_config cfgs[int]);
    longint last_change = 0;
    bit [31:0] status;
    real deadline;
    foreach (cfgs[s]) begin
      alk_list_timeline tl = (s == 0) ? model.resv : model.gcl[s-2];
      longint ct = tl.configs[tl.configs.size()-1].change_time;
      if (ct > last_change) last_change = ct;
    end
    deadline = real'(last_change) + 60000.0;
    do begin
      real read_at = ptp_now();
      env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
      if (!status[0] && read_at < real'(last_change) - 2000.0)
        fail($sformatf("COMMIT_STATUS.PENDING clear at %.1f, before the change at %0d", read_at,
                       last_change));
      if (status[0]) env.core_cycles(200);
    end while (status[0] && ptp_now() < deadline);
    if (status[0]) fail("commit still pending long after its change time");
    if (status[2]) fail("CHANGE_ERROR set after a valid commit");
    foreach (cfgs[s]) check_oper(s);
  endtask

  task check_oper(int s);
    alk_list_timeline tl = (s == 0) ? model.resv : model.gcl[s-2];
    alk_list_config c = tl.configs[tl.configs.size()-1];
    longint value;
    bit [31:0] word;
    read64(block_reg(s, ALK_REG_SCH_CHANGE_TIME_LO), value);
    if (value != c.change_time)
      fail($sformatf("schedule %0d CHANGE_TIME %0d, model %0d", s, value, c.change_time));
    read64(block_reg(s, ALK_REG_SCH_OPER_BASE_LO), value);
    if (value != c.base) fail($sformatf("schedule %0d OPER_BASE %0d, admin %0d", s, value, c.base));
    env.axil.read_ok(block_reg(s, ALK_REG_SCH_OPER_CYCLE), word);
    if (word != c.cycle) fail($sformatf("schedule %0d OPER_CYCLE %0d, admin %0d", s, word, c.cycle));
    env.axil.read_ok(block_reg(s, ALK_REG_SCH_OPER_CYCLE_EXT), word);
    if (word != c.ext) fail($sformatf("schedule %0d OPER_CYCLE_EXT %0d, admin %0d", s, word, c.ext));
    env.axil.read_ok(block_reg(s, ALK_REG_SCH_OPER_LEN), word);
    if (word != c.entries.size())
      fail($sformatf("schedule %0d OPER_LEN %0d, admin %0d", s, word, c.entries.size()));
    env.axil.read_ok(block_reg(s, ALK_REG_SCH_STATUS), word);
    if (word[1:0] != 2'b10) fail($sformatf("schedule %0d SCHED_STATUS %0h, expected operational", s, word));
  endtask

  // A timed step of offset ns. The step time is read back and the ideal clock steps there too.
  task step(longint offset, output longint step_at);
    bit [31:0] status;
    real span_start;
    real span_end;
    write64(ALK_REG_STEP_OFFSET_LO, offset);
    span_start = ptp_now();
    env.axil.write_ok(ALK_REG_STEP_CTRL, 1);
    span_end = ptp_now();
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    if (status[8] || !status[0])
      fail($sformatf("step of %0d ns not taken, STEP_STATUS %08h", offset, status));
    read64(ALK_REG_STEP_TIME_LO, step_at);
    if (step_at - StepLead < longint'($floor(span_start)) - 1 ||
        step_at - StepLead > longint'($ceil(span_end)) + 1)
      fail($sformatf("step time %0d, the write was between %.1f and %.1f plus the lead", step_at, span_start,
                     span_end));
    void'(env.ptp.step($realtime, real'(step_at), real'(offset)));
    step_marks.push_back(real'(step_at));
    step_marks.push_back(real'(step_at + offset));
    step_epoch = (step_epoch + 1) % 16;
    $display("step of %0d ns at schedule time %0d, epoch %0d", offset, step_at, step_epoch);
  endtask

  task wait_step_done();
    bit [31:0] status;
    int tries = 0;
    do begin
      env.axil.read_ok(ALK_REG_STEP_STATUS, status);
      if (status[0]) env.core_cycles(100);
      tries++;
    end while (status[0] && tries < 400);
    if (status[0]) fail("step still pending long after its time");
    if (status[7:4] != step_epoch)
      fail($sformatf("STEP_STATUS epoch %0d, expected %0d", status[7:4], step_epoch));
  endtask

  // transmission selection options of one port: TSEL_CTRL, TSEL_ADVANCE and per shaper CBS_CTRL,
  // CBS_IDLE and CBS_SEND in kbit/s, CBS_HI and CBS_LO in bits
  task write_tsel(int port, alk_tsel_options opt);
    bit [31:0] words[12];
    foreach (words[i]) words[i] = 0;
    words[0][0] = opt.guard_skip;
    words[1] = {opt.release_advance[15:0], opt.hold_advance[15:0]};
    for (int k = 0; k < 2; k++) begin
      int idle_kbps;
      if (opt.cbs_class[k] < 0) continue;
      idle_kbps = int'(opt.idle_slope[k] * 1.0e6);
      words[2+5*k] = {25'd0, 3'(opt.cbs_class[k]), 3'd0, 1'b1};
      words[3+5*k] = idle_kbps;
      words[4+5*k] = 10000000 - idle_kbps;
      words[5+5*k] = opt.hi_credit[k];
      words[6+5*k] = opt.lo_credit[k];
    end
    foreach (words[i]) env.axil.write_ok(ALK_REG_TSEL_BASE + ALK_REG_TSEL_STRIDE * port + 4 * i, words[i]);
    gate_check.guard_skip[port] = opt.guard_skip;
    gate_check.hold_advance[port] = opt.hold_advance;
    gate_check.release_advance[port] = opt.release_advance;
  endtask

  // preemption at one port, classes in mask preemptable; the MAC merge sublayer stays able to preempt
  task set_preemption(int port, bit enable, bit [7:0] mask);
    env.axil.write_ok(env.port_reg(port, ALK_REG_PORT_MAC_CFG), {22'd0, 1'b1, mask, enable});
    if (enable) env.tx[port].preempt_enable = 1;
    gate_check.preempt_on[port] = enable;
  endtask

  // traffic

  function alk_frame frame_to(int src, int dst, int len, int pcp);
    return env.make(src, env.station(dst, 0), env.station(src, 0), len, 1, 1, pcp);
  endfunction

  // a frame sent so that its last beat leaves the MAC near schedule time t
  task send_ending_at(int port, alk_frame f, real t);
    env.wait_ptp(t - ((f.len() + 7) / 8 + 1) * env.mac_period[port]);
    env.rx[port].send(f);
  endtask

  // Keeps every fed input busy: a due injected frame goes to the head of the queue, and best-effort
  // frames fill the rest. With be_fit set a best-effort frame is queued only while the line is free,
  // because a frame queued behind the one on the line would start only when that one ends, later than
  // be_room assumes. The MAC also starts no frame that would still be on the line at the next due
  // time, which covers a frame of a paused class that the partner releases late.
  task feeder(int p);
    while (feeding[p]) begin
      if (inject[p].size() > 0 && inject_due[p][0] <= $realtime) begin
        alk_frame f = inject[p].pop_front();
        void'(inject_due[p].pop_front());
        f.src = p;
        env.rx[p].pending.push_front(f);
      end else if (be_on[p] && env.rx[p].pending.size() == 0 && !(be_fit && env.rx[p].on_line) &&
                   be_dest[p].size() > 0 && be_room(p) >= be_len_low) begin
        int dst = be_dest[p][$urandom_range(be_dest[p].size() - 1, 0)];
        int high = be_room(p);
        alk_frame f = frame_to(p, dst, $urandom_range(high, be_len_low),
                               $urandom_range(be_pcp_high, be_pcp_low));
        if (track_be) resv_check.track(f, dst, f.pcp);
        else if (!env.model.lossless_mask[env.model.frame_class(f)]) env.model.whole_drop_allowed[f.id] = 1;
        env.rx[p].send(f);
        be_sent++;
      end
      env.rx[p].fit_by = (be_fit && inject_due[p].size() > 0) ? inject_due[p][0] : 0;
      @(posedge env.mac[p].clk);
    end
  endtask

  // Largest best-effort frame the input may start now. With be_fit set it must leave the line by the
  // next injected frame's due time, so that frame goes out at once. Five MAC cycles cover the preamble,
  // the gap and the pick.
  function int be_room(int p);
    int room;
    if (!be_fit || inject_due[p].size() == 0) return be_len_high;
    room = 8 * (int'($floor((inject_due[p][0] - $realtime) / env.mac_period[p])) - 5);
    return room < be_len_high ? room : be_len_high;
  endfunction

  task start_feeders();
    for (int p = 0; p < num_ports; p++) begin
      automatic int q = p;
      feeding[q] = 1;
      fork
        feeder(q);
      join_none
    end
  endtask

  task stop_feeders();
    foreach (be_on[p]) be_on[p] = 0;
    for (int p = 0; p < num_ports; p++) while (inject[p].size() > 0) env.core_cycles(64);
    foreach (feeding[p]) feeding[p] = 0;
  endtask

  function void all_be(int avoid_in = -1, int avoid_out = -1);
    for (int p = 0; p < num_ports; p++) begin
      be_dest[p].delete();
      for (int q = 0; q < num_ports; q++)
        if (q != p && !(p == avoid_in && q == avoid_out)) be_dest[p].push_back(q);
      be_on[p] = 1;
    end
  endfunction

  // a scheduled frame that must start at its port's gate opening
  function void expect_start(alk_frame f, int port, real open_at);
    sched_port[f.id] = port;
    sched_open[f.id] = open_at;
  endfunction

  // Every injected frame must start at its input within the five MAC cycles that be_room leaves for
  // it, or a late start at the output would measure the feeder and not the switch.
  function void check_offers(int streams, real lead);
    int late = 0;
    for (int s = 0; s < streams; s++)
      foreach (env.rx[2*s].record[i]) begin
        alk_frame f = env.rx[2*s].record[i];
        real due;
        if (!sched_open.exists(f.id)) continue;
        due = sched_open[f.id] - lead;
        if (f.start_ptp > due + 5.0 * env.mac_period[2*s]) begin
          late++;
          if (late <= 20)
            $error("scheduled frame %0d starts at input %0d at %.1f, %.1f ns after it was due", f.id, 2 * s,
                   f.start_ptp, f.start_ptp - due);
        end
      end
    $display("use case 1: %0d scheduled frames offered late at their input", late);
    if (late != 0) fail("scheduled frames offered late");
  endfunction

  // Every scheduled frame against its gate-open time, at the first accepted beat.
  function void check_starts(output int lost);
    int seen[int unsigned];
    worst_start = 0.0;
    sched_late = 0;
    foreach (env.tx[p]) foreach (env.tx[p].frames[i]) begin
      alk_capture c = env.tx[p].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      real error;
      if (!sched_open.exists(id) || sched_port[id] != p) continue;
      seen[id] = 1;
      error = c.first_ptp - sched_open[id];
      if ((error < 0 ? -error : error) > (worst_start < 0 ? -worst_start : worst_start)) worst_start = error;
      if (sched_latest.exists(id) ? (c.first_ptp > sched_latest[id] || error < -6.4) :
                                    (error > 6.4 || error < -6.4)) begin
        sched_late++;
        if (sched_late <= 20) begin
          $error("scheduled frame %0d on port %0d starts at %.2f, %.2f ns from its gate opening at %.1f", id,
                 p, c.first_ptp, error, sched_open[id]);
          if (i > 0) line_before(env.tx[p].frames[i-1]);
        end
      end
    end
    lost = 0;
    foreach (sched_open[id]) if (!seen.exists(id)) lost++;
  endfunction

  // the frame that left the port just before a late one
  function void line_before(alk_capture c);
    $display("  after frame %0d of class %0d, %0d B on channel %0d, from %.2f to %.2f", alk_frame::tag_of(c.data),
             pcp_of(c.data), c.data.size(), c.channel, c.first_ptp, c.last_ptp);
  endfunction

  static function int pcp_of(const ref byte unsigned data[]);
    if (data.size() < 16 || {data[12], data[13]} != 16'h8100) return 0;
    return data[14][7:5];
  endfunction

  // Best-effort line use of each port from the transmit monitor: every frame that is not a scheduled
  // one counts its bytes plus 8 of preamble and 12 of gap, taken as one run of 0.8 ns a byte from its
  // first beat and clipped to the interval. Fragment overheads are not counted.
  function void be_utilization(real from_ptp, real to_ptp, output real mean);
    real sum = 0.0;
    string line = "";
    for (int p = 0; p < num_ports; p++) begin
      real bytes = 0.0;
      real share;
      foreach (env.tx[p].frames[i]) begin
        alk_capture c = env.tx[p].frames[i];
        int unsigned id = alk_frame::tag_of(c.data);
        real start = c.first_ptp;
        real stop = c.first_ptp + 0.8 * (c.data.size() + 20);
        if (sched_open.exists(id)) continue;
        if (start < from_ptp) start = from_ptp;
        if (stop > to_ptp) stop = to_ptp;
        if (stop > start) bytes += (stop - start) / 0.8;
      end
      share = 100.0 * bytes * 0.8 / (to_ptp - from_ptp);
      sum += share;
      line = {line, $sformatf(" %0d:%.2f", p, share)};
    end
    mean = sum / num_ports;
    $display("best-effort utilization over %.1f us, per port (%%):%s", (to_ptp - from_ptp) / 1000.0, line);
    $display("best-effort utilization: mean %.2f%%", mean);
  endfunction

  // schedules

  // a reservation cycle, its windows added by add_window
  function alk_list_config resv_config(longint base, longint cycle, longint ext = 0);
    alk_list_config c = new();
    c.base = base;
    c.cycle = cycle;
    c.ext = ext;
    return c;
  endfunction

  // a window of the given duration that reserves output_port for input_port, or nothing
  function alk_list_entry add_window(alk_list_config c, longint duration, bit [7:0] classes = 0,
                                     int input_port = -1, int output_port = -1);
    alk_list_entry e = c.add(duration);
    e.classes = classes;
    if (input_port >= 0) e.pair[output_port] = input_port;
    return e;
  endfunction

  // a base time on a whole microsecond at least lead ns ahead
  function longint future_base(longint lead);
    longint t = longint'(ptp_now()) + lead;
    return ((t + 999) / 1000) * 1000;
  endfunction

  task start_slot_checks();
    resv_check.check_from = $realtime;
    env.slot_obs = resv_check;
  endtask

  task finish_gate_checks(real from_ptp);
    int counted = gate_check.errors;
    gate_check.collect();
    for (int p = 0; p < num_ports; p++) begin
      gate_check.check_port(p, from_ptp, ptp_now());
      gate_check.check_hold(p, from_ptp, ptp_now());
    end
    gate_check.report();
    errors += gate_check.errors - counted;
  endtask

  task finish_slot_checks();
    env.slot_obs = null;
    errors += resv_check.errors;
  endtask

  // tests

  // Schedule time against the ideal clock at the nominal rate and at plus and minus 200 ppm, then
  // timed steps forward and backward of 1 ns to over a second, a second step while one is pending,
  // and the epoch after each.
  task sched_time();
    longint offsets[6] = '{1, -1, 1000, -777, 1000000123, -999999999};
    real rates[3] = '{0.0, 200.0, -200.0};
    env.teach(1);
    foreach (rates[r]) begin
      if (rates[r] != 0.0) env.set_rate(rates[r]);
      env.core_cycles(2000);
      for (int i = 0; i < 4; i++) begin
        check_sched_time($sformatf("rate %.0f ppm", rates[r]));
        env.core_cycles($urandom_range(3000, 100));
      end
    end
    env.set_rate(0.0);
    foreach (offsets[i]) begin
      longint at;
      bit [31:0] status;
      step(offsets[i], at);
      write64(ALK_REG_STEP_OFFSET_LO, 5);
      env.axil.write_ok(ALK_REG_STEP_CTRL, 1);
      env.axil.read_ok(ALK_REG_STEP_STATUS, status);
      if (!status[8]) fail("a step requested while one is pending was not refused");
      expect_irq(ALK_IRQ_STEP_REFUSED, "STEP_REFUSED");
      check_sched_time("before a step");
      env.wait_ptp(real'(at) - 200.0);
      check_sched_time("just before a step");
      wait_step_done();
      expect_irq(ALK_IRQ_STEP_APPLIED, "STEP_APPLIED");
      check_sched_time($sformatf("after a step of %0d ns", offsets[i]));
      env.core_cycles(400);
    end
    step_traffic(3);
  endtask

  // PTP frames from every port while the clock steps forward and backward at plus and minus 200 ppm.
  // Every time stamp is checked against the ideal clock, on either side of a step that falls within
  // 2 ns of the frame's first beat.
  task step_traffic(int rounds);
    real rates[3] = '{200.0, -200.0, 0.0};
    longint offsets[3] = '{4321, -2500, 123456789};
    alk_frame ptp_frames[$];
    real worst = 0.0;
    int checked = 0;
    fork
      env.poll_timestamps();
    join_none
    foreach (rates[r]) begin
      longint at;
      env.set_rate(rates[r]);
      env.core_cycles(16000);
      step(offsets[r], at);
      for (int i = 0; i < rounds * 8; i++) begin
        for (int p = 0; p < num_ports; p++) begin
          alk_frame f = new();
          f.src = p;
          f.da = env.station(other_port(p), 0);
          f.sa = env.station(p, 0);
          f.ntags = 1;
          f.vid = 1;
          f.ptp = 1;
          f.msgtype = $urandom_range(3, 0);
          f.seqid = f.id[15:0];
          f.build($urandom_range(300, 96));
          ptp_frames.push_back(f);
          env.rx[p].send(f);
        end
        env.core_cycles(2000);
      end
      wait_step_done();
      env.drain(3000.0);
    end
    env.ts_polling = 0;
    env.core_cycles(400);
    env.pop_timestamps();
    foreach (ptp_frames[i]) begin
      alk_frame f = ptp_frames[i];
      alk_ts_record r = find_record(f.src, 0, f.seqid);
      real readings[$];
      real best = 1.0e18;
      if (r == null) begin
        fail($sformatf("no receive time stamp for %s", f.describe()));
        continue;
      end
      env.ptp.near(f.start_time - env.mac_period[f.src], 2.0, readings);
      foreach (readings[k]) begin
        real e = r.time_ns - readings[k];
        if (e < 0) e = -e;
        if (e < best) best = e;
      end
      if (best > worst) worst = best;
      checked++;
    end
    foreach (env.tx[q]) foreach (env.tx[q].frames[i]) begin
      alk_capture c = env.tx[q].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      alk_frame f = null;
      alk_ts_record r;
      real readings[$];
      real best = 1.0e18;
      foreach (ptp_frames[k]) if (ptp_frames[k].id == id) f = ptp_frames[k];
      if (f == null) continue;
      r = find_record(q, 1, f.seqid);
      if (r == null) begin
        fail($sformatf("no transmit time stamp on port %0d for %s", q, f.describe()));
        continue;
      end
      env.ptp.near(c.first_time - env.mac_period[q], 2.0, readings);
      foreach (readings[k]) begin
        real e = r.time_ns - readings[k];
        if (e < 0) e = -e;
        if (e < best) best = e;
      end
      if (best > worst) worst = best;
      checked++;
    end
    $display("time stamps across steps: %0d checked, worst %.3f ns, limit 1.875 ns", checked, worst);
    if (worst > 1.875 || checked == 0) fail($sformatf("time stamp error %.3f ns across steps", worst));
  endtask

  // Refused table writes and commits, a change error, and the operational registers after a change.
  task sched_tables();
    alk_list_config cfgs[int];
    alk_list_config bad[int];
    alk_list_entry e;
    int code;
    bit refused;
    longint now;
    bit [31:0] status;
    env.teach(1);

    // a window whose inputs repeat, a window below 32 ns, an interval below 128 ns
    e = new();
    e.interval = 100;
    e.pair[0] = 2;
    e.pair[1] = 2;
    write_window(0, e, code);
    if (code != CodeRefused) fail($sformatf("window with a repeated input answered %0d", code));
    e.pair[1] = 3;
    e.interval = 31;
    write_window(0, e, code);
    if (code != CodeRefused) fail($sformatf("window of 31 ns answered %0d", code));
    e.interval = 32;
    write_window(0, e, code);
    if (code != 0) fail($sformatf("window of 32 ns answered %0d", code));
    e.interval = 127;
    write_gate_entry(1, 0, e, code);
    if (code != CodeRefused) fail($sformatf("gate interval of 127 ns answered %0d", code));

    // a commit, a second one while it is pending, and a table write to the pending schedule
    cfgs[0] = resv_config(future_base(80000), 2000);
    void'(add_window(cfgs[0], 500, 8'h80, 0, 1));
    void'(add_window(cfgs[0], 1500));
    cfgs[3] = new();
    cfgs[3].base = cfgs[0].base;
    cfgs[3].cycle = 4000;
    cfgs[3].ext = 300;
    cfgs[3].admin_states = 8'h0F;
    void'(cfgs[3].add(1000, 8'h80));
    void'(cfgs[3].add(3000, 8'h7F));
    commit(cfgs, refused, now);
    if (refused) fail("first commit refused");
    env.axil.read_ok(block_reg(0, ALK_REG_SCH_STATUS), status);
    if (!status[0]) fail("reservation table not pending after its commit");
    bad[2] = cfgs[3];
    begin
      longint ignored;
      commit(bad, refused, ignored, 0);
    end
    if (!refused) fail("a commit while another is pending was not refused");
    expect_irq(ALK_IRQ_COMMIT_REFUSED, "COMMIT_REFUSED");
    write_window(1, e, code);
    if (code != CodeRefused) fail($sformatf("reservation write while pending answered %0d", code));
    wait_change(cfgs);
    expect_irq(ALK_IRQ_COMMIT_DONE, "COMMIT_DONE");

    // cycle time 0 is a change error
    bad.delete();
    bad[2] = new();
    bad[2].base = 0;
    bad[2].cycle = 0;
    void'(bad[2].add(1000, 8'hFF));
    program_schedule(2, bad[2]);
    env.axil.write_ok(ALK_REG_COMMIT_MASK, 32'h0001_0000);
    env.axil.write_ok(ALK_REG_COMMIT_CTRL, 1);
    env.core_cycles(30000);
    env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
    if (!status[2]) fail($sformatf("no CHANGE_ERROR after a commit with cycle time 0, status %08h", status));
    expect_irq(ALK_IRQ_CHANGE_ERROR, "CHANGE_ERROR");
    env.axil.write_ok(ALK_REG_COMMIT_STATUS, 32'h4);
    env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
    if (status[2]) fail("CHANGE_ERROR did not clear");
    check_sched_time("after the commits");
  endtask

  // The reservation pattern of the reservation tests: output 1 is reserved for input 0 and class 5
  // in a window of the given slots in every 3 us cycle.
  function alk_list_config resv_pattern(longint base, int window_ns);
    alk_list_config c = resv_config(base, 3000);
    void'(add_window(c, 1000));
    void'(add_window(c, window_ns, 8'h20, 0, 1));
    void'(add_window(c, 3000 - 1000 - window_ns));
    return c;
  endfunction

  // Inputs 2 and 3 load output 1 with classes 6 and 7, which iSLIP serves ahead of class 5, at about
  // 25% each, so that class 5 is not starved at the egress by strict priority and its frames never
  // fill its share of the output buffer.
  task competing_load(int lo_len, int hi_len);
    for (int p = 2; p < num_ports; p++) begin
      be_dest[p].delete();
      be_dest[p].push_back(1);
      be_on[p] = 1;
      env.rx[p].idle_min = 250;
      env.rx[p].idle_max = 400;
    end
    be_pcp_low = 6;
    be_pcp_high = 7;
    be_len_low = lo_len;
    be_len_high = hi_len;
  endtask

  // A reserved class gets a guaranteed share of each output buffer of 32 cells for one maximum frame
  // plus room for the frames that wait for their gate.
  task reserve_class_space(int cls, int cells);
    env.axil.write_ok(ALK_REG_OBUF_MIN + 4 * cls, cells);
  endtask

  task start_resv(alk_list_config c, output longint change);
    alk_list_config cfgs[int];
    bit refused;
    longint now;
    cfgs[0] = c;
    reserve_class_space(5, 96);
    commit(cfgs, refused, now);
    if (refused) fail("reservation commit refused");
    change = model.resv.configs[model.resv.configs.size()-1].change_time;
    wait_change(cfgs);
  endtask

  // An empty reserved pair is lent: in some cycles input 0 has nothing for its window and output 1
  // takes other inputs' cells. In the others a class 5 frame of input 0 arrives during the window and
  // must cross from the slot after it becomes eligible.
  task resv_lend(int cycles);
    longint change;
    env.teach(1);
    start_resv(resv_pattern(future_base(40000), 600), change);
    competing_load(64, 1518);
    start_feeders();
    start_slot_checks();
    for (int k = 0; k < cycles; k++) begin
      real window = real'(change) + (k + 2) * 3000.0 + 1000.0;
      if (k % 2 == 1) begin
        alk_frame f = frame_to(0, 1, $urandom_range(1518, 1024), 5);
        resv_check.track(f, 1, 5);
        send_ending_at(0, f, window + $urandom_range(400, 0) - 500.0);
      end else env.wait_ptp(window);
    end
    env.wait_ptp(real'(change) + (cycles + 3) * 3000.0);
    stop_feeders();
    env.drain();
    finish_slot_checks();
    if (resv_check.lent == 0) fail("no reserved slot was lent");
    if (resv_check.served == 0) fail("no reserved slot was served with cells waiting");
  endtask

  // A 1518 B class 5 frame of input 0 ends at every offset from 900 ns to 0 ns before its window in
  // steps of 15 ns, one per cycle, so that one of them becomes eligible a cell time before the window
  // opens. Its 24 cells take longer than that to cross, so the window must carry the rest.
  task resv_early(int cycles);
    longint change;
    env.teach(1);
    start_resv(resv_pattern(future_base(40000), 240), change);
    competing_load(64, 1518);
    start_feeders();
    start_slot_checks();
    for (int k = 0; k < cycles; k++) begin
      real window = real'(change) + (k + 2) * 3000.0 + 1000.0;
      alk_frame f = frame_to(0, 1, 1518, 5);
      resv_check.track(f, 1, 5);
      send_ending_at(0, f, window - 900.0 + 15.0 * (k % 61));
    end
    env.wait_ptp(real'(change) + (cycles + 3) * 3000.0);
    stop_feeders();
    env.drain();
    finish_slot_checks();
    if (resv_check.served == 0) fail("no reserved slot was served with cells waiting");
  endtask

  // Input 2 sends 1518 B frames of class 7 to output 1 that end at offsets sweeping the window start,
  // so that some frame's first cell goes to output 1 in the slot before the window. Input 0's class 5
  // frame waits for the window and must still cross in it.
  task resv_before(int cycles);
    longint change;
    env.teach(1);
    start_resv(resv_pattern(future_base(40000), 240), change);
    start_slot_checks();
    for (int k = 0; k < cycles; k++) begin
      real window = real'(change) + (k + 2) * 3000.0 + 1000.0;
      alk_frame f = frame_to(0, 1, 1024, 5);
      alk_frame g = frame_to(2, 1, 1518, 7);
      resv_check.track(f, 1, 5);
      fork
        send_ending_at(0, f, window - 700.0);
        send_ending_at(2, g, window - 300.0 + 7.5 * (k % 40));
      join
    end
    env.wait_ptp(real'(change) + (cycles + 3) * 3000.0);
    env.drain();
    finish_slot_checks();
    if (resv_check.before_window_other == 0) fail("no window followed a slot given to another input");
  endtask

  // Every input sends output 0 a short class 7 frame that ends just as the window of input 5 opens, and
  // input 5's 1518 B class 5 frame ends 250 ns before it. Input 5's cells that are left when the window
  // opens must cross in its first slots, ahead of the burst.
  task resv_burst(int cycles);
    longint change;
    alk_list_config c;
    int reserved = (num_ports > 5) ? 5 : 1;
    env.teach(1);
    c = resv_config(future_base(40000), 4000);
    void'(add_window(c, 1000));
    void'(add_window(c, 300, 8'h20, reserved, 0));
    void'(add_window(c, 2700));
    start_resv(c, change);
    start_slot_checks();
    for (int k = 0; k < cycles; k++) begin
      real window = real'(change) + (k + 2) * 4000.0 + 1000.0;
      alk_frame f = frame_to(reserved, 0, 1518, 5);
      resv_check.track(f, 0, 5);
      fork
        send_ending_at(reserved, f, window - 250.0);
      join_none
      for (int p = 1; p < num_ports; p++) begin
        automatic int q = p;
        automatic alk_frame g;
        if (q == reserved) continue;
        g = frame_to(q, 0, $urandom_range(256, 64), 7);
        env.model.whole_drop_allowed[g.id] = 1;
        fork
          send_ending_at(q, g, window - 15.0 * $urandom_range(8, 0));
        join_none
      end
      env.wait_ptp(window + 200.0);
    end
    env.wait_ptp(real'(change) + (cycles + 3) * 4000.0);
    env.drain();
    finish_slot_checks();
    if (resv_check.served == 0) fail("no reserved slot was served with cells waiting");
  endtask

  // Windows of 32 to 96 ns, most of them the minimum 32 ns, that reserve output 1 alternately for inputs 0
  // and 2 through the whole cycle, at plus and then minus 200 ppm. Both inputs send class 5 frames of 512 to
  // 1518 B at about 40% each, so while both have cells every slot must take exactly the input of the window
  // of its own time, two or three slots to a window.
  task resv_min(int rounds);
    longint change;
    alk_list_config c;
    real rates[2] = '{200.0, -200.0};
    env.teach(1);
    c = resv_config(future_base(40000), 1000);
    for (int k = 0; k < 6; k++) begin
      void'(add_window(c, 32, 8'h20, 0, 1));
      void'(add_window(c, 32, 8'h20, 2, 1));
      void'(add_window(c, 33, 8'h20, 0, 1));
      void'(add_window(c, 47, 8'h20, 2, 1));
    end
    void'(add_window(c, 40, 8'h20, 0, 1));
    void'(add_window(c, 96, 8'h20, 2, 1));
    env.set_rate(rates[0]);
    start_resv(c, change);
    foreach (be_dest[p]) be_dest[p].delete();
    be_dest[0].push_back(1);
    be_dest[2].push_back(1);
    be_on[0] = 1;
    be_on[2] = 1;
    be_pcp_low = 5;
    be_pcp_high = 5;
    be_len_low = 512;
    be_len_high = 1518;
    track_be = 1;
    env.rx[0].idle_min = 150;
    env.rx[0].idle_max = 250;
    env.rx[2].idle_min = 150;
    env.rx[2].idle_max = 250;
    start_feeders();
    start_slot_checks();
    foreach (rates[r]) begin
      if (r > 0) env.set_rate(rates[r]);
      env.core_cycles(rounds * 533);
    end
    stop_feeders();
    env.drain();
    finish_slot_checks();
    if (resv_check.served < rounds) fail("too few reserved slots were served with cells waiting");
  endtask

  // Steps forward and backward that land inside an open window, at plus and minus 200 ppm, with
  // traffic on the reserved pair. Every slot takes the window of its stepped time, and port 3's class 7
  // frames start at the openings of its gate list in stepped time.
  task resv_step();
    longint change;
    longint offsets[4] = '{300, -500, 2999, 1000000000};
    real rates[4] = '{200.0, -200.0, 0.0, 200.0};
    real check_start;
    env.teach(1);
    begin
      alk_list_config cfgs[int];
      bit refused;
      longint now;
      longint base = future_base(40000);
      reserve_class_space(5, 96);
      reserve_class_space(7, 64);
      cfgs[0] = resv_pattern(base, 600);
      cfgs[5] = gate_pattern(base, 3000, 1000, 400);
      commit(cfgs, refused, now);
      if (refused) fail("commit refused");
      change = base;
      wait_change(cfgs);
    end
    competing_load(64, 1518);
    start_feeders();
    start_slot_checks();
    check_start = ptp_now();
    fork
      class7_per_window(1, 3, 1.0e15);
    join_none
    foreach (offsets[i]) begin
      longint at;
      longint step_at;
      longint cycle_now;
      env.set_rate(rates[i]);
      env.core_cycles(3000);

      // aim the step 200 ns into a window
      cycle_now = longint'(ptp_now()) + StepLead;
      at = change + ((cycle_now - change) / 3000 + 1) * 3000 + 1200;
      env.wait_ptp(real'(at - StepLead) - 20.0);
      step(offsets[i], step_at);
      if (model.window_at(real'(step_at)).pair[1] != 0)
        $display("step at %0d lands outside the window", step_at);

      // class 5 traffic on the reserved pair across the step
      for (int k = 0; k < 14; k++) begin
        alk_frame f = frame_to(0, 1, 1518, 5);
        resv_check.track(f, 1, 5);
        env.rx[0].send(f);
        env.core_cycles(1600);
      end
      wait_step_done();
      check_sched_time("after a step inside a window");
    end
    class7_stop = 1;
    env.core_cycles(4000);
    stop_feeders();
    env.drain();
    finish_slot_checks();
    finish_gate_checks(check_start);
    begin
      int lost;
      check_starts(lost);
      $display("steps: %0d class 7 windows on port 3, worst start error %.2f ns, %0d late, %0d lost",
               sched_open.size(), worst_start, sched_late, lost);
      if (sched_late != 0 || lost != 0) fail("class 7 frames late or lost across steps");
    end
    if (resv_check.served == 0) fail("no reserved slot was served with cells waiting");
  endtask

  // gate list of one port: class 7 open for open_ns from offset in every cycle, the others open for
  // the rest; hold before the class 7 window and release after it when hold is set
  function alk_list_config gate_pattern(longint base, longint cycle, longint offset, longint open_ns,
                                        bit hold = 0, longint ext = 0);
    alk_list_config c = new();
    c.base = base;
    c.cycle = cycle;
    c.ext = ext;
    c.admin_states = 8'hFF;
    if (offset > 0) void'(c.add(offset, 8'h7F, hold ? GopRelease : GopSet));
    void'(c.add(open_ns, 8'h80, hold ? GopHold : GopSet));
    void'(c.add(cycle - offset - open_ns, 8'h7F, hold ? GopRelease : GopSet));
    return c;
  endfunction

  // Joint changes of the reservation table and the gate list of port 1 while traffic runs. The old
  // schedules share a 3 us grid, the gate list with a cycle time extension of 900 ns and the table with
  // none. The new ones have a 4 us cycle and bases in the past, and the commit is timed so that the
  // change falls 500 ns after an old boundary with the change pending before the cycle ahead of it
  // starts: the gate list extends that cycle to the change and the table cuts a 500 ns cycle. In mode 1
  // the table's new base is 250 ns later than the list's, so it changes 250 ns later. In mode 2 the old
  // gate list has a 40 us cycle, and the change falls inside the cycle in progress at the commit, which
  // must be cut there.
  task sched_change(int mode);
    alk_list_config old_cfgs[int];
    alk_list_config new_cfgs[int];
    bit refused;
    longint now;
    longint base;
    longint target;
    longint old_cycle = (mode == 2) ? 40000 : 3000;
    real check_start;
    alk_tsel_options opt = new();
    env.teach(1);
    write_tsel(1, opt);
    base = future_base(40000);
    reserve_class_space(5, 96);
    reserve_class_space(7, 64);
    old_cfgs[0] = resv_pattern(base, 600);
    old_cfgs[3] = gate_pattern(base, old_cycle, 2000, 600, 0, (mode == 2) ? 0 : 900);
    commit(old_cfgs, refused, now);
    if (refused) fail("first commit refused");
    wait_change(old_cfgs);
    check_start = ptp_now();

    // best-effort load on output 1 and class 5 frames on the reserved pair
    competing_load(64, 1518);
    be_pcp_low = 0;
    be_pcp_high = 4;
    be_on[3] = 0;
    start_feeders();
    start_slot_checks();

    // the change time: an old boundary plus 500, or the middle of an old 40 us cycle
    begin
      longint earliest = longint'(ptp_now()) + CommitLead + 30000;
      target = base + ((earliest - base) / old_cycle + 1) * old_cycle + ((mode == 2) ? 20000 : 500);
    end
    fork
      scheduled_pair_traffic(0, 1, 5, 3, (target - longint'(ptp_now())) / 3000 + 12);
      class7_per_window(3, 1, real'(target) + 30000.0);
    join_none

    new_cfgs[0] = resv_config(target - 4000 * 12 + ((mode == 1) ? 250 : 0), 4000);
    void'(add_window(new_cfgs[0], 300));
    void'(add_window(new_cfgs[0], 900, 8'h20, 0, 1));
    void'(add_window(new_cfgs[0], 2800));
    new_cfgs[3] = gate_pattern(target - 4000 * 12, 4000, 1500, 800);
    commit(new_cfgs, refused, now, 1, real'(target - 3750 - CommitLead));
    if (refused) fail("joint commit refused");
    if (model.gcl[1].configs[model.gcl[1].configs.size()-1].change_time != target)
      fail("the joint commit missed its aim, the test needs a new timing");
    else begin
      alk_list_piece p = model.gcl[1].piece_at(target - 1);
      $display("gate list: last old cycle [%0d, %0d), table: %s", p.cycle_start, target,
               model.resv.piece_at(target - 1).describe());
    end
    wait_change(new_cfgs);
    env.wait_ptp(real'(target) + 32000.0);
    stop_feeders();
    env.drain();
    finish_slot_checks();
    finish_gate_checks(check_start);
    begin
      int lost;
      check_starts(lost);
      $display("schedule change: %0d class 7 windows, worst start error %.2f ns, %0d late, %0d lost",
               sched_open.size(), worst_start, sched_late, lost);
      if (sched_late != 0 || lost != 0) fail("class 7 frames late or lost across the change");
    end
    if (resv_check.served == 0) fail("no reserved slot was served with cells waiting");
  endtask

  // One class 7 frame from src for every class 7 window of port dst until the given time, each sent
  // 1.5 us before its window and expected at its opening. Windows that a step skips or repeats, and
  // those near one, get none.
  task class7_per_window(int src, int dst, real end_ptp);
    longint t = longint'(ptp_now()) + 2000;
    while (real'(t) < end_ptp && !class7_stop) begin
      longint open_at;
      longint close_at;
      alk_frame f;
      bit near_step = 0;
      if (real'(t) < ptp_now()) t = longint'(ptp_now()) + 2000;
      model.gcl[dst].open_interval(7, t, open_at, close_at);

      // a window already open at t is not taken from its middle
      if (open_at == t && model.gcl[dst].opened_at(7, t) < t) begin
        t = close_at + 1;
        continue;
      end

      // nor one that a step skips, repeats or comes close to
      for (int i = 0; i + 1 < step_marks.size(); i += 2) begin
        real low = (step_marks[i] < step_marks[i+1]) ? step_marks[i] : step_marks[i+1];
        real high = (step_marks[i] < step_marks[i+1]) ? step_marks[i+1] : step_marks[i];
        if (real'(open_at) > low - 3000.0 && real'(open_at) < high + 1000.0) near_step = 1;
      end
      if (!near_step && open_at >= longint'(ptp_now()) + 1700) begin
        f = frame_to(src, dst, 128, 7);
        env.wait_ptp(real'(open_at) - 1500.0);
        if (class7_stop) break;
        inject[src].push_back(f);
        inject_due[src].push_back($realtime);
        expect_start(f, dst, real'(open_at));
      end
      t = close_at + 1;
    end
  endtask

  // class pcp frames from input src to output dst, one per period, each tracked by the slot checks
  task scheduled_pair_traffic(int src, int dst, int pcp, int per_us, int count);
    for (int k = 0; k < count; k++) begin
      alk_frame f = frame_to(src, dst, $urandom_range(1518, 1024), pcp);
      resv_check.track(f, dst, pcp);
      inject[src].push_back(f);
      inject_due[src].push_back($realtime);
      env.core_cycles(per_us * 533);
    end
  endtask

  // Use case 1: every port loaded with best-effort frames of 64 to 1518 B, and eight scheduled streams (input
  // 2s to output 2s+1, class 7) of 64 to 128 B frames. Reservation and gate lists share a 1.6 us cycle and
  // every stream has a reserved window and a 200 ns gate window in every cycle. Each scheduled frame must
  // start within 6.4 ns of its gate opening, none may be lost. With preempt set the best-effort classes
  // are preemptable and the gate lists hold and release.
  // Class 3 of the best-effort load made lossless, with levels low enough that every input, the
  // scheduled outputs' own included, keeps pausing and releasing its partner. The lossy classes are held
  // to 560 cells and 1,400 descriptors together, inside the safe configuration for unicast frames.
  task lossless_load();
    env.axil.write_ok(ALK_REG_CLASS_CELL_PFC + 3 * ALK_REG_CLASS_STRIDE, {5'd0, 11'd4, 5'd0, 11'd8});
    env.axil.write_ok(ALK_REG_CLASS_DESC_PFC + 3 * ALK_REG_CLASS_STRIDE, {4'd0, 12'd96, 4'd0, 12'd224});
    for (int c = 0; c < 8; c++) begin
      if (c == 3) continue;
      env.axil.write_ok(ALK_REG_CLASS_CELLS + c * ALK_REG_CLASS_STRIDE, {5'd0, 11'd80, 5'd0, 11'd32});
      env.axil.write_ok(ALK_REG_CLASS_DESCS + c * ALK_REG_CLASS_STRIDE, {4'd0, 12'd200, 4'd0, 12'd64});
    end
    env.axil.write_ok(ALK_REG_LOSSLESS_MASK, 32'h08);
    env.model.lossless_mask = 8'h08;
  endtask

  // forced releases and control frames of the scheduled outputs
  task report_pfc(int streams);
    bit [31:0] count;
    bit [31:0] status;
    int forced = 0;
    for (int p = 0; p < num_ports; p++) begin
      env.axil.read_ok(env.counter_reg(p, ALK_REG_CNT_PFC_FORCED), count);
      forced += count;
    end
    env.axil.read_ok(ALK_REG_IRQ_STATUS, status);
    if (status[13] != (forced > 0))
      fail($sformatf("IRQ_STATUS.PFC_FORCED %0d with %0d forced releases", status[13], forced));
    for (int s = 0; s < streams; s++) begin
      int p = 2 * s + 1;
      int pauses = 0;
      int releases = 0;
      foreach (env.tx[p].controls[i])
        if (env.tx[p].controls[i].value[3]) pauses++;
        else releases++;
      $display("use case 1 with PFC: port %0d paused class 3 %0d times and released it %0d times", p, pauses,
               releases);
      if (pauses < 2 || releases < 2) fail($sformatf("port %0d did not keep pausing and releasing its partner", p));
    end
    $display("use case 1 with PFC: %0d forced releases", forced);
  endtask

  task use_case_1(bit preempt, int total, bit lossless = 0);
    alk_list_config cfgs[int];
    bit refused;
    longint now;
    longint base;
    longint change;
    int streams = num_ports / 2;
    int per_stream = (total + streams - 1) / streams;
    int lost;
    real check_start;
    real check_end;
    real utilization;
    realtime traffic_start;
    localparam longint Cycle = 1600;
    localparam longint GateOffset = 900;
    localparam longint GateOpen = 200;
    localparam longint InjectLead = 1450;
    alk_tsel_options opt = new();
    if (lossless) lossless_load();
    env.teach(1);
    opt.guard_skip = preempt;
    opt.hold_advance = preempt ? 200 : 0;
    for (int s = 0; s < streams; s++) begin
      write_tsel(2 * s + 1, opt);
      if (preempt) set_preemption(2 * s + 1, 1, 8'h7F);
    end

    // windows at the crossbar at 200 s ns into the cycle, gates 900 ns later
    reserve_class_space(7, 64);
    base = future_base(60000);
    cfgs[0] = resv_config(base, Cycle);
    for (int s = 0; s < streams; s++) begin
      void'(add_window(cfgs[0], 120, 8'h80, 2 * s, 2 * s + 1));
      void'(add_window(cfgs[0], 80));
    end
    if (streams * 200 < Cycle) void'(add_window(cfgs[0], Cycle - streams * 200));

    // The best-effort gate stays open 1400 ns, long enough for a 1518 B frame under the guard band.
    for (int s = 0; s < streams; s++)
      cfgs[2+2*s+1] = gate_pattern(base + 200 * s, Cycle, GateOffset, GateOpen, preempt);
    commit(cfgs, refused, now);
    if (refused) fail("use case 1 commit refused");
    change = model.resv.configs[model.resv.configs.size()-1].change_time;
    wait_change(cfgs);

    all_be();
    for (int s = 0; s < streams; s++) begin
      be_dest[2*s].delete();
      for (int q = 0; q < num_ports; q++) if (q != 2 * s && q != 2 * s + 1) be_dest[2*s].push_back(q);
    end
    be_fit = 1;
    start_feeders();
    env.core_cycles(4000);
    start_slot_checks();
    check_start = ptp_now();
    traffic_start = $realtime;

    // A frame is due at its input 1450 ns before its gate opens, 150 ns after the gate of the cycle
    // before opened, so it is stored only after that gate has closed. The input sends no best-effort
    // frame that would still be on the line at the due time, so the frame is eligible about 1.1 us before
    // its window. Frames are queued two cycles ahead, so the feeder sees them before it picks a frame.
    begin
      longint first_cycle = (longint'(ptp_now()) + 4000 - change) / Cycle + 2;
      for (int k = 0; k < per_stream; k++) begin
        longint cycle_start = change + (first_cycle + k) * Cycle;
        env.wait_ptp(real'(cycle_start - 2 * Cycle));
        if (k % 50 == 0)
          $display("use case 1: round %0d of %0d at %.1f us", k, per_stream, $realtime / 1000.0);
        for (int s = 0; s < streams && k * streams + s < total; s++) begin
          longint window = cycle_start + 200 * s;
          longint open_at;
          longint close_at;
          alk_frame f = frame_to(2 * s, 2 * s + 1, $urandom_range(128, 64), 7);
          model.gcl[2*s+1].open_interval(7, window, open_at, close_at);
          expect_start(f, 2 * s + 1, real'(open_at));
          resv_check.track(f, 2 * s + 1, 7);
          inject[2*s].push_back(f);
          inject_due[2*s].push_back(env.ptp.when($realtime, real'(open_at - InjectLead)));
        end
      end
      env.wait_ptp(real'(change + (first_cycle + per_stream + 2) * Cycle));
    end
    $display("use case 1: scheduled traffic took %.1f us", ($realtime - traffic_start) / 1000.0);
    check_end = ptp_now();
    stop_feeders();
    be_fit = 0;
    env.drain();
    finish_slot_checks();
    finish_gate_checks(check_start);
    check_offers(streams, real'(InjectLead));
    check_starts(lost);
    $display("use case 1 (%s): %0d scheduled frames, worst start error %.2f ns, %0d late, %0d lost",
             preempt ? "preemption" : "guard band", sched_open.size(), worst_start, sched_late, lost);
    env.miss_fields = $sformatf("late=%0d worst_ps=%0d lost=%0d", sched_late, int'(worst_start * 1000.0), lost);
    $display("use case 1: %0d best-effort frames offered", be_sent);
    be_utilization(check_start, check_end, utilization);
    if (lossless) report_pfc(streams);
    if (sched_late != 0 || lost != 0) fail("scheduled frames late or lost");
  endtask

  // A 1518 B best-effort frame that would overlap the class 7 window is held back by the guard band.
  // With preemption it starts, and hold preempts it before the window.
  task gate_guard();
    real held_window[int unsigned];
    int held = 0;
    alk_list_config cfgs[int];
    bit refused;
    longint now;
    longint change;
    real check_start;
    alk_tsel_options opt = new();
    env.teach(1);
    for (int mode = 0; mode < 2; mode++) begin
      opt.guard_skip = mode;
      opt.hold_advance = mode ? 200 : 0;
      write_tsel(1, opt);
      set_preemption(1, mode, 8'h7F);
      cfgs.delete();
      cfgs[3] = gate_pattern(future_base(40000), 4000, 2000, 400, mode);
      commit(cfgs, refused, now);
      if (refused) fail("gate list commit refused");
      change = model.gcl[1].configs[model.gcl[1].configs.size()-1].change_time;
      wait_change(cfgs);
      check_start = ptp_now();
      for (int k = 0; k < 12; k++) begin
        real window = real'(change) + (k + 2) * 4000.0 + 2000.0;
        alk_frame be = frame_to(0, 1, 1518, 0);
        alk_frame st = frame_to(2, 1, 128, 7);
        expect_start(st, 1, window);
        if (mode == 0) held_window[be.id] = window;
        fork
          send_ending_at(0, be, window - 1400.0 + 40.0 * k);
          send_ending_at(2, st, window - 1500.0);
        join
      end
      env.drain();
      finish_gate_checks(check_start);
    end

    // a frame held back starts as soon as its gate opens after the window
    foreach (env.tx[1].frames[i]) begin
      alk_capture c = env.tx[1].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      real window;
      real expected;
      if (!held_window.exists(id)) continue;
      window = held_window[id];
      if (c.first_ptp + alk_sched_model::frame_cycles(1518) * 6.4 <= window) continue;
      held++;
      expected = model.earliest_start(1, 0, 1518, window - 1.0);
      if (c.first_ptp < expected - 6.4 || c.first_ptp > expected + 6.4)
        fail($sformatf("held 1518 B frame starts at %.1f, expected at %.1f after the window at %.1f",
                       c.first_ptp, expected, window));
    end
    $display("guard band: %0d frames held back over a window", held);
    if (held == 0) fail("no frame was held back by the guard band");
    begin
      int lost;
      int preempted = 0;
      check_starts(lost);
      foreach (env.tx[1].frames[i]) if (env.tx[1].frames[i].fragments > 1) preempted++;
      $display("guard band: worst start error %.2f ns, %0d late, %0d lost, %0d frames preempted", worst_start,
               sched_late, lost, preempted);
      if (sched_late != 0 || lost != 0) fail("class 7 frames late or lost");
      if (preempted == 0) fail("no frame was preempted with preemption on");
    end
  endtask

  // The flush case: preemption on, classes 0 and 1 preemptable. A class 1 frame is fetched ahead of its
  // 1 us window, and an express 1518 B frame that arrives from 600 ns before the window to its start
  // holds the line, so the class 1 frame's final check fails and it must be returned and sent in a later
  // window. Every class 0 frame must start in its own window, or in the first later one, where the frames
  // already on the line leave it room, and switching preemption off at the end must complete.
  task gate_flush();
    bit [31:0] status;
    int lost;
    int unsigned class0_ids[$];
    real class0_cycle[int unsigned];
    int windows_blocked = 0;
    alk_list_config cfgs[int];
    alk_list_config c;
    bit refused;
    longint now;
    longint change;
    real check_start;
    alk_tsel_options opt = new();
    env.teach(1);
    write_tsel(1, opt);
    set_preemption(1, 1, 8'h03);
    c = new();
    c.base = future_base(40000);
    c.cycle = 4000;
    c.admin_states = 8'hFF;
    void'(c.add(1000, 8'hFE));
    void'(c.add(1000, 8'hFD));
    void'(c.add(2000, 8'hFC));
    cfgs[3] = c;
    commit(cfgs, refused, now);
    if (refused) fail("gate list commit refused");
    change = c.base;
    wait_change(cfgs);
    check_start = ptp_now();
    for (int k = 0; k < 16; k++) begin
      real cycle = real'(change) + (k + 2) * 4000.0;
      alk_frame x = frame_to(2, 1, 1518, 6);
      alk_frame p1 = frame_to(0, 1, $urandom_range(400, 64), 1);
      alk_frame p0 = frame_to(3, 1, 256, 0);
      class0_ids.push_back(p0.id);
      class0_cycle[p0.id] = cycle;
      fork
        send_ending_at(2, x, cycle - 600.0 + 40.0 * k);
        send_ending_at(0, p1, cycle - 1500.0);
        send_ending_at(3, p0, cycle + 200.0);
      join
    end
    env.drain();
    env.axil.read_ok(ALK_REG_TSEL_BASE + ALK_REG_TSEL_STRIDE + ALK_REG_TSEL_STATUS, status);
    set_preemption(1, 0, 8'h00);
    for (int k = 0; k < 8; k++) env.rx[0].send(frame_to(0, 1, 200, 1));
    env.drain();

    // frames on the preemptable channel were sent with preemption on
    gate_check.preempt_on[1] = 1;
    finish_gate_checks(check_start);
    foreach (class0_ids[i]) begin
      real open_at = class0_cycle[class0_ids[i]] + 1000.0;
      int skipped = 0;
      while (!flush_window_room(class0_ids[i], open_at) && skipped < 4) begin
        open_at += 4000.0;
        skipped++;
      end
      if (skipped > 0) windows_blocked++;
      sched_port[class0_ids[i]] = 1;
      sched_open[class0_ids[i]] = open_at;
      // decided by R + 6.4 D + 11 < C, two MAC cycles before its first beat, within the 2 ns above
      sched_latest[class0_ids[i]] = open_at + 1000.0 - alk_sched_model::frame_cycles(256) * 6.4 - 11.0 + 12.8 + 2.0;
    end
    check_starts(lost);
    $display("flush: %0d channel flushes, class 0 worst start error %.2f ns, %0d late, %0d lost, %0d of 16 sent in a later window because the line was taken",
             status[23:16], worst_start, sched_late, lost, windows_blocked);
    if (sched_late != 0 || lost != 0) fail("class 0 frames late or lost in their window");
  endtask

  // Whether class 0 frame id could start in the class 0 window opening at open_at, by the rules of
  // transmission selection and the frames on the line of port 1. The frame cannot be decided before
  // the preemptable frame ahead of it has ended (a preempted one included), nor before every express
  // frame decided ahead of it has ended by its prediction, D cycles from its decision two cycles
  // before its first offered beat. It must then end 11 ns before the close. The 2 ns cover the
  // replica's error and its rounding to whole ns, within which either outcome is allowed.
  function bit flush_window_room(int unsigned id, real open_at);
    real close_at = open_at + 1000.0;
    real first = -1.0;
    real earliest = open_at;
    bit moved = 1;
    foreach (env.tx[1].frames[i])
      if (alk_frame::tag_of(env.tx[1].frames[i].data) == id) first = env.tx[1].frames[i].first_ptp;
    foreach (env.tx[1].frames[i]) begin
      alk_capture c = env.tx[1].frames[i];
      if (c.channel != 1 || alk_frame::tag_of(c.data) == id) continue;
      if (first >= 0.0 && c.first_ptp >= first) continue;
      if (c.first_ptp < close_at && c.last_ptp > open_at && c.last_ptp - 6.4 > earliest)
        earliest = c.last_ptp - 6.4;
    end
    while (moved) begin
      moved = 0;
      foreach (env.tx[1].frames[i]) begin
        alk_capture c = env.tx[1].frames[i];
        real decided = c.offered_ptp - 12.8;
        real free_at = decided + alk_sched_model::frame_cycles(c.data.size()) * 6.4;
        if (c.channel == 0 && decided < earliest && free_at > earliest) begin
          earliest = free_at;
          moved = 1;
        end
      end
    end
    return earliest + alk_sched_model::frame_cycles(256) * 6.4 + 11.0 < close_at - 2.0;
  endfunction

  // Class 0 closed for 200 us. The MAC domain of port 1 alone is reset 50 us into the interval. No
  // class 0 frame may start before the interval ends, and class 3 must send once the port is back.
  task gate_mac_reset();
    alk_list_config cfgs[int];
    alk_list_config c;
    bit refused;
    longint now;
    longint change;
    real check_start;
    real reset_end_ptp;
    real first_open = -1.0;
    env.teach(1);
    env.check_counters = 0;
    c = new();
    c.base = future_base(40000);
    c.cycle = 260000;
    c.admin_states = 8'hFF;
    void'(c.add(200000, 8'hFE));
    void'(c.add(60000, 8'hFF));
    cfgs[3] = c;
    commit(cfgs, refused, now);
    if (refused) fail("gate list commit refused");
    change = c.base;
    wait_change(cfgs);
    check_start = ptp_now();

    // class 0 frames queued before the reset are discarded by it
    for (int i = 0; i < 10; i++) begin
      alk_frame f = frame_to(0, 1, 512, 0);
      env.model.whole_drop_allowed[f.id] = 1;
      env.rx[0].send(f);
    end
    env.wait_ptp(real'(change) + 50000.0);
    env.mac_reset(1, 12);
    reset_end_ptp = ptp_now();
    for (int i = 0; i < 10; i++) begin
      env.rx[2].send(frame_to(2, 1, 512, 3));
      env.rx[0].send(frame_to(0, 1, 512, 0));
    end
    env.wait_ptp(real'(change) + 200000.0 + 20000.0);
    env.drain();
    foreach (env.tx[1].frames[i]) begin
      alk_capture x = env.tx[1].frames[i];
      int unsigned id = alk_frame::tag_of(x.data);
      if (x.first_ptp < reset_end_ptp) continue;
      if (first_open < 0 && x.first_ptp < real'(change) + 200000.0) first_open = x.first_ptp;
    end
    if (first_open < 0) fail("no open class sent between the port reset and the end of the closed interval");
    else $display("port 1 sent again %.1f us after its reset", (first_open - reset_end_ptp) / 1000.0);
    finish_gate_checks(check_start);
  endtask

  // Preemption toggled every 8 us on port 1 under traffic of every class while a gate list runs with a
  // class 7 window. Frames must keep their class order (scoreboard) and their gates.
  task gate_preempt_toggle(int changes);
    alk_list_config cfgs[int];
    bit refused;
    longint now;
    real check_start;
    alk_tsel_options opt = new();
    env.teach(1);
    opt.guard_skip = 1;
    opt.hold_advance = 200;
    write_tsel(1, opt);
    cfgs[3] = gate_pattern(future_base(40000), 3000, 1000, 400, 1);
    commit(cfgs, refused, now);
    if (refused) fail("gate list commit refused");
    wait_change(cfgs);
    check_start = ptp_now();
    // class 7 frames stay short enough for its 400 ns window
    for (int i = 0; i < changes * 8; i++)
      for (int p = 0; p < num_ports; p++)
        if (p != 1) begin
          int pcp = $urandom_range(7, 0);
          env.rx[p].send(frame_to(p, 1, (pcp == 7) ? $urandom_range(300, 64) : env.random_len(), pcp));
        end
    for (int i = 0; i < changes; i++) begin
      env.core_cycles(4267);
      set_preemption(1, i % 2 == 0, 8'($urandom) & 8'h7F);
    end
    env.drain();

    // frames on the preemptable channel were sent with preemption on, whatever the last setting
    gate_check.preempt_on[1] = 1;
    finish_gate_checks(check_start);
  endtask

  // Two shaped classes on port 1, class 2 with an idle slope of 2.5 Gb/s and class 4 with 1.5 Gb/s,
  // each offered more than its slope, and best-effort class 0 offered 8 Gb/s, so the line and both
  // shapers stay busy. Each shaped class must send for its share of the time. The credit replayed
  // from the frames' starts, taken as zero at the first replayed frame, must never fall below minus
  // hiCredit, which bounds what the shaper may have saved up before.
  task cbs(int frames);
    alk_tsel_options opt = new();
    alk_cbs_model shaper[2];
    int classes[2] = '{2, 4};
    real slopes[2] = '{2.5, 1.5};
    alk_frame by_id[int unsigned];
    int total;
    env.teach(1);
    opt.cbs_class[0] = 2;
    opt.idle_slope[0] = 2.5;
    opt.hi_credit[0] = 12000;
    opt.lo_credit[0] = 12000;
    opt.cbs_class[1] = 4;
    opt.idle_slope[1] = 1.5;
    opt.hi_credit[1] = 12000;
    opt.lo_credit[1] = 12000;
    write_tsel(1, opt);
    foreach (shaper[k]) shaper[k] = new(slopes[k]);
    // class 2 offered two frames in 5 us (33% of the line), class 4 one in 4 us (21%), class 0 one every
    // microsecond; whichever the buffers cannot hold may be dropped
    for (int i = 0; i < frames * 3; i++) begin
      alk_frame z = frame_to(3, 1, 1000, 0);
      env.model.whole_drop_allowed[z.id] = 1;
      env.rx[3].send(z);
      if (i % 5 < 2) begin
        alk_frame a = frame_to(0, 1, 1000, 2);
        by_id[a.id] = a;
        env.model.whole_drop_allowed[a.id] = 1;
        env.rx[0].send(a);
      end
      if (i % 4 == 0) begin
        alk_frame b = frame_to(2, 1, 1000, 4);
        by_id[b.id] = b;
        env.model.whole_drop_allowed[b.id] = 1;
        env.rx[2].send(b);
      end
      env.core_cycles(533);
    end
    env.drain();
    total = env.tx[1].frames.size();
    foreach (env.tx[1].frames[i]) begin
      alk_capture c = env.tx[1].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      if (!by_id.exists(id) || i < total / 8 || i > total * 7 / 8) continue;
      for (int k = 0; k < 2; k++) begin
        if (by_id[id].pcp == classes[k]) begin
          real credit = shaper[k].frame(c.first_ptp, c.data.size());
          if (credit < -real'(opt.hi_credit[k]) - 100.0)
            fail($sformatf("class %0d frame starts with replayed credit %.0f bits", classes[k], credit));
        end
      end
    end
    // With the class always waiting, the credit it gains at the idle slope is spent at the send slope, so
    // over the span the sending share is the idle slope over the port rate, give or take the credit held
    // at the two ends (0 to hiCredit) over the port rate and the span, and half a percent for the ends.
    for (int k = 0; k < 2; k++) begin
      real share = shaper[k].share();
      real span = shaper[k].last_start - shaper[k].first_start;
      real margin = (span > 0) ? real'(opt.hi_credit[k]) / (10.0 * span) + 0.005 : 1.0;
      $display("class %0d: sending share %.4f, idle slope share %.4f +- %.4f, lowest credit %.0f bits",
               classes[k], share, slopes[k] / 10.0, margin, shaper[k].worst_credit);
      if (share < slopes[k] / 10.0 - margin || share > slopes[k] / 10.0 + margin)
        fail($sformatf("class %0d share %.4f against %.4f", classes[k], share, slopes[k] / 10.0));
    end
  endtask
endclass
