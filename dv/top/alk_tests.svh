`include "alk_tests_psfp.svh"
`include "alk_tests_gates.svh"
`include "alk_tests_gate_fit.svh"
`include "alk_tests_counters.svh"
`include "alk_tests_tx.svh"
`include "alk_tests_steps.svh"
`include "alk_tests_step_full.svh"
`include "alk_tests_resets.svh"
`include "alk_tests_burst.svh"
`include "alk_tests_collide.svh"
`include "alk_tests_timeset.svh"
`include "alk_tests_meet.svh"
`include "alk_tests_meet2.svh"
`include "alk_tests_meet3.svh"
`include "alk_tests_review.svh"
`include "alk_tests_reset_count.svh"
`include "alk_tests_reset_offer.svh"
`include "alk_tests_strobes.svh"

class alk_tests;
  alk_env env;
  int num_ports;
  string name;

  function new(alk_env env);
    this.env = env;
    num_ports = env.num_ports;
  endfunction

  function int other_port(int p);
    int q = $urandom_range(num_ports - 2, 0);
    return (q >= p) ? q + 1 : q;
  endfunction

  function void set_idle(int low, int high);
    foreach (env.rx[p]) begin
      env.rx[p].idle_min = low;
      env.rx[p].idle_max = high;
    end
  endfunction

  task run(string test_name, output int errors);
    int frames;
    int total;
    name = test_name;
    errors = 0;
    if (!$value$plusargs("frames=%d", frames)) frames = 0;
    if ($test$plusargs("partner_worst")) foreach (env.rx[p]) env.rx[p].answer_at_worst = 1;
    case (name)
      "unicast": unicast(frames > 0 ? frames : 40);
      "learning": learning(frames > 0 ? frames : 40);
      "flooding": flooding(frames > 0 ? frames : 30);
      "errors": frame_errors(frames > 0 ? frames : 40);
      "line_rate": line_rate(frames > 0 ? frames : 300);
      "congestion": congestion(frames > 0 ? frames : 90);
      "learn_storm": learn_storm(frames > 0 ? frames : 150);
      "egress_pause": egress_pause(frames > 0 ? frames : 6);
      "vlan": vlan(frames > 0 ? frames : 40);
      "pfc": pfc(frames > 0 ? frames : 1200);
      "aging": aging(frames > 0 ? frames : 30);
      "stress": stress(frames > 0 ? frames : 80);
      "reset_leak": reset_leak(frames > 0 ? frames : 90);
      "preempt_toggle": preempt_toggle(frames > 0 ? frames : 10);
      "ptp_timestamps": ptp_timestamps(frames > 0 ? frames : 12);
      "static_link_local": static_link_local(frames > 0 ? frames : 30);
      "registers": registers();
      "hotspot": hotspot(frames > 0 ? frames : 40);
      "flood15_lossless": flood15_lossless(frames > 0 ? frames : 300);
      "reset_core": reset_core();
      "reset_mac": reset_mac();
      "class_lanes": class_lanes(frames > 0 ? frames : 6);
      "reset_keeps_config": reset_keeps_config(frames > 0 ? frames : 6);
      "runt_storm": runt_storm(frames > 0 ? frames : 12);
      default: begin
        if (alk_psfp_tests::known(name)) begin
          alk_psfp_tests psfp = new(env);
          psfp.run(name, frames);
        end else if (alk_sched_tests::known(name)) begin
          alk_sched_tests sched = new(env);
          sched.run(name, frames);
        end else if (alk_gate_pfc_tests::known(name)) begin
          alk_gate_pfc_tests gates = new(env);
          gates.run(name, frames);
        end else if (alk_gate_fit_tests::known(name)) begin
          alk_gate_fit_tests fit = new(env);
          fit.run(name, frames);
        end else if (alk_counter_tests::known(name)) begin
          alk_counter_tests counters = new(env);
          counters.run(name, frames);
        end else if (alk_step_tests::known(name)) begin
          alk_step_tests steps = new(env);
          steps.run(name, frames);
        end else if (alk_step_full_tests::known(name)) begin
          alk_step_full_tests full = new(env);
          full.run(name, frames);
        end else if (alk_reset_tests::known(name)) begin
          alk_reset_tests resets = new(env);
          resets.run(name, frames);
        end else if (alk_tx_tests::known(name)) begin
          alk_tx_tests tx = new(env);
          tx.run(name, frames);
        end else if (alk_burst_tests::known(name)) begin
          alk_burst_tests bursts = new(env);
          bursts.run(name, frames);
        end else if (alk_collide_tests::known(name)) begin
          alk_collide_tests collide = new(env);
          collide.run(name, frames);
        end else if (alk_collide_psfp_tests::known(name)) begin
          alk_collide_psfp_tests collide = new(env);
          collide.run(name, frames);
        end else if (alk_timeset_tests::known(name)) begin
          alk_timeset_tests timeset = new(env);
          timeset.run(name, frames);
        end else if (alk_meet_tests::known(name)) begin
          alk_meet_tests meet = new(env);
          meet.run(name, frames);
        end else if (alk_meet_psfp_tests::known(name)) begin
          alk_meet_psfp_tests meet = new(env);
          meet.run(name, frames);
        end else if (alk_meet2_tests::known(name)) begin
          alk_meet2_tests meet = new(env);
          meet.run(name, frames);
        end else if (alk_meet3_tests::known(name)) begin
          alk_meet3_tests meet = new(env);
          meet.run(name, frames);
        end else if (alk_review_tests::known(name)) begin
          alk_review_tests review = new(env);
          review.run(name, frames);
        end else if (alk_review_psfp_tests::known(name)) begin
          alk_review_psfp_tests review = new(env);
          review.run(name, frames);
        end else if (alk_reset_count_tests::known(name)) begin
          alk_reset_count_tests counting = new(env);
          counting.run(name, frames);
        end else if (alk_reset_offer_tests::known(name)) begin
          alk_reset_offer_tests offer = new(env);
          offer.run(name, frames);
        end else if (alk_strobe_tests::known(name)) begin
          alk_strobe_tests strobes = new(env);
          strobes.run(name, frames);
        end else begin
          $error("unknown test %s", name);
          errors++;
          return;
        end
      end
    endcase
    env.finish(name, total);
    errors += total;
  endtask

  // random unicast between taught stations, a few to the sender's own port
  task unicast(int frames);
    env.teach(2);
    set_idle(40, 200);
    for (int i = 0; i < frames; i++) begin
      for (int p = 0; p < num_ports; p++) begin
        int dst = ($urandom_range(19, 0) == 0) ? p : other_port(p);
        env.rx[p].send(env.make_random(p, env.station(dst, $urandom_range(1, 0)),
                                       env.station(p, $urandom_range(1, 0))));
      end
    end
    env.drain();
  endtask

  // Stations are learned from the traffic itself. Station 0 of port 0 later moves to port 1.
  task learning(int frames);
    set_idle(100, 300);
    for (int i = 0; i < frames; i++) begin
      for (int p = 0; p < num_ports; p++) begin
        int dst = other_port(p);
        env.rx[p].send(env.make_random(p, env.station(dst, $urandom_range(2, 0)),
                                       env.station(p, $urandom_range(2, 0))));
      end
    end
    env.drain();
    env.rx[1].send(env.make(1, 48'hFFFFFFFFFFFF, env.station(0, 0), 64));
    env.drain(3000.0);
    for (int i = 0; i < frames / 4; i++) begin
      for (int p = 0; p < num_ports; p++) begin
        if (p == 1) continue;
        env.rx[p].send(env.make_random(p, env.station(0, 0), env.station(p, 1)));
      end
    end
    env.drain();
  endtask

  // broadcast, multicast and unknown unicast
  task flooding(int frames);
    set_idle(300, 600);
    for (int i = 0; i < frames; i++) begin
      for (int p = 0; p < num_ports; p++) begin
        bit [47:0] da;
        case ($urandom_range(2, 0))
          0: da = 48'hFFFFFFFFFFFF;
          1: da = {24'h01005E, 1'b0, 23'($urandom)};
          default: da = {8'h02, 8'hEE, 32'($urandom)};
        endcase
        env.rx[p].send(env.make_random(p, da, env.station(p, 0)));
      end
    end
    env.drain();
  endtask

  // Three more VLANs with partial membership, one without learning, and port 3 defaulting to
  // that one. Frames use these VIDs, VLAN 1 and an unknown VID.
  task vlan(int frames);
    int vids[6] = '{0, 1, 10, 20, 30, 40};
    bit [15:0] all = env.model.all_ports();
    env.vlan_write(10, 1, 16'h0007 & all, 1);
    env.vlan_write(20, 1, 16'h000E & all, 0);
    env.vlan_write(30, 1, 16'h0001, 1);
    env.axil.write_ok(env.port_reg(3, ALK_REG_PORT_VLAN), 32'd20);
    env.model.default_vid[3] = 20;
    env.teach(1);
    set_idle(150, 400);
    for (int i = 0; i < frames; i++) begin
      for (int p = 0; p < num_ports; p++) begin
        alk_frame f;
        int vid = vids[$urandom_range(5, 0)];
        bit [47:0] da = ($urandom_range(3, 0) == 0) ? 48'hFFFFFFFFFFFF : env.station(other_port(p), 0);
        if (vid == 0) f = env.make(p, da, env.station(p, 0), env.random_len());
        else f = env.make(p, da, env.station(p, 0), env.random_len(), 1, vid, $urandom_range(7, 0));
        env.rx[p].send(f);
      end
    end
    env.drain();
  endtask

  // Static unicast and multicast entries, the link-local trap to the management mask, a learn
  // that must not move a static entry, and the delete of a static entry.
  task static_link_local(int frames);
    bit [47:0] fixed = 48'h025A00000001;
    bit [47:0] group = 48'h01005E000001;
    env.axil.write_ok(ALK_REG_MGMT_MASK, 32'h8);
    env.model.mgmt_mask = 16'h0008;
    env.mac_insert(fixed, 1, 16'h000A);
    env.mac_insert(group, 1, 16'h0005);
    env.teach(1);
    set_idle(150, 400);
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < frames; i++) begin
        for (int p = 0; p < num_ports; p++) begin
          bit [47:0] da;
          bit [47:0] sa = env.station(p, 0);
          case ($urandom_range(5, 0))
            0: da = fixed;
            1: da = group;
            2: da = 48'h0180C200000E;
            3: da = 48'h0180C2000003;
            4: da = env.station(other_port(p), 0);
            default: begin
              da = env.station(other_port(p), 0);
              if (p == 2) sa = fixed;
            end
          endcase
          env.rx[p].send(env.make_random(p, da, sa));
        end
      end
      env.drain();
      if (round == 0) env.mac_delete(fixed, 1);
    end
  endtask

  // Errored, runt and over-length frames mixed with good ones. The errored frames carry a new
  // source address each, so a later frame to that address must still flood.
  task frame_errors(int frames);
    env.teach(1);
    set_idle(60, 200);
    for (int i = 0; i < frames; i++) begin
      for (int p = 0; p < num_ports; p++) begin
        alk_frame f;
        int dst = other_port(p);
        int kind = $urandom_range(9, 0);
        bit [47:0] da = env.station(dst, 0);
        bit [47:0] sa = env.station(p, 0);
        case (kind)
          0, 1: begin
            f = env.make(p, da, env.station(p, 16 + i), $urandom_range(1518, 64));
            f.mac_error = 1;
          end
          2: f = env.make(p, da, sa, $urandom_range(63, 1));
          3: f = env.make(p, da, env.station(p, 200 + i % 40), $urandom_range(2047, 2001));
          4: f = env.make(p, da, sa, $urandom_range(2000, 1519));
          5: f = env.make(p, da, sa, ($urandom_range(1, 0) == 1) ? 2000 : 64);
          default: f = env.make_random(p, da, sa);
        endcase
        env.rx[p].send(f);
      end
    end
    env.drain();

    // addresses only seen in bad frames are still unknown
    for (int i = 0; i < 8; i++) begin
      int p = i % num_ports;
      int q = other_port(p);
      env.rx[q].send(env.make(q, env.station(p, 16 + i), env.station(q, 0), 64));
    end
    env.drain();
  endtask

  // 64 byte frames at line rate on every port. Each round sends one frame to every output, so
  // every output is offered exactly line rate.
  task line_rate(int rounds);
    realtime begin_time;
    realtime end_time;
    int perm[16];
    real worst;
    real sum;

    env.teach(1);
    set_idle(0, 0);
    for (int r = 0; r < rounds; r++) begin
      random_derangement(perm);
      for (int p = 0; p < num_ports; p++)
        env.rx[p].send(env.make(p, env.station(perm[p], 0), env.station(p, 0), 64));
    end

    // measure from 3 us after the start until 1 us before the last frame leaves the MACs
    begin_time = $realtime + 3000.0;
    end_time = begin_time + rounds * 67.2 - 4000.0;
    foreach (env.tx[p]) begin
      env.tx[p].window_start = begin_time;
      env.tx[p].window_end = end_time;
      env.tx[p].line_bytes = 0;
    end
    env.drain();

    worst = 1.0;
    sum = 0.0;
    foreach (env.tx[p]) begin
      real capacity = 8.0 * (end_time - begin_time) / env.mac_period[p];
      real used = env.tx[p].line_bytes / capacity;
      $display("port %0d egress utilization %.4f", p, used);
      if (used < worst) worst = used;
      sum += used;
    end
    $display("egress utilization: worst %.4f, mean %.4f", worst, sum / num_ports);
    if (worst < 0.99) begin
      $error("egress utilization %.4f below 0.99", worst);
      env.errors++;
    end
  endtask

  // Every 64 byte frame at line rate carries a new source address, all in one bank of the MAC
  // table. Learns may be dropped during the storm, but lookups keep full rate, and a second frame
  // from each station teaches it for certain.
  task learn_storm(int rounds);
    int perm[16];
    realtime storm_begin;
    make_storm_stations(rounds);
    env.teach(1);
    set_idle(0, 0);
    storm_begin = $realtime;
    for (int r = 0; r < rounds; r++) begin
      random_derangement(perm);
      for (int p = 0; p < num_ports; p++)
        env.rx[p].send(env.make(p, env.station(perm[p], 0), storm_station(p, r), 64));
    end
    env.drain();
    env.model.learn_drops_allowed = 1;
    env.model.storm_start.push_back(storm_begin);
    env.model.storm_end.push_back($realtime);

    report_learning("after the storm");

    // each station speaks again, slowly
    set_idle(20, 40);
    for (int r = 0; r < rounds; r++)
      for (int p = 0; p < num_ports; p++)
        env.rx[p].send(env.make(p, env.station(other_port(p), 0), storm_station(p, r), 64));
    env.drain();

    report_learning("after the second round");

    // and is then reached by unicast
    for (int r = 0; r < rounds; r++)
      for (int p = 0; p < num_ports; p++) begin
        int q = other_port(p);
        env.rx[q].send(env.make(q, storm_station(p, r), env.station(q, 0), 64));
      end
    env.drain();
  endtask

  task report_learning(string when);
    bit [31:0] learned;
    bit [31:0] dropped;
    env.axil.read_ok(ALK_REG_CNT_LEARN, learned);
    env.axil.read_ok(ALK_REG_CNT_LEARN_DROPS, dropped);
    $display("learning %s: %0d learned, %0d learns dropped", when, learned, dropped);
  endtask

  // Storm addresses: keys {VID 1, MAC} in MAC table bank 0 by the table's hash (the key folded
  // onto 11 bits, the top bit naming the bank), spread so that no set gets more than three, which
  // leaves a way for the taught stations.
  bit [47:0] storm_mac[int];

  function void make_storm_stations(int rounds);
    int set_count[int];
    for (int r = 0; r < rounds; r++) begin
      for (int p = 0; p < num_ports; p++) begin
        bit [31:0] x = (p * 32'h9E3779B1) ^ (r * 32'h85EBCA77) ^ ((p * 7919 + r) * 32'hC2B2AE3D);
        bit found = 0;
        for (int k = 0; k < 256 && !found; k++) begin
          bit [47:0] mac = {8'h02, 8'hB0 ^ 8'(k), x};
          bit [59:0] key = {12'd1, mac};
          bit [10:0] h = key[10:0] ^ key[21:11] ^ key[32:22] ^ key[43:33] ^ key[54:44] ^ {6'b0, key[59:55]};
          if (!h[10] && (!set_count.exists(h[9:0]) || set_count[h[9:0]] < 3)) begin
            set_count[h[9:0]] = set_count.exists(h[9:0]) ? set_count[h[9:0]] + 1 : 1;
            storm_mac[r * 256 + p] = mac;
            found = 1;
          end
        end
        if (!found) $fatal(1, "no bank 0 address for port %0d round %0d", p, r);
      end
    end
  endfunction

  function bit [47:0] storm_station(int port, int round);
    return storm_mac[round * 256 + port];
  endfunction

  function void random_derangement(ref int perm[16]);
    bit ok;
    do begin
      for (int p = 0; p < num_ports; p++) perm[p] = p;
      for (int p = num_ports - 1; p > 0; p--) begin
        int k = $urandom_range(p, 0);
        int t = perm[p];
        perm[p] = perm[k];
        perm[k] = t;
      end
      ok = 1;
      for (int p = 0; p < num_ports; p++) if (perm[p] == p) ok = 0;
    end while (!ok);
  endfunction

  // Output 2 is stopped and input 0 sends it spaced frames of class 0, some drop eligible.
  // Each frame settles before the next is checked, so the output buffer fill and the input
  // buffer admission rules give the exact set of drops. Output 2 then resumes.
  task congestion(int frames);
    int dropped;
    env.teach(1);
    congestion_round(frames, 2, dropped);
  endtask

  task congestion_round(int frames, int out_port, output int dropped);
    int cells_ibuf;
    int reserved;
    bit stuck;
    alk_frame sent[$];
    env.tx[out_port].stopped = 1;
    env.core_cycles(1000);
    env.rx[0].idle_min = 150;
    env.rx[0].idle_max = 250;
    for (int i = 0; i < frames; i++) begin
      alk_frame f;
      int len = $urandom_range(1518, 64);
      if ($urandom_range(9, 0) < 3) begin
        f = env.make(0, env.station(out_port, 0), env.station(0, 0), len, 1, 1, 0);
        f.dei = 1;
        f.build(len);
      end else begin
        f = env.make(0, env.station(out_port, 0), env.station(0, 0), len);
      end
      sent.push_back(f);
      env.rx[0].send(f);
    end
    while (env.rx_busy()) env.core_cycles(64);
    env.core_cycles(4000);

    // class 0 alone: min 32, max 1024, DE limit 768, VOQ limit (1024 - C) >> 1, and an output
    // buffer whose class 0 takes a first cell while it reserves at most 256 cells
    cells_ibuf = 0;
    reserved = 0;
    dropped = 0;
    stuck = 0;
    foreach (sent[i]) begin
      int n = (sent[i].len() + 63) / 64;
      bit drop;
      drop = (cells_ibuf + n > 32) &&
             ((cells_ibuf + n > 1024) || (sent[i].dei && cells_ibuf + n > 768) ||
              (cells_ibuf + n > ((1024 - cells_ibuf) >> 1)));
      if ($test$plusargs("verbose"))
        $display("congestion frame %0d: %0d cells, de %0b", sent[i].id, n, sent[i].dei);
      if (drop) begin
        env.model.ibuf_drop[sent[i].id] = 1;
        dropped++;
      end else if (!stuck && reserved <= 256) begin
        reserved += n;
      end else begin
        stuck = 1;
        cells_ibuf += n;
      end
    end
    $display("congestion: %0d frames, %0d cells held by the input buffer, %0d dropped by the model",
             frames, cells_ibuf, dropped);
    if (dropped == 0) begin
      $error("congestion: the stimulus reached no drop");
      env.errors++;
    end
    if ($test$plusargs("verbose")) $display("output %0d resumes at %.1f ns", out_port, $realtime);
    env.tx[out_port].stopped = 0;
    env.drain();
  endtask

  // Output 2 is stopped with a full output buffer when its MAC domain is reset, which discards
  // the queued frames. Then the exact congestion round runs into ports 1 and 2, so a cell lost in
  // either buffer shows as a wrong drop.
  task reset_leak(int frames);
    alk_frame sent[$];
    int captured;
    int missing = 0;
    int dropped;
    env.check_counters = 0;
    env.model.drain_max = 400000.0;
    env.teach(1);
    env.tx[2].stopped = 1;
    env.rx[0].idle_min = 150;
    env.rx[0].idle_max = 250;
    for (int i = 0; i < 30; i++) begin
      alk_frame f = env.make(0, env.station(2, 0), env.station(0, 0), $urandom_range(1518, 64));
      sent.push_back(f);
      env.rx[0].send(f);
    end
    while (env.rx_busy()) env.core_cycles(64);
    env.core_cycles(4000);
    captured = env.tx[2].frames.size();
    env.mac_reset(2, 12);
    env.tx[2].stopped = 0;

    // the port sends again only once its replica has locked
    env.drain(40000.0);
    if (env.tx[2].frames.size() > captured)
      $display("port 2 sent again %.1f us after its reset ended",
               (env.tx[2].frames[captured].first_time - env.rx[2].reset_end) / 1000.0);
    foreach (sent[i]) begin
      bit seen = 0;
      foreach (env.tx[2].frames[k]) if (alk_frame::tag_of(env.tx[2].frames[k].data) == sent[i].id) seen = 1;
      if (!seen) missing++;
    end
    begin
      int reserved = 0;
      int held = 0;
      foreach (sent[i]) begin
        if (reserved <= 256) reserved += (sent[i].len() + 63) / 64;
        else held++;
      end
      $display("full output buffer reset: %0d of %0d frames discarded, %0d in the input buffer",
               missing, sent.size(), held);
    end
    env.expect_register(env.counter_reg(2, ALK_REG_CNT_OBUF_DISCARDS), missing, "port 2 discards");
    if (missing == 0 || missing == sent.size()) begin
      $error("the reset discarded %0d of %0d frames, so it did not meet a full output buffer", missing,
             sent.size());
      env.errors++;
    end

    // the same round into port 2 and then into port 1, which tells an output buffer leak from an
    // input buffer one
    for (int out_port = 2; out_port >= 1; out_port--) begin
      env.axil.write_ok(ALK_REG_COUNTER_CTRL, 1);
      congestion_round(frames, out_port, dropped);
      env.expect_register(env.counter_reg(0, ALK_REG_CNT_IBUF_DROPS), dropped,
                          $sformatf("port 0 input buffer drops towards port %0d", out_port));
    end
    begin
      int late = 0;
      foreach (sent[i])
        foreach (env.tx[2].frames[k])
          if (alk_frame::tag_of(env.tx[2].frames[k].data) == sent[i].id) begin
            late++;
            if ($test$plusargs("verbose"))
              $display("frame %0d from before the reset left port 2 at %.1f ns", sent[i].id,
                       env.tx[2].frames[k].first_time);
          end
      $display("frames from before the reset that left port 2: %0d", late);
    end
  endtask

  // Output 2 stops accepting while a modest backlog builds up for it, then resumes. Nothing
  // may be lost, because the backlog fits the output buffer.
  task egress_pause(int frames);
    int sent_before;
    env.teach(1);
    set_idle(100, 300);
    env.tx[2].stopped = 1;
    sent_before = env.tx[2].frames.size();
    for (int i = 0; i < frames; i++)
      for (int p = 0; p < num_ports; p++) begin
        int dst = (p == 2) ? other_port(p) : 2;
        env.rx[p].send(env.make_random(p, env.station(dst, 0), env.station(p, 0)));
      end
    while (env.rx_busy()) env.core_cycles(64);
    env.core_cycles(8000);
    if (env.tx[2].frames.size() != sent_before) begin
      $error("port 2 sent %0d frames while stopped", env.tx[2].frames.size() - sent_before);
      env.errors++;
    end
    env.tx[2].stopped = 0;
    env.drain();
  endtask

  // Port 0 floods 64 byte frames of lossless class 3 at line rate while outputs 2 and 3 are
  // stopped. Each held frame takes one cell and two descriptors, and the cell XOFF level is
  // raised so that the descriptors must assert PFC. No lossless frame may be lost. Then the
  // same flood in lossy class 0 may lose whole frames, each counted.
  task pfc(int frames);
    alk_frame f;
    int sent;
    env.axil.write_ok(ALK_REG_LOSSLESS_MASK, 32'h08);
    env.model.lossless_mask = 8'h08;
    env.axil.write_ok(ALK_REG_CLASS_CELL_PFC + 3 * ALK_REG_CLASS_STRIDE, {5'd0, 11'd900, 5'd0, 11'd1000});
    env.teach(1);
    env.tx[2].stopped = 1;
    env.tx[3].stopped = 1;
    set_idle(0, 0);
    // pfc_req is all ones while the port is held in reset, so only the requests of the flood count
    env.rx[0].pause_seen = 0;
    for (int i = 0; i < frames; i++)
      env.rx[0].send(env.make(0, 48'hFFFFFFFFFFFF, env.station(0, 0), 64, 1, 1, 3));
    while (env.rx[0].busy() && env.rx[0].pause_seen == 0) env.core_cycles(64);
    env.core_cycles(8000);
    if (env.rx[0].pause_seen != 8'h08) begin
      $error("pfc: port 0 requested pause for classes %02h, expected 08", env.rx[0].pause_seen);
      env.errors++;
    end
    // Each output buffer takes frames while class 3 reserves at most 256 cells, so 257 frames
    // leave the input buffer. XOFF then fires at 224 descriptors, two per held frame. After it the
    // partner may still start the 119 frames of the headroom of 64-byte frames (Lossless flow control).
    sent = frames - env.rx[0].pending.size();
    $display("pfc: pause after %0d of %0d frames, XOFF expected at frame %0d, partner answered within %0d cycles",
             sent, frames, 257 + 112, env.rx[0].worst_answer);
    if (sent < 257 + 112 - 4 || sent > 257 + 112 + 119) begin
      $error("pfc: the partner stopped after %0d frames", sent);
      env.errors++;
    end
    env.tx[2].stopped = 0;
    env.tx[3].stopped = 0;
    env.drain();

    env.tx[2].stopped = 1;
    env.tx[3].stopped = 1;
    for (int i = 0; i < frames * 2 / 3; i++) begin
      f = env.make(0, 48'hFFFFFFFFFFFF, env.station(0, 0), 64);
      env.model.whole_drop_allowed[f.id] = 1;
      env.rx[0].send(f);
    end
    while (env.rx_busy()) env.core_cycles(64);
    env.core_cycles(4000);
    env.tx[2].stopped = 0;
    env.tx[3].stopped = 0;
    env.drain();
  endtask

  // PTP event messages over Ethernet and over IPv4/UDP at the nominal rate and at plus and minus
  // 200 ppm. Every receive and transmit time stamp is compared with the ideal clock at the first
  // accepted beat.
  task ptp_timestamps(int frames);
    real rates[3] = '{0.0, 200.0, -200.0};
    real worst_rx = 0.0;
    real worst_tx = 0.0;
    int checked_rx = 0;
    int checked_tx = 0;
    bit [31:0] overflow;
    alk_frame ptp_frames[$];
    env.teach(1);
    set_idle(60, 200);
    fork
      env.poll_timestamps();
    join_none
    foreach (rates[r]) begin
      if (rates[r] != 0.0) begin
        env.set_rate(rates[r]);
        env.core_cycles(16000);
      end
      for (int i = 0; i < frames; i++)
        for (int p = 0; p < num_ports; p++) begin
          alk_frame f;
          if ($urandom_range(1, 0) == 1) begin
            f = new();
            f.src = p;
            f.da = env.station(other_port(p), 0);
            f.sa = env.station(p, 0);
            f.ntags = $urandom_range(1, 0);
            f.vid = 1;
            f.ptp = 1;
            f.ptp_ipv4 = $urandom_range(1, 0);
            f.msgtype = $urandom_range(3, 0);
            f.seqid = f.id[15:0];
            f.build($urandom_range(300, 96));
            ptp_frames.push_back(f);
          end else begin
            f = env.make_random(p, env.station(other_port(p), 0), env.station(p, 0));
            f.ptp = 0;
            f.build(f.len());
          end
          env.rx[p].send(f);
        end
      env.drain();
    end
    env.ts_polling = 0;
    env.core_cycles(400);
    env.pop_timestamps();

    // receive stamps
    foreach (ptp_frames[i]) begin
      alk_frame f = ptp_frames[i];
      alk_ts_record r = find_record(f.src, 0, f.seqid);
      real error;
      if (r == null) begin
        $error("no receive time stamp for %s", f.describe());
        env.errors++;
        continue;
      end
      if (r.msgtype != f.msgtype) begin
        $error("receive time stamp of %s has message type %0d", f.describe(), r.msgtype);
        env.errors++;
      end
      error = r.time_ns - f.start_ptp;
      if ($test$plusargs("verbose")) $display("rx port %0d at %.1f: error %.3f", f.src, f.start_time, error);
      if (error < 0) error = -error;
      if (error > worst_rx) worst_rx = error;
      checked_rx++;
    end

    // transmit stamps, one per copy
    foreach (env.tx[q]) foreach (env.tx[q].frames[i]) begin
      alk_capture c = env.tx[q].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      alk_frame f = null;
      alk_ts_record r;
      real error;
      foreach (ptp_frames[k]) if (ptp_frames[k].id == id) f = ptp_frames[k];
      if (f == null) continue;
      r = find_record(q, 1, f.seqid);
      if (r == null) begin
        $error("no transmit time stamp on port %0d for %s", q, f.describe());
        env.errors++;
        continue;
      end
      error = r.time_ns - c.first_ptp;
      if ($test$plusargs("verbose")) $display("tx port %0d at %.1f: error %.3f", q, c.first_time, error);
      if (error < 0) error = -error;
      if (error > worst_tx) worst_tx = error;
      checked_tx++;
    end

    foreach (env.ts_records[i])
      if (!env.ts_records[i].used) begin
        $error("time stamp of port %0d direction %0d sequence %0d matches no frame",
               env.ts_records[i].port, env.ts_records[i].dir, env.ts_records[i].seqid);
        env.errors++;
      end
    env.axil.read_ok(ALK_REG_TS_OVERFLOW, overflow);
    if (overflow != 0) begin
      $error("time stamp FIFO overflow %08h", overflow);
      env.errors++;
    end
    $display("time stamps: %0d receive, worst %.3f ns, %0d transmit, worst %.3f ns, limit 1.875 ns",
             checked_rx, worst_rx, checked_tx, worst_tx);
    if (worst_rx > 1.875 || worst_tx > 1.875) begin
      $error("time stamp error above 1.875 ns");
      env.errors++;
    end
    if (checked_rx == 0 || checked_tx == 0) begin
      $error("no time stamp was checked");
      env.errors++;
    end
  endtask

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

  // With a 16,384 cycle aging period an entry goes between 30.7 us and 61.4 us after its last
  // use. Station 0 of every port keeps talking every 4 us, station 1 falls silent after it is
  // taught, so only station 1 ages and frames to it flood again.
  task aging(int rounds);
    env.axil.write_ok(ALK_REG_AGE_PERIOD, 16384);
    env.model.set_age_period(16384, 1, $realtime);
    env.teach(2);
    set_idle(0, 0);
    for (int r = 0; r < rounds; r++) begin
      for (int p = 0; p < num_ports; p++)
        env.rx[p].send(env.make(p, env.station(other_port(p), 0), env.station(p, 0), 64));
      env.core_cycles(2133);
    end
    env.drain();
    for (int p = 0; p < num_ports; p++) begin
      int q = other_port(p);
      env.rx[q].send(env.make(q, env.station(p, 1), env.station(q, 0), 64));
      env.rx[q].send(env.make(q, env.station(p, 0), env.station(q, 0), 64));
    end
    env.drain();
    env.expect_register(ALK_REG_CNT_AGE, num_ports, "aged entries");
  endtask

  // Three inputs load port 1 with all classes while its preemption setting and mask change every
  // 8 us. Order within each class is checked by the scoreboard across both channels. A class
  // moves only once its frames in flight are done, so a frame received 1 us or more after a
  // change must leave on the channel of that setting or of a later one in force before it starts.
  task preempt_toggle(int changes);
    realtime change_time[$];
    bit [9:0] change_cfg[$];
    alk_frame by_id[int unsigned];
    int wrong = 0;
    int checked = 0;
    int preempted = 0;
    env.teach(1);
    env.tx[1].preempt_enable = 1;
    for (int p = 0; p < num_ports; p++) begin
      env.rx[p].idle_min = 150;
      env.rx[p].idle_max = 300;
    end
    for (int i = 0; i < changes * 8; i++)
      for (int p = 0; p < num_ports; p++)
        if (p != 1) begin
          alk_frame f = env.make(p, env.station(1, 0), env.station(p, 0), env.random_len(), 1, 1,
                                 $urandom_range(7, 0));
          env.rx[p].send(f);
          by_id[f.id] = f;
        end
    for (int i = 0; i < changes; i++) begin
      bit [9:0] cfg;
      env.core_cycles(4267);
      cfg = (i % 2 == 0) ? {1'b1, 8'($urandom), 1'b1} : 10'h200;
      env.axil.write_ok(env.port_reg(1, ALK_REG_PORT_MAC_CFG), cfg);
      change_time.push_back($realtime);
      change_cfg.push_back(cfg);
    end
    env.drain();

    foreach (env.tx[1].frames[i]) begin
      alk_capture c = env.tx[1].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      int first = -1;
      int cls;
      bit allowed = 0;
      if (c.fragments > 1) preempted++;
      if (!by_id.exists(id)) continue;
      foreach (change_time[j]) if (change_time[j] + 1000.0 <= by_id[id].start_time) first = j;
      if (first < 0) continue;
      cls = by_id[id].pcp;
      for (int j = first; j < change_time.size() && change_time[j] <= c.first_time; j++)
        if (c.channel == ((change_cfg[j][0] && change_cfg[j][1 + cls]) ? 1 : 0)) allowed = 1;
      checked++;
      if (!allowed) begin
        wrong++;
        $display("class %0d frame on channel %0d at %.1f ns, received %.1f ns after setting %03h", cls,
                 c.channel, c.first_time, by_id[id].start_time - change_time[first], change_cfg[first]);
      end
    end
    $display("preemption: %0d changes, %0d frames checked for their channel, %0d preempted", changes,
             checked, preempted);
    if (wrong != 0 || checked == 0) begin
      $error("preemption: %0d of %0d frames on the wrong channel", wrong, checked);
      env.errors++;
    end
  endtask

  // Every port near line rate with unicast, floods, errors and runts in all classes. Floods
  // overload the outputs, so the input buffers may drop frames, but only whole and counted.
  task stress(int frames);
    env.teach(2);
    set_idle(0, 40);
    for (int i = 0; i < frames; i++)
      for (int p = 0; p < num_ports; p++) begin
        alk_frame f;
        int kind = $urandom_range(19, 0);
        bit [47:0] sa = env.station(p, $urandom_range(1, 0));
        if (kind < 14) f = env.make_random(p, env.station(other_port(p), $urandom_range(1, 0)), sa);
        else if (kind < 16) f = env.make_random(p, 48'hFFFFFFFFFFFF, sa);
        else if (kind < 17) f = env.make_random(p, {8'h02, 8'hEE, 32'($urandom)}, sa);
        else if (kind < 18) begin
          f = env.make_random(p, env.station(other_port(p), 0), sa);
          f.mac_error = 1;
        end else if (kind < 19) f = env.make(p, env.station(other_port(p), 0), sa, $urandom_range(63, 1));
        else f = env.make(p, env.station(other_port(p), 0), sa, $urandom_range(2000, 1519));
        env.model.whole_drop_allowed[f.id] = 1;
        env.rx[p].send(f);
      end
    env.drain();
  endtask

  // Reset values, byte strobes, read-only and unmapped addresses, and a write and a read of one
  // register that meet, whose read must return the old value up to the cycle of the later write
  // handshake and the new one after it.
  task registers();
    bit [31:0] data;
    bit [1:0] resp;
    int write_cycle;
    int read_cycle;
    int old_seen = 0;
    int new_seen = 0;
    bit [31:0] old_value;
    env.expect_register(ALK_REG_ID, ALK_ID_VALUE, "ID");
    env.expect_register(ALK_REG_VERSION, {16'h0001, 8'd8, 8'(num_ports)}, "VERSION");
    env.expect_register(ALK_REG_CTRL, 32'h1, "CTRL");
    env.expect_register(ALK_REG_SCRATCH, 32'h0, "SCRATCH");
    env.expect_register(ALK_REG_AGE_PERIOD, 32'h04A81800, "AGE_PERIOD");
    env.expect_register(ALK_REG_MGMT_MASK, 32'h0, "MGMT_MASK");
    env.expect_register(ALK_REG_LOSSLESS_MASK, 32'h0, "LOSSLESS_MASK");
    env.expect_register(ALK_REG_IBUF_SHARED, 32'h00010300, "IBUF_SHARED");
    env.expect_register(ALK_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    env.expect_register(ALK_REG_TIME_INCR_FRAC, 32'hE0000000, "TIME_INCR_FRAC");
    env.expect_register(ALK_REG_TIME_INCR_NS, 32'h1, "TIME_INCR_NS");
    for (int p = 0; p < num_ports; p++) begin
      env.expect_register(env.port_reg(p, ALK_REG_PORT_VLAN), 32'h1, $sformatf("PORT_VLAN %0d", p));
      env.expect_register(env.port_reg(p, ALK_REG_PORT_MAX_LEN), 32'd2000, $sformatf("PORT_MAX_LEN %0d", p));
      env.expect_register(env.port_reg(p, ALK_REG_PORT_PCP_MAP), 32'h00FAC688,
                          $sformatf("PORT_PCP_MAP %0d", p));
      env.expect_register(env.port_reg(p, ALK_REG_PORT_MAC_CFG), 32'h200, $sformatf("PORT_MAC_CFG %0d", p));
    end
    for (int c = 0; c < 8; c++) begin
      bit [15:0] base = ALK_REG_CLASS_STRIDE * c;
      env.expect_register(ALK_REG_CLASS_CELLS + base, 32'h04000020, $sformatf("CLASS_CELLS %0d", c));
      env.expect_register(ALK_REG_CLASS_CELL_PFC + base, 32'h00800100, $sformatf("CLASS_CELL_PFC %0d", c));
      env.expect_register(ALK_REG_CLASS_DESCS + base, 32'h08000040, $sformatf("CLASS_DESCS %0d", c));
      env.expect_register(ALK_REG_CLASS_DESC_PFC + base, 32'h006000E0, $sformatf("CLASS_DESC_PFC %0d", c));
      env.expect_register(ALK_REG_OBUF_MIN + 4 * c, 32'h20, $sformatf("OBUF_MIN %0d", c));
    end

    // byte strobes
    env.axil.write_ok(ALK_REG_SCRATCH, 32'hA5A5A5A5);
    env.axil.write(ALK_REG_SCRATCH, 32'h11223344, resp, 4'b0101);
    env.expect_register(ALK_REG_SCRATCH, 32'hA522A544, "SCRATCH after a strobed write");

    // read-only and unmapped addresses
    env.axil.write(ALK_REG_ID, 32'h0, resp);
    if (resp != 0) begin
      $error("write to ID answered %0d", resp);
      env.errors++;
    end
    env.expect_register(ALK_REG_ID, ALK_ID_VALUE, "ID after a write");
    for (int i = 0; i < 3; i++) begin
      bit [15:0] addr = (i == 0) ? 16'h05FC : ((i == 1) ? 16'h1900 : 16'hFFFC);
      env.axil.read(addr, data, resp);
      if (resp != 2 || data != 0) begin
        $error("read of %04h: %08h resp %0d, expected SLVERR and zero", addr, data, resp);
        env.errors++;
      end
      env.axil.write(addr, 32'hFFFFFFFF, resp);
      if (resp != 2) begin
        $error("write of %04h answered %0d, expected SLVERR", addr, resp);
        env.errors++;
      end
    end

    // a write and a read that meet
    old_value = 32'hA522A544;
    for (int i = 0; i < 24; i++) begin
      bit [31:0] value = $urandom;
      env.axil.write_and_read(ALK_REG_SCRATCH, value, $urandom_range(3, 0), data, write_cycle, read_cycle);
      if (data != ((read_cycle <= write_cycle) ? old_value : value)) begin
        $error("SCRATCH read %08h, read address in cycle %0d, write in %0d (old %08h, new %08h)",
               data, read_cycle, write_cycle, old_value, value);
        env.errors++;
      end
      if (read_cycle <= write_cycle) old_seen++;
      else new_seen++;
      old_value = value;
    end
    $display("registers: %0d meeting accesses returned the old value, %0d the new one", old_seen, new_seen);

    env.teach(1);
  endtask

  // Four hotspot outputs, each offered three times line rate in lossless class 3 by the inputs
  // above 3, with the class 3 cell XOFF lowered to 200 cells. Every hot input must request PFC
  // for class 3 and no frame may be lost. Inputs 0 to 3 send light lossy traffic elsewhere.
  task hotspot(int frames);
    int requested = 0;
    env.axil.write_ok(ALK_REG_LOSSLESS_MASK, 32'h08);
    env.model.lossless_mask = 8'h08;
    env.axil.write_ok(ALK_REG_CLASS_CELL_PFC + 3 * ALK_REG_CLASS_STRIDE, {5'd0, 11'd150, 5'd0, 11'd200});
    env.teach(1);
    for (int p = 0; p < num_ports; p++) begin
      env.rx[p].idle_min = (p < 4) ? 200 : 0;
      env.rx[p].idle_max = (p < 4) ? 400 : 0;
      env.rx[p].pause_seen = 0;
    end
    for (int i = 0; i < frames; i++)
      for (int p = 0; p < num_ports; p++) begin
        if (p >= 4)
          env.rx[p].send(env.make(p, env.station(p % 4, 0), env.station(p, 0),
                                  $urandom_range(1518, 512), 1, 1, 3));
        else if (i % 4 == 0)
          env.rx[p].send(env.make_random(p, env.station(4 + $urandom_range(num_ports - 5, 0), 0),
                                         env.station(p, 0)));
      end

    // the hot outputs are never stopped, and each is offered three times its line rate
    begin
      int outputs[$] = '{0, 1, 2, 3};
      realtime begin_time = $realtime + 5000.0;
      while ($realtime < begin_time) env.core_cycles(64);
      measure_utilization(outputs, begin_time, 20000.0, "hotspot");
    end
    env.drain();
    for (int p = 4; p < num_ports; p++) begin
      if (env.rx[p].pause_seen[3]) requested++;
      if (env.rx[p].pause_seen & 8'hF7) begin
        $error("hotspot: port %0d requested pause for classes %02h", p, env.rx[p].pause_seen);
        env.errors++;
      end
    end
    $display("hotspot: %0d of %0d hot inputs requested PFC for class 3", requested, num_ports - 4);
    if (requested != num_ports - 4) begin
      $error("hotspot: not every hot input requested PFC");
      env.errors++;
    end
  endtask

  // egress utilization of the given outputs over a span of the traffic
  task measure_utilization(int outputs[$], realtime begin_time, realtime span, string what);
    real worst = 1.0;
    real sum = 0.0;
    foreach (outputs[i]) begin
      int p = outputs[i];
      env.tx[p].window_start = begin_time;
      env.tx[p].window_end = begin_time + span;
      env.tx[p].line_bytes = 0;
    end
    while ($realtime < begin_time + span) env.core_cycles(64);
    foreach (outputs[i]) begin
      int p = outputs[i];
      real used = env.tx[p].line_bytes / (8.0 * span / env.mac_period[p]);
      $display("%s: port %0d egress utilization %.4f", what, p, used);
      if (used < worst) worst = used;
      sum += used;
    end
    $display("%s: egress utilization of %0d outputs over %.1f us, worst %.4f, mean %.4f", what, outputs.size(),
             span / 1000.0, worst, sum / outputs.size());
  endtask

  // The safe configuration for one lossless class flooded to fifteen outputs: class 3 at the specified
  // default levels, and the lossy classes limited to 469 cells and 21 descriptors together.
  task lossless_flood_config();
    env.axil.write_ok(ALK_REG_CLASS_CELL_PFC + 3 * ALK_REG_CLASS_STRIDE, {5'd0, 11'd128, 5'd0, 11'd256});
    env.axil.write_ok(ALK_REG_CLASS_DESC_PFC + 3 * ALK_REG_CLASS_STRIDE, {4'd0, 12'd96, 4'd0, 12'd224});
    for (int c = 0; c < 8; c++) begin
      if (c == 3) continue;
      env.axil.write_ok(ALK_REG_CLASS_CELLS + c * ALK_REG_CLASS_STRIDE, {5'd0, 11'd67, 5'd0, 11'd0});
      env.axil.write_ok(ALK_REG_CLASS_DESCS + c * ALK_REG_CLASS_STRIDE, {4'd0, 12'd3, 4'd0, 12'd0});
    end
    env.axil.write_ok(ALK_REG_LOSSLESS_MASK, 32'h08);
    env.model.lossless_mask = 8'h08;
  endtask

  // Inputs 1 to 15 broadcast 64-byte frames of lossless class 3 at line rate, so each frame takes one
  // cell and fifteen descriptors and every output is offered fourteen or fifteen times its line rate.
  // The partners answer at their worst. Every input must request PFC for class 3 alone and no frame
  // may be lost.
  task flood15_lossless(int frames);
    int requested = 0;
    int outputs[$];
    realtime begin_time;

    // the broadcast teaching frames would exceed the lowered lossy limits
    env.teach(1);
    lossless_flood_config();
    set_idle(0, 0);
    foreach (env.rx[p]) begin
      env.rx[p].answer_at_worst = 1;
      env.rx[p].pause_seen = 0;
    end
    for (int i = 0; i < frames; i++)
      for (int p = 1; p < num_ports; p++)
        env.rx[p].send(env.make(p, 48'hFFFFFFFFFFFF, env.station(p, 0), 64, 1, 1, 3));

    // no output is stopped, so every output counts as unpaused
    for (int p = 0; p < num_ports; p++) outputs.push_back(p);
    begin_time = $realtime + 5000.0;
    while ($realtime < begin_time) env.core_cycles(64);
    measure_utilization(outputs, begin_time, (num_ports - 2) * frames * 67.2 - 20000.0, "flood15");
    env.drain();

    for (int p = 1; p < num_ports; p++) begin
      if (env.rx[p].pause_seen[3]) requested++;
      if (env.rx[p].pause_seen & 8'hF7) begin
        $error("flood15: port %0d requested pause for classes %02h", p, env.rx[p].pause_seen);
        env.errors++;
      end
    end
    $display("flood15: %0d of %0d inputs requested PFC for class 3, partner answers of %0d cycles, %0d pauses expired",
             requested, num_ports - 1, env.rx[1].worst_answer, env.rx[1].pauses_expired);
    if (requested != num_ports - 1) begin
      $error("flood15: not every input requested PFC");
      env.errors++;
    end
  endtask

  task background(int frames, int idle_low, int idle_high);
    set_idle(idle_low, idle_high);
    for (int i = 0; i < frames; i++)
      for (int p = 0; p < num_ports; p++)
        env.rx[p].send(env.make_random(p, env.station(other_port(p), 0), env.station(p, 0)));
  endtask

  // Core reset in mid-traffic, with a register read issued in the first cycle after it ends.
  task reset_core();
    env.check_counters = 0;
    env.teach(1);
    background(40, 150, 400);
    env.core_cycles(8000);
    env.core_reset(16, 1);
    env.drain();
    env.teach(1);
    background(10, 150, 400);
    env.drain();
  endtask

  // Each MAC domain reset alone in mid-traffic. A frame waits on each port so that it is
  // offered in the first cycle after the reset ends.
  task reset_mac();
    int rx_cuts = 0;
    int tx_cuts = 0;
    env.check_counters = 0;
    env.teach(1);
    for (int p = 0; p < num_ports; p++) begin
      realtime deadline;
      background(12, 40, 120);
      for (int i = 0; i < 6; i++) begin
        int q = other_port(p);
        env.rx[q].send(env.make(q, env.station(p, 0), env.station(q, 0), 1518));
      end
      env.rx[p].send(env.make(p, env.station(other_port(p), 0), env.station(p, 0), 128));

      // reset while a frame is on the wire in both directions, if that comes within 20 us
      deadline = $realtime + 20000.0;
      while (!(env.rx[p].mid_frame && env.tx[p].mid_frame) && $realtime < deadline) env.mac_cycles(p, 1);
      env.mac_reset(p, 12);
    end
    env.drain();
    background(10, 100, 300);
    env.drain();
    foreach (env.rx[p]) begin
      $display("port %0d: ready %0d MAC cycles after reset, %0d frames cut on receive, %0d on transmit",
               p, env.rx[p].worst_ready_wait, env.rx[p].cut_frames, env.tx[p].partial_dropped);
      rx_cuts += env.rx[p].cut_frames;
      tx_cuts += env.tx[p].partial_dropped;
    end
    if (rx_cuts == 0 || tx_cuts == 0) begin
      $error("no MAC reset landed inside a frame in both directions");
      env.errors++;
    end
  endtask
  // A 1518 B frame of class 6 and then a 64 B frame of class 7 enter one port for one output. Every
  // class is its own lane and the scheduler serves the higher class first, so the class 7 frame
  // crosses between the cells of the long frame, completes first and leaves first.
  task class_lanes(int rounds);
    int first_short = 0;
    int src = num_ports - 1;
    int dst = 1;
    env.teach(1);
    for (int r = 0; r < rounds; r++) begin
      alk_frame long_frame = env.make(src, env.station(dst, 0), env.station(src, 0), 1518, 1, 1, 6);
      alk_frame short_frame = env.make(src, env.station(dst, 0), env.station(src, 0), 64, 1, 1, 7);
      int long_at = -1;
      int short_at = -1;
      env.rx[src].idle_min = 0;
      env.rx[src].idle_max = 0;
      env.rx[src].send(long_frame);
      env.rx[src].send(short_frame);
      env.drain();
      foreach (env.tx[dst].frames[k]) begin
        int unsigned id = alk_frame::tag_of(env.tx[dst].frames[k].data);
        if (id == long_frame.id) long_at = k;
        if (id == short_frame.id) short_at = k;
      end
      if (long_at < 0 || short_at < 0) begin
        $error("class lanes: round %0d lost a frame (long at %0d, short at %0d)", r, long_at, short_at);
        env.errors++;
      end else if (short_at < long_at) begin
        first_short++;
      end else begin
        $error("class lanes: round %0d, the class 7 frame left after the class 6 frame it followed", r);
        env.errors++;
      end
    end
    $display("class lanes: class 7 frame left first in %0d of %0d rounds", first_short, rounds);
  endtask

  // Preemption is set up on one port, its MAC domain alone is reset, and the same traffic is sent
  // again. The port must come back with the programmed configuration, so every class keeps its
  // channel, and the register still reads what was written.
  task reset_keeps_config(int frames);
    int dst = 1;
    bit [9:0] cfg = {1'b1, 8'h0F, 1'b1};
    int checked[2] = '{0, 0};
    int wrong = 0;
    env.teach(1);
    env.tx[dst].preempt_enable = 1;
    env.axil.write_ok(env.port_reg(dst, ALK_REG_PORT_MAC_CFG), cfg);
    env.core_cycles(2000);
    for (int round = 0; round < 2; round++) begin
      int start = env.tx[dst].frames.size();
      alk_frame sent[int unsigned];
      if (round == 1) begin
        env.mac_reset(dst, 12);
        env.core_cycles(4000);
        env.expect_register(env.port_reg(dst, ALK_REG_PORT_MAC_CFG), cfg, "MAC configuration after reset");
      end
      for (int i = 0; i < frames; i++)
        for (int p = 0; p < num_ports; p++)
          if (p != dst) begin
            alk_frame f = env.make(p, env.station(dst, 0), env.station(p, 0), env.random_len(), 1, 1,
                                   $urandom_range(7, 0));
            env.rx[p].send(f);
            sent[f.id] = f;
          end

      // after the MAC reset the port sends again only once its replica has locked
      env.drain(round == 1 ? 40000.0 : 5000.0);
      for (int k = start; k < env.tx[dst].frames.size(); k++) begin
        alk_capture c = env.tx[dst].frames[k];
        int unsigned id = alk_frame::tag_of(c.data);
        int expected;
        if (!sent.exists(id)) continue;
        expected = cfg[1 + sent[id].pcp] ? 1 : 0;
        checked[round]++;
        if (c.channel != expected) begin
          wrong++;
          $display("round %0d: class %0d frame on channel %0d, programmed %0d", round, sent[id].pcp,
                   c.channel, expected);
        end
      end
    end
    $display("configuration across a MAC reset: %0d and %0d frames checked", checked[0], checked[1]);
    if (wrong != 0 || checked[0] == 0 || checked[1] == 0) begin
      $error("configuration across a MAC reset: %0d frames on the wrong channel", wrong);
      env.errors++;
    end
  endtask

`include "alk_tests_rx.svh"

endclass
