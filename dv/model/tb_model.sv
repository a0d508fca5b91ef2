`timescale 1ns / 1ps

// Hand-worked cases for the schedule timeline model. Each expected value is worked out in the comment
// beside it from the 802.1Qbv rules, not from the model.
module automatic tb_model;
  import alk_model_pkg::*;

  int errors;
  int checks;

  function void expect_int(string what, longint seen, longint wanted);
    checks++;
    if (seen != wanted) begin
      $error("%s: %0d, expected %0d", what, seen, wanted);
      errors++;
    end
  endfunction

  function void expect_real(string what, real seen, real wanted, real tolerance = 1.0e-6);
    checks++;
    if (seen > wanted + tolerance || seen < wanted - tolerance) begin
      $error("%s: %f, expected %f", what, seen, wanted);
      errors++;
    end
  endfunction

  function void expect_piece(string what, alk_list_piece p, longint start, longint finish, int entry,
                             bit [7:0] states);
    expect_int({what, " start"}, p.start, start);
    expect_int({what, " finish"}, p.finish, finish);
    expect_int({what, " entry"}, p.entry, entry);
    expect_int({what, " states"}, p.states, states);
  endfunction

  // cycle 1000 ns: 400 ns with gate 0 open, then gate 1 open to the end of the cycle
  function alk_list_config list_a(longint ext);
    alk_list_config c = new();
    alk_list_entry e;
    c.base = 0;
    c.cycle = 1000;
    c.ext = ext;
    c.admin_states = 8'h55;
    e = c.add(400, 8'h01);
    e = c.add(300, 8'h02);
    return c;
  endfunction

  // cycle 500 ns: 200 ns gate 2, 300 ns gate 3
  function alk_list_config list_b(longint base);
    alk_list_config c = new();
    alk_list_entry e;
    c.base = base;
    c.cycle = 500;
    e = c.add(200, 8'h04);
    e = c.add(300, 8'h08);
    return c;
  endfunction

  task change_time_cases();
    alk_list_config c = new();
    c.base = 1000;
    c.cycle = 300;
    expect_int("change time, base ahead", c.config_change_time(500), 1000);
    expect_int("change time, base now", c.config_change_time(1000), 1000);
    // 1001 is past the base, next boundary 1300
    expect_int("change time, base just past", c.config_change_time(1001), 1300);
    // (2150 - 1000) / 300 = 3.83, so the fourth boundary, 2200
    expect_int("change time, base in the past", c.config_change_time(2150), 2200);
  endtask

  task single_list_cases();
    alk_list_timeline g = new("a", 1);
    longint open_at;
    longint close_at;
    expect_int("commit of list a", g.commit(list_a(0), 0), 0);
    expect_piece("a at 0", g.piece_at(0), 0, 400, 0, 8'h01);
    // the last entry holds to the end of the cycle
    expect_piece("a at 450", g.piece_at(450), 400, 1000, 1, 8'h02);
    expect_piece("a at 1399", g.piece_at(1399), 1000, 1400, 0, 8'h01);
    g.open_interval(1, 100, open_at, close_at);
    expect_int("gate 1 opens", open_at, 400);
    expect_int("gate 1 closes", close_at, 1000);
    expect_int("gate 1 opened at", g.opened_at(1, 900), 400);
    expect_int("gate 1 closed at 300", g.opened_at(1, 300), -1);
    expect_int("gate 1 open in [100, 399]", g.open_within(1, 100, 399), 0);
    expect_int("gate 1 open in [100, 400]", g.open_within(1, 100, 400), 1);
    expect_int("gate 0 close after 1200", g.close_after(0, 1200), 1400);
  endtask

  task change_cases();
    alk_list_timeline g;
    alk_list_config c;

    // base ahead, no extension: the cycle from 2000 is cut at 2500
    g = new("truncate", 1);
    void'(g.commit(list_a(0), 0));
    expect_int("change to b at its base", g.commit(list_b(2500), 1800), 2500);
    expect_piece("truncated cycle", g.piece_at(2450), 2400, 2500, 1, 8'h02);
    expect_piece("b first entry", g.piece_at(2500), 2500, 2700, 0, 8'h04);
    expect_piece("b second entry", g.piece_at(2799), 2700, 3000, 1, 8'h08);
    expect_piece("old cycle before the change", g.piece_at(1500), 1400, 2000, 1, 8'h02);

    // extension 600 and the change pending before the cycle at 1000 starts: 2500 - 2000 = 500 <= 600,
    // so the cycle from 1000 runs on to 2500
    g = new("extend", 1);
    void'(g.commit(list_a(600), 0));
    void'(g.commit(list_b(2500), 800));
    expect_piece("extended cycle, first entry", g.piece_at(1200), 1000, 1400, 0, 8'h01);
    expect_piece("extended cycle, last entry", g.piece_at(2200), 1400, 2500, 1, 8'h02);
    expect_piece("after the extended cycle", g.piece_at(2600), 2500, 2700, 0, 8'h04);

    // an extension longer than the cycle: the cycle at 0 started before the commit at 100, the next one
    // at 1000 is within 1000 + 1500 of the change and runs to it
    g = new("long extension", 1);
    void'(g.commit(list_a(1500), 0));
    void'(g.commit(list_b(2500), 100));
    expect_piece("long extension", g.piece_at(2450), 1400, 2500, 1, 8'h02);

    // the same, committed after the cycle at 1000 started: too late to extend it
    g = new("late", 1);
    void'(g.commit(list_a(600), 0));
    void'(g.commit(list_b(2500), 1500));
    expect_piece("no extension when late", g.piece_at(2200), 2000, 2400, 0, 8'h01);

    // base in the past: 100 + ceil(2245 / 500) * 500 = 2600, cycle from 2000 cut at 2600
    g = new("past", 1);
    void'(g.commit(list_a(0), 0));
    expect_int("change with base in the past", g.commit(list_b(100), 2345), 2600);
    expect_piece("cut before a past base", g.piece_at(2550), 2400, 2600, 1, 8'h02);
    expect_piece("past base, new grid", g.piece_at(3150), 3100, 3300, 0, 8'h04);

    // A base in the past puts the change less than one new cycle after CurrentTime, so only a longer new
    // cycle leaves room for an extension. Cycle 3000 from base 100 committed at 900 changes at 3100,
    // and 3100 - 3000 = 100 <= 300 with the change pending before the cycle at 2000 starts, so that
    // cycle runs to 3100.
    g = new("past extended", 1);
    c = list_b(100);
    c.cycle = 3000;
    c.entries[0].interval = 1000;
    c.entries[1].interval = 2000;
    void'(g.commit(list_a(300), 0));
    expect_int("past base, long new cycle", g.commit(c, 900), 3100);
    expect_piece("past base, extended", g.piece_at(2500), 2400, 3100, 1, 8'h02);
    expect_piece("past base, first new entry", g.piece_at(3100), 3100, 4100, 0, 8'h04);

    // with the same change at current time 2100 the cycle at 2000 had started, so the cycle at 3000
    // runs 100 ns
    g = new("past truncated", 1);
    void'(g.commit(list_a(300), 0));
    expect_int("past base, late commit", g.commit(c, 2100), 3100);
    expect_piece("past base, short last cycle", g.piece_at(3050), 3000, 3100, 0, 8'h01);

    // a change exactly on a boundary of the old grid needs neither
    g = new("aligned", 1);
    void'(g.commit(list_a(300), 0));
    void'(g.commit(list_b(3000), 100));
    expect_piece("aligned change", g.piece_at(2999), 2400, 3000, 1, 8'h02);
  endtask

  task initial_state_cases();
    alk_list_timeline g = new("initial", 1);
    alk_list_config c = list_a(0);
    c.base = 5000;
    void'(g.commit(c, 1000));
    expect_piece("power-up", g.piece_at(500), -(64'sd1 <<< 62), 1000, alk_list_piece::ENTRY_POWER_UP, 8'hFF);
    expect_piece("admin states until the change", g.piece_at(1000), 1000, 5000, alk_list_piece::ENTRY_INITIAL,
                 8'h55);
    expect_piece("first operational entry", g.piece_at(5000), 5000, 5400, 0, 8'h01);
  endtask

  task error_cases();
    alk_list_timeline g = new("errors", 1);
    alk_list_config c = list_a(0);
    c.entries[0].interval = 100;
    expect_int("interval below 128 ns", g.commit(c, 0), -1);
    c = list_a(0);
    c.cycle = 0;
    expect_int("cycle 0", g.commit(c, 0), -1);
    expect_int("change errors", g.change_errors, 2);
    expect_int("no schedule taken", g.configs.size(), 0);
  endtask

  task reservation_cases();
    alk_sched_model m = new(4);
    alk_list_config c = new();
    alk_list_entry e;
    alk_list_piece found[$];
    c.base = 0;
    c.cycle = 100;
    e = c.add(40);
    e.classes = 8'h80;
    e.pair[1] = 3;
    e = c.add(60);
    void'(m.resv.commit(c, 0));
    expect_int("pair in window", m.window_at(139.9).pair[1], 3);
    expect_int("no pair after window", m.window_at(140.0).pair[1], -1);
    // probes at 38.5, 39.5 and 40.5 see both windows
    m.slot_windows(39.5, 39.5, 39.5, found);
    expect_int("slot near a boundary", found.size(), 2);
    m.slot_windows(20.0, 20.0, 20.0, found);
    expect_int("slot inside a window", found.size(), 1);
  endtask

  task launch_cases();
    alk_sched_model m = new(4);
    void'(m.gcl[0].commit(list_a(0), 0));
    // gate 1 opens at 400, taken at the first cycle whose replica reads 396.8 or more, give or take 1 ns
    expect_int("cycle at 390", m.gate_in_cycle(0, 1, 390.0), 0);
    expect_int("cycle at 395", m.gate_in_cycle(0, 1, 395.0), 2);
    expect_int("cycle at 398", m.gate_in_cycle(0, 1, 398.0), 1);
    // the close at 1000 is taken from a replica reading of 996.8, which a cycle at 994 never reaches
    expect_int("cycle at 994", m.gate_in_cycle(0, 1, 994.0), 1);
    expect_int("cycle at 996", m.gate_in_cycle(0, 1, 996.0), 2);
    // gate 0 is open [0, 400) of each cycle: a 64 B frame (12 cycles, 76.8 ns from its decision 12.8 ns
    // before its start) fits while it ends more than 11 ns before the close, so from a start below 325,
    // and otherwise waits for 1000
    expect_real("64 B fits", m.earliest_start(0, 0, 64, 300.0), 300.0);
    expect_real("64 B fits 11 ns before the close", m.earliest_start(0, 0, 64, 324.9), 324.9);
    expect_real("64 B waits", m.earliest_start(0, 0, 64, 325.0), 1000.0);
    expect_real("64 B waits", m.earliest_start(0, 0, 64, 330.0), 1000.0);
    // gate 1 is open [400, 1000), so a 64 B frame ready at 950 waits for 1400
    expect_real("64 B frame on gate 1", m.earliest_start(0, 1, 64, 950.0), 1400.0);
    expect_int("64 B frame", alk_sched_model::frame_cycles(64), 12);
    expect_int("1518 B frame", alk_sched_model::frame_cycles(1518), 194);
    expect_int("65 B frame", alk_sched_model::frame_cycles(65), 13);
  endtask

  task cbs_cases();
    alk_cbs_model s = new(2.5);
    // a 1000 B frame sends for ceil(1000 / 8) + 4 = 129 MAC cycles, 825.6 ns, and leaves
    // -7.5 * 825.6 = -6192 bits, which the idle slope of 2.5 Gb/s recovers in 2476.8 ns
    expect_real("first credit", s.frame(0.0, 1000), 0.0);
    expect_real("credit after recovery", s.frame(3302.4, 1000), 0.0, 1.0e-3);
    expect_real("share", s.share(), 0.25, 1.0e-6);
    expect_real("early frame", s.frame(3302.4 + 825.6 + 1000.0, 1000), -6192.0 + 2500.0, 1.0e-3);
  endtask

  task ptp_cases();
    alk_ptp_model c = new();
    real readings[$];
    c.start(0.0, 0.0, 1.0);
    expect_real("step lands at", c.step(0.0, 1000.0, 500.0), 1000.0);
    expect_real("before the step", c.at(999.0), 999.0);
    expect_real("at the step", c.at(1000.0), 1500.0);
    expect_real("after the step", c.at(1200.0), 1700.0);
    // back by 300 at 2000, which the stepped clock reaches at 1500
    expect_real("backward step lands at", c.step(1200.0, 2000.0, -300.0), 1500.0);
    expect_real("before the backward step", c.at(1499.0), 1999.0);
    expect_real("after the backward step", c.at(1500.0), 1700.0);
    c.near(1000.5, 2.0, readings);
    expect_int("readings near a step", readings.size(), 2);
    expect_real("reading after", readings[0], 1500.5);
    expect_real("reading before", readings[1], 1000.5);
  endtask

  initial begin
    change_time_cases();
    single_list_cases();
    change_cases();
    initial_state_cases();
    error_cases();
    reservation_cases();
    launch_cases();
    cbs_cases();
    ptp_cases();
    $display("model: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end
endmodule
