// Time sets against commits, at the reservation table and the gate list of port 3.
class alk_timeset_tests extends alk_sched_tests;
  localparam int CommitStatusRefused = 1;
  localparam int CommitStatusLead = 3;
  localparam int StepStatusSetRefused = 9;
  localparam longint SetLead = 32768;
  localparam longint NsPerSecond = 1000000000;

  function new(alk_env env);
    super.new(env);
  endfunction

  static function bit known(string name);
    return name == "commit_timeset";
  endfunction

  task run(string name, int frames);
    case (name)
      "commit_timeset": commit_timeset();
      default: fail($sformatf("unknown time set test %s", name));
    endcase
    env.errors += errors;
  endtask

  // the four set words, then the set itself
  task write_set(longint value);
    env.axil.write_ok(ALK_REG_TIME_SET_FRAC, 0);
    env.axil.write_ok(ALK_REG_TIME_SET_NS, 32'(value % NsPerSecond));
    env.axil.write_ok(ALK_REG_TIME_SET_SEC_LO, 32'(value / NsPerSecond));
    env.axil.write_ok(ALK_REG_TIME_SET_SEC_HI, 32'((value / NsPerSecond) >> 32));
    env.axil.write_ok(ALK_REG_TIME_CTRL, 1);
  endtask

  task expect_lead(bit value, string when);
    bit [31:0] status;
    env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
    if (status[CommitStatusLead] != value)
      fail($sformatf("COMMIT_STATUS.LEAD %0d %s, expected %0d", status[CommitStatusLead], when, value));
  endtask

  task expect_set_refused(bit value, string when);
    bit [31:0] status;
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    if (status[StepStatusSetRefused] != value)
      fail($sformatf("%s: STEP_STATUS %08h, SET_REFUSED expected %0d", when, status, value));
    if (status[7:4] != step_epoch)
      fail($sformatf("%s: epoch %0d, expected %0d", when, status[7:4], step_epoch));
  endtask

  // A commit made after a set, when the ideal clock is only known to the span of a read. It must be
  // refused or taken as expected, and a taken one carries the schedule time of the write plus the lead,
  // checked against schedule time reads just before and after it.
  task commit_after_set(alk_list_config cfgs[int], bit expect_refused, string when);
    bit [31:0] mask = 0;
    bit [31:0] status;
    longint read_before;
    longint read_after;
    longint current_time;
    longint change_times[int];
    foreach (cfgs[s]) program_schedule(s, cfgs[s]);
    foreach (cfgs[s]) mask |= (s < 2) ? (32'd1 << s) : (32'd1 << (16 + s - 2));
    env.axil.write_ok(ALK_REG_COMMIT_MASK, mask);
    read64(ALK_REG_SCHED_TIME_LO, read_before);
    env.axil.write_ok(ALK_REG_COMMIT_CTRL, 1);
    read64(ALK_REG_SCHED_TIME_LO, read_after);
    env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
    if (status[CommitStatusRefused] != expect_refused) begin
      fail($sformatf("%s: COMMIT_STATUS %08h, refusal expected %0d", when, status, expect_refused));
      if (status[CommitStatusRefused]) return;
    end
    if (expect_refused) begin
      if (status[CommitStatusLead]) fail($sformatf("%s: COMMIT_STATUS.LEAD set by a refused commit", when));
      expect_irq(ALK_IRQ_COMMIT_REFUSED, "COMMIT_REFUSED");
      return;
    end
    read64(ALK_REG_COMMIT_TIME_LO, current_time);
    if (current_time - CommitLead < read_before || current_time - CommitLead > read_after)
      fail($sformatf("%s: commit time %0d, schedule time read %0d before and %0d after the write", when,
                     current_time, read_before, read_after));
    model.commit(cfgs, current_time, change_times);
    foreach (change_times[s])
      $display("schedule %0d committed at %0d after the set, changes at %0d", s, current_time,
               change_times[s]);
  endtask

  // The clock after a set is anchored to a read of the schedule time, whose value must lie between the
  // set value and the set value plus the time since the set write began.
  task anchor_after_set(longint value, real write_start, string when);
    longint reading;
    realtime read_start = $realtime;
    read64(ALK_REG_SCHED_TIME_LO, reading);
    if (reading < value || real'(reading) > real'(value) + ($realtime - write_start) + 1.0)
      fail($sformatf("%s: schedule time %0d after a set to %0d, %.1f ns after the write", when, reading,
                     value, $realtime - write_start));
    env.ptp.start(read_start, real'(reading), env.ptp.rate_at(read_start));
  endtask

  // A time set in a commit's lead is refused, flagged and leaves the clock and the commit alone. A set
  // after the lead is taken, a commit from the set until the end of the set's lead is refused, and a
  // commit after it is taken and runs.
  task commit_timeset();
    alk_list_config cfgs[int];
    bit refused;
    longint now;
    longint target;
    real write_start;
    env.teach(1);
    begin
      longint base = future_base(40000);
      cfgs[0] = resv_pattern(base, 600);
      cfgs[5] = gate_pattern(base, 3000, 1000, 400);
      commit(cfgs, refused, now);
      if (refused) fail("first commit refused");
      wait_change(cfgs);
    end

    // a set in a commit's lead
    cfgs.delete();
    begin
      longint base = future_base(CommitLead + 30000);
      cfgs[0] = resv_config(base, 4000);
      void'(add_window(cfgs[0], 300));
      void'(add_window(cfgs[0], 900, 8'h20, 0, 1));
      void'(add_window(cfgs[0], 2800));
      cfgs[5] = gate_pattern(base, 4000, 1500, 800);
    end
    commit(cfgs, refused, now);
    if (refused) fail("commit refused with no set in progress");
    expect_lead(1, "after a commit");
    write_set(longint'(ptp_now()) + 5000000);
    env.core_cycles(200);
    expect_set_refused(1, "a set in a commit's lead");
    check_sched_time("after a set in a commit's lead");
    env.wait_ptp(real'(now) - 1000.0);
    expect_lead(1, "1 us before the commit time");
    write_set(longint'(ptp_now()) / 2);
    env.core_cycles(200);
    expect_set_refused(1, "a set at the end of a commit's lead");
    check_sched_time("after a set at the end of a commit's lead");
    wait_change(cfgs);
    expect_lead(0, "after the change");

    // a set after the lead, 5 ms ahead
    target = longint'(ptp_now()) + 5000000;
    write_start = $realtime;
    write_set(target);
    step_epoch = (step_epoch + 1) % 16;
    env.core_cycles(200);
    expect_set_refused(0, "a set after a commit's lead");
    anchor_after_set(target, write_start, "after a set");

    // commits in the set's lead, at its start, in its middle and close to its end
    cfgs.delete();
    begin
      longint base = future_base(CommitLead + 30000);
      cfgs[0] = resv_config(base, 3000);
      void'(add_window(cfgs[0], 1200));
      void'(add_window(cfgs[0], 600, 8'h20, 0, 1));
      void'(add_window(cfgs[0], 1200));
      cfgs[5] = gate_pattern(base, 3000, 2000, 500);
    end
    commit_after_set(cfgs, 1, "a commit right after a set");
    env.wait_ptp(real'(target + SetLead / 2));
    commit_after_set(cfgs, 1, "a commit in the middle of a set's lead");
    env.wait_ptp(real'(target + SetLead - 1500));
    commit_after_set(cfgs, 1, "a commit at the end of a set's lead");

    // after the lead a commit is taken and its schedules change
    env.wait_ptp(real'(target + SetLead + 500));
    commit_after_set(cfgs, 0, "a commit after a set's lead");
    wait_change(cfgs);
    expect_set_refused(0, "at the end");
  endtask
endclass
