`timescale 1ns / 1ps
`include "alk_defs.vh"

module tb_sched #(
    parameter int NUM_PORTS = 16
);

  import alk_sched_model_pkg::*;

  localparam int N = NUM_PORTS;
  localparam int NCL = `ALK_NUM_CLASSES;
  localparam int PW = `ALK_PORT_W;
  localparam int CW = `ALK_CLASS_W;
  localparam int DW = `ALK_DATA_W;
  localparam int HW = `ALK_CH_W;
  localparam int VW = N * N * NCL;
  localparam int SLOT = `ALK_CELL_BEATS;
  localparam int L_IBUF = `ALK_L_IBUF;
  localparam int L_XBAR = `ALK_L_XBAR;
  localparam int LOCK_CYCLES = `ALK_L_IBUF + `ALK_L_XBAR + `ALK_L_OBUF_READY + `ALK_L_ELIG;
  localparam int RING = 64;
  localparam int MAX_FRAME_CELLS = `ALK_FRAME_CELLS_MAX;

  // clock and reset
  logic clk = 1'b0;
  logic rst = 1'b1;
  // The scheduler and the crossbar take a reset through their reset stages, a cycle after their
  // input, so the design's reset rises a cycle ahead of the reset of the model.
  logic dut_rst = 1'b1;

  always #0.9375 clk = ~clk;

  // unit under test
  logic [`ALK_SLOT_W-1:0] slot_phase;
  logic [VW-1:0] elig_q;
  logic [VW-1:0] head_first_q;
  logic [VW-1:0] head_last_q;
  logic [VW-1:0] elig_after_q;
  logic [N-1:0] grant_valid;
  logic [N*PW-1:0] grant_out;
  logic [N*CW-1:0] grant_class;
  logic [N-1:0] sel_valid;
  logic [N*PW-1:0] sel_in;
  logic [N-1:0] icell_valid;
  logic [N-1:0] icell_first;
  logic [N*DW-1:0] icell_data;
  logic [N*HW-1:0] icell_hdr;
  logic [N-1:0] ocell_valid;
  logic [N-1:0] ocell_first;
  logic [N*DW-1:0] ocell_data;
  logic [N*HW-1:0] ocell_hdr;

  logic resv_valid_q;
  logic [NCL-1:0] resv_classes_q;
  logic [N*N-1:0] resv_map_q;

  alk_sched_match #(
      .NUM_PORTS(N)
  ) u_sched (
      .clk           (clk),
      .rst           (dut_rst),
      .slot_phase    (slot_phase),
      .elig          (elig_q),
      .head_last     (head_last_q),
      .elig_after    (elig_after_q),
      .head_first    (head_first_q),
      .resv_valid    (resv_valid_q),
      .resv_classes  (resv_classes_q),
      .resv_map      (resv_map_q),
      .grant_valid   (grant_valid),
      .grant_out     (grant_out),
      .grant_class   (grant_class),
      .xbar_sel_valid(sel_valid),
      .xbar_sel_in   (sel_in)
  );

  alk_xbar #(
      .NUM_PORTS(N)
  ) u_xbar (
      .clk         (clk),
      .rst         (dut_rst),
      .s_cell_valid(icell_valid),
      .s_cell_first(icell_first),
      .s_cell_data (icell_data),
      .s_cell_hdr  (icell_hdr),
      .sel_valid   (sel_valid),
      .sel_in      (sel_in),
      .m_cell_valid(ocell_valid),
      .m_cell_first(ocell_first),
      .m_cell_data (ocell_data),
      .m_cell_hdr  (ocell_hdr)
  );

  // options
  string  test_name;
  int     run_slots;
  int     load_pct;
  int     errors;
  longint checks;

  // ibuf stand-in: frame lengths per VOQ, head position, ready per output class
  int     frames       [N][N][NCL][$];
  int     head_cell    [N][N][NCL];
  bit     ready        [N][NCL];
  int     queued_cells [N];
  int     single_cell_frames;
  int     hot_outputs;
  int     full_from_class;
  int     full_to_class;

  // free random vectors in place of the stand-in
  bit     pattern_mode;
  int     density;
  logic   [VW-1:0] pattern[4];

  // reservation window of the next sample
  bit     window_mode;
  bit     lock_mode;
  int     resv_in_now[N];
  bit     resv_valid_now;
  logic   [NCL-1:0] resv_classes_now;
  longint reserved_pairs;
  longint prematched;
  longint lent;
  int     scen_out;
  int     scen_be;
  int     scen_sched;
  longint scen_runs;
  longint scen_on_time;
  longint scen_be_first;

  // cells promised to the crossbar, ring indexed by cycle
  bit     cell_at      [N][RING];
  longint cell_tag_at  [N][RING];
  int     cell_beat_at [N][RING];

  // expectations from the model, ring indexed by cycle
  bit     exp_sel      [N][RING];
  int     exp_sel_src  [N][RING];
  bit     exp_out      [N][RING];
  longint exp_out_tag  [N][RING];
  int     exp_out_beat [N][RING];
  int     exp_out_src  [N][RING];

  // statistics
  longint cyc;
  longint slot_count;
  longint total_slots;
  longint grants_total;
  longint first_grants;
  longint lock_blocks;
  longint late_grants;
  longint measured_slots;
  longint measured_pairs;
  longint last_first_grant[N];
  bit     first_granted[N];
  longint last_pair_service[N][N];
  longint last_in_service[N];
  longint max_pair_gap;
  longint max_in_gap;
  longint measure_from;
  int     measure_level;
  int     level_step_slots;

  sched_model #(
      .N          (N),
      .LOCK_CYCLES(LOCK_CYCLES),
      .GRANT_OFFSET(SLOT - 1)
  ) model;

  function automatic int vidx(int i, int o, int c);
    return (i * N + o) * NCL + c;
  endfunction

  function automatic logic [DW-1:0] cell_word(int src, longint tag, int beat);
    return {8'(src), 48'(tag), 8'(beat)};
  endfunction

  function automatic logic [HW-1:0] cell_hdr_word(int src, longint tag);
    return {8'(src), 24'(tag)};
  endfunction

  // bits as the ibuf presents them
  task automatic present(output logic [VW-1:0] e, output logic [VW-1:0] hf,
                         output logic [VW-1:0] hl, output logic [VW-1:0] ea);
    if (pattern_mode) begin
      e  = pattern[0];
      hf = pattern[1];
      hl = pattern[2];
      ea = pattern[3];
      return;
    end
    e  = '0;
    hf = '0;
    hl = '0;
    ea = '0;
    for (int i = 0; i < N; i++) begin
      for (int o = 0; o < N; o++) begin
        for (int c = 0; c < NCL; c++) begin
          int depth = frames[i][o][c].size();
          if (depth != 0) begin
            bit cont = head_cell[i][o][c] != 0;
            bit last = head_cell[i][o][c] == frames[i][o][c][0] - 1;
            e[vidx(i, o, c)]  = cont || ready[o][c];
            hf[vidx(i, o, c)] = !cont;
            hl[vidx(i, o, c)] = last;
            ea[vidx(i, o, c)] = last ? (depth > 1 && ready[o][c]) : 1'b1;
          end
        end
      end
    end
  endtask

  function automatic int frame_cells();
    int roll;
    if (single_cell_frames != 0) return 1;
    roll = $urandom_range(99);
    if (roll < 50) return 1;
    if (roll < 85) return $urandom_range(4, 2);
    return $urandom_range(MAX_FRAME_CELLS, 5);
  endfunction

  task automatic add_frame(int i, int o, int c, int cells);
    frames[i][o][c].push_back(cells);
    queued_cells[i] += cells;
  endtask

  task automatic clear_standin();
    for (int i = 0; i < N; i++) begin
      queued_cells[i] = 0;
      for (int o = 0; o < N; o++) begin
        for (int c = 0; c < NCL; c++) begin
          frames[i][o][c].delete();
          head_cell[i][o][c] = 0;
        end
      end
      for (int r = 0; r < RING; r++) begin
        cell_at[i][r] = 0;
        exp_sel[i][r] = 0;
        exp_out[i][r] = 0;
      end
      first_granted[i] = 0;
    end
  endtask

  // free random vectors, with a density drawn per slot
  function automatic logic [VW-1:0] random_vector(int percent);
    logic [VW-1:0] v;
    for (int w = 0; w < VW; w += 32) begin
      logic [31:0] a = $urandom();
      logic [31:0] b = $urandom();
      logic [31:0] x = $urandom();
      case (percent)
        6: v[w+:32] = a & b & x & $urandom();
        25: v[w+:32] = a & b;
        75: v[w+:32] = a | b;
        94: v[w+:32] = a | b | x | $urandom();
        default: v[w+:32] = a;
      endcase
    end
    return v;
  endfunction

  task automatic new_pattern();
    int densities[5] = '{6, 25, 50, 75, 94};
    density = densities[$urandom_range(4)];
    pattern[0] = random_vector(density);
    pattern[1] = random_vector(50);
    pattern[2] = random_vector(50);
    pattern[3] = random_vector(density);
  endtask

  // a best-effort first cell to an output in the slot before a window that reserves it
  task automatic lock_scenario();
    case (slot_count % 8)
      1: begin
        int perm[N];
        foreach (perm[p]) perm[p] = p;
        perm.shuffle();
        scen_out = $urandom_range(N - 1);
        scen_be = perm[0];
        scen_sched = perm[1];
        add_frame(scen_be, scen_out, 0, 1);
      end
      2: add_frame(scen_sched, scen_out, NCL - 1, $urandom_range(3, 1));
      default: ;
    endcase
  endtask

  task automatic next_window();
    int perm[N];
    resv_valid_now = 0;
    resv_classes_now = '0;
    foreach (resv_in_now[o]) resv_in_now[o] = -1;
    if (lock_mode && !rst) begin
      if (slot_count % 8 == 3 || slot_count % 8 == 4) begin
        resv_valid_now = 1;
        resv_classes_now = 8'h80;
        resv_in_now[scen_out] = scen_sched;
      end
    end else if (window_mode && !rst && $urandom_range(99) < 85) begin
      foreach (perm[p]) perm[p] = p;
      perm.shuffle();
      resv_valid_now = 1;
      do resv_classes_now = NCL'($urandom()); while (resv_classes_now == '0);
      foreach (resv_in_now[o]) resv_in_now[o] = ($urandom_range(99) < 50) ? perm[o] : -1;
    end
    resv_valid_q   <= resv_valid_now;
    resv_classes_q <= resv_classes_now;
    for (int o = 0; o < N; o++)
    for (int i = 0; i < N; i++) resv_map_q[o*N+i] <= resv_valid_now && resv_in_now[o] == i;
  endtask

  // the scheduled frame leaves in the first slot of its window, after the best-effort first cell
  task automatic check_lock_scenario();
    if (slot_count % 8 == 2) begin
      if (grant_valid[scen_be] && int'(grant_out[scen_be*PW+:PW]) == scen_out) scen_be_first++;
    end
    if (slot_count % 8 == 3) begin
      scen_runs++;
      checks++;
      if (grant_valid[scen_sched] && int'(grant_out[scen_sched*PW+:PW]) == scen_out &&
          int'(grant_class[scen_sched*CW+:CW]) == NCL - 1)
        scen_on_time++;
      else fail($sformatf("scheduled frame (%0d,%0d) not granted in the first slot of its window",
                          scen_sched, scen_out));
    end
  endtask

  // arrivals and ready changes, once a slot
  task automatic traffic();
    if (lock_mode) begin
      lock_scenario();
      return;
    end
    if (pattern_mode) begin
      new_pattern();
      return;
    end
    if (test_name == "full" || test_name == "fair") begin
      for (int i = 0; i < N; i++)
      for (int o = 0; o < N; o++)
      for (int c = full_from_class; c <= full_to_class; c++)
      while (frames[i][o][c].size() < 2) add_frame(i, o, c, MAX_FRAME_CELLS);
      return;
    end
    for (int o = 0; o < N; o++) begin
      for (int c = 0; c < NCL; c++) begin
        if (ready[o][c]) ready[o][c] = $urandom_range(99) >= 3;
        else ready[o][c] = $urandom_range(99) < 30;
      end
    end
    for (int i = 0; i < N; i++) begin
      if ($urandom_range(99) < load_pct && queued_cells[i] < 96) begin
        int o = (hot_outputs != 0) ? $urandom_range(hot_outputs - 1) : $urandom_range(N - 1);
        add_frame(i, o, $urandom_range(NCL - 1), frame_cells());
      end
    end
  endtask

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endtask

  // every reserved pair with an eligible cell in the class set is connected at its highest class
  task automatic check_reserved();
    bit in_used[N];
    bit out_used[N];
    for (int p = 0; p < N; p++) begin
      in_used[p]  = grant_valid[p];
      out_used[p] = 0;
    end
    for (int i = 0; i < N; i++) if (grant_valid[i]) out_used[int'(grant_out[i*PW+:PW])] = 1;
    if (!resv_valid_now) return;
    for (int o = 0; o < N; o++) begin
      int r = resv_in_now[o];
      int want = -1;
      if (r < 0) continue;
      reserved_pairs++;
      for (int c = NCL - 1; c >= 0 && want < 0; c--)
      if (resv_classes_now[c] && model.elig_corr[r][o][c]) want = c;
      checks++;
      if (want >= 0) begin
        prematched++;
        if (!grant_valid[r] || int'(grant_out[r*PW+:PW]) != o || int'(grant_class[r*CW+:CW]) != want)
          fail($sformatf("reserved pair (%0d,%0d) class %0d not connected", r, o, want));
      end else if (in_used[r] || out_used[o]) begin
        lent++;
      end
    end
  endtask

  // grants against the model and the stand-in
  task automatic check_grants();
    bit out_used[N];
    check_reserved();
    for (int o = 0; o < N; o++) out_used[o] = 0;
    for (int i = 0; i < N; i++) begin
      int o = int'(grant_out[i*PW+:PW]);
      int c = int'(grant_class[i*CW+:CW]);
      checks++;
      if (grant_valid[i] !== model.match_valid[i]) begin
        fail($sformatf("input %0d grant valid %0b, model %0b", i, grant_valid[i],
                       model.match_valid[i]));
        continue;
      end
      if (!grant_valid[i]) continue;
      if (o != model.match_out[i] || c != model.match_class[i]) begin
        fail($sformatf("input %0d granted (%0d,%0d), model (%0d,%0d)", i, o, c,
                       model.match_out[i], model.match_class[i]));
        continue;
      end
      if (out_used[o]) fail($sformatf("output %0d granted twice", o));
      out_used[o] = 1;
      if (model.match_iter[i] < 0 ? !model.elig_corr[i][o][c] : !model.req[i][o][c])
        fail($sformatf("grant (%0d,%0d,%0d) not requested", i, o, c));
      if (pattern_mode) continue;
      if (frames[i][o][c].size() == 0) begin
        fail($sformatf("grant (%0d,%0d,%0d) names an empty VOQ", i, o, c));
        continue;
      end
      if ((head_cell[i][o][c] == 0) != model.match_first[i])
        fail($sformatf("corrected head_first wrong for (%0d,%0d,%0d)", i, o, c));
    end
  endtask

  // the stand-in sends the granted cells
  task automatic take_grants();
    for (int i = 0; i < N; i++) begin
      int o;
      int c;
      if (!grant_valid[i]) continue;
      o = int'(grant_out[i*PW+:PW]);
      c = int'(grant_class[i*CW+:CW]);
      grants_total++;
      for (int b = 0; b < SLOT; b++) begin
        int r = int'((cyc + L_IBUF + b) % RING);
        cell_at[i][r] = 1;
        cell_tag_at[i][r] = slot_count;
        cell_beat_at[i][r] = b;
      end
      if (pattern_mode) begin
        if (model.match_first[i]) first_grants++;
        continue;
      end
      if (frames[i][o][c].size() == 0) continue;
      if (head_cell[i][o][c] == 0) begin
        first_grants++;
        // a reserved class on its reserved pair passes the lock
        if (first_granted[o] && model.match_iter[i] >= 0 &&
            (cyc - (SLOT - 1)) - last_first_grant[o] < LOCK_CYCLES)
          fail($sformatf("first cell to output %0d %0d cycles after the last one", o,
                         cyc - last_first_grant[o]));
        first_granted[o] = 1;
        last_first_grant[o] = cyc;
      end
      if (head_cell[i][o][c] == frames[i][o][c][0] - 1) begin
        void'(frames[i][o][c].pop_front());
        head_cell[i][o][c] = 0;
      end else begin
        head_cell[i][o][c]++;
      end
      queued_cells[i]--;
    end
  endtask

  // what the model says the crossbar must do
  task automatic expect_fabric();
    for (int i = 0; i < N; i++) begin
      int o;
      if (!model.match_valid[i]) continue;
      o = model.match_out[i];
      for (int b = 0; b < SLOT; b++) begin
        int rs = int'((cyc + L_IBUF + b) % RING);
        int ro = int'((cyc + L_IBUF + L_XBAR + b) % RING);
        exp_sel[o][rs] = 1;
        exp_sel_src[o][rs] = i;
        exp_out[o][ro] = 1;
        exp_out_tag[o][ro] = slot_count;
        exp_out_beat[o][ro] = b;
        exp_out_src[o][ro] = i;
      end
    end
  endtask

  task automatic check_fabric();
    int r = int'(cyc % RING);
    for (int o = 0; o < N; o++) begin
      checks++;
      if (sel_valid[o] !== exp_sel[o][r]) begin
        fail($sformatf("output %0d select valid %0b, expected %0b", o, sel_valid[o],
                       exp_sel[o][r]));
      end else if (exp_sel[o][r] && int'(sel_in[o*PW+:PW]) != exp_sel_src[o][r]) begin
        fail($sformatf("output %0d selects %0d, expected %0d", o, sel_in[o*PW+:PW],
                       exp_sel_src[o][r]));
      end
      if (ocell_valid[o] !== exp_out[o][r]) begin
        fail($sformatf("output %0d cell valid %0b, expected %0b", o, ocell_valid[o],
                       exp_out[o][r]));
      end else if (exp_out[o][r]) begin
        logic [DW-1:0] want = cell_word(exp_out_src[o][r], exp_out_tag[o][r], exp_out_beat[o][r]);
        logic [HW-1:0] want_hdr = cell_hdr_word(exp_out_src[o][r], exp_out_tag[o][r]);
        if (ocell_data[o*DW+:DW] !== want)
          fail($sformatf("output %0d data %h, expected %h", o, ocell_data[o*DW+:DW], want));
        if (ocell_first[o] !== (exp_out_beat[o][r] == 0))
          fail($sformatf("output %0d first flag wrong", o));
        if (exp_out_beat[o][r] == 0 && ocell_hdr[o*HW+:HW] !== want_hdr)
          fail($sformatf("output %0d header %h, expected %h", o, ocell_hdr[o*HW+:HW], want_hdr));
      end
      exp_sel[o][r] = 0;
      exp_out[o][r] = 0;
    end
  endtask

  // cells on the crossbar inputs for the next cycle
  task automatic drive_cells(longint next_cycle);
    int r = int'(next_cycle % RING);
    for (int i = 0; i < N; i++) begin
      icell_valid[i] <= cell_at[i][r];
      icell_first[i] <= cell_at[i][r] && cell_beat_at[i][r] == 0;
      icell_data[i*DW+:DW] <= cell_at[i][r] ? cell_word(i, cell_tag_at[i][r], cell_beat_at[i][r])
                                            : DW'($urandom());
      icell_hdr[i*HW+:HW] <= cell_at[i][r] ? cell_hdr_word(i, cell_tag_at[i][r]) : HW'($urandom());
      cell_at[i][r] = 0;
    end
  endtask

  // service gaps under full load
  task automatic measure();
    if (slot_count < measure_from) return;
    measured_slots++;
    measured_pairs += model.matched_pairs();
    for (int i = 0; i < N; i++) begin
      if (model.match_valid[i] && model.match_class[i] == measure_level) begin
        int o = model.match_out[i];
        if (slot_count - last_pair_service[i][o] > max_pair_gap)
          max_pair_gap = slot_count - last_pair_service[i][o];
        if (slot_count - last_in_service[i] > max_in_gap)
          max_in_gap = slot_count - last_in_service[i];
        last_pair_service[i][o] = slot_count;
        last_in_service[i] = slot_count;
      end
    end
  endtask

  // a VOQ never served in the window counts with its open gap
  task automatic close_measure();
    for (int i = 0; i < N; i++) begin
      if (slot_count - last_in_service[i] > max_in_gap) max_in_gap = slot_count - last_in_service[i];
      for (int o = 0; o < N; o++)
      if (slot_count - last_pair_service[i][o] > max_pair_gap)
        max_pair_gap = slot_count - last_pair_service[i][o];
    end
  endtask

  task automatic restart_measure(int level);
    measure_level = level;
    measure_from = slot_count + 4 * N;
    for (int i = 0; i < N; i++) begin
      last_in_service[i] = measure_from;
      for (int o = 0; o < N; o++) last_pair_service[i][o] = measure_from;
    end
  endtask

  // per cycle
  logic [VW-1:0] e_now;
  logic [VW-1:0] hf_now;
  logic [VW-1:0] hl_now;
  logic [VW-1:0] ea_now;

  always @(posedge clk) begin
    if (rst) begin
      cyc = 0;
      slot_count = 0;
      model.reset();
      clear_standin();
      traffic();
    end else begin
      automatic int phase = int'(cyc % SLOT);

      checks++;
      if (slot_phase !== 3'(phase)) fail($sformatf("slot phase %0d, expected %0d", slot_phase, phase));

      if (phase == 0) begin
        model.run_slot(elig_q, head_first_q, head_last_q, elig_after_q, cyc, resv_valid_now,
                       resv_classes_now, resv_in_now);
        for (int o = 0; o < N; o++) begin
          if (model.locked[o]) begin
            for (int i = 0; i < N; i++)
            for (int c = 0; c < NCL; c++)
            if (elig_q[vidx(i, o, c)] && model.first[i][o][c]) lock_blocks++;
          end
        end
      end

      if (phase != SLOT - 1) begin
        if (grant_valid !== '0) begin
          fail("grant outside phase 7");
        end
      end else begin
        check_grants();
        if (lock_mode) check_lock_scenario();
        for (int i = 0; i < N; i++) if (model.match_valid[i] && model.match_iter[i] > 0) late_grants++;
        expect_fabric();
        measure();
      end

      check_fabric();
    end

    present(e_now, hf_now, hl_now, ea_now);
    elig_q       <= e_now;
    head_first_q <= hf_now;
    head_last_q  <= hl_now;
    elig_after_q <= ea_now;

    if (!rst && cyc % SLOT == SLOT - 1) begin
      take_grants();
      slot_count++;
      total_slots++;
      traffic();
      next_window();
    end

    if (!rst) cyc++;
    drive_cells(cyc);
  end

  // fair: each level in turn, the ones below stay loaded and starve
  task automatic run_fair();
    for (int level = 0; level < NCL; level++) begin
      full_from_class = 0;
      full_to_class = level;
      restart_measure(level);
      wait_slots(level_step_slots);
      close_measure();
      check_gaps(level);
      max_pair_gap = 0;
      max_in_gap = 0;
    end
  endtask

  task automatic check_gaps(int level);
    if (max_pair_gap > N * N) fail($sformatf("level %0d pair gap %0d slots", level, max_pair_gap));
    if (max_in_gap > N) fail($sformatf("level %0d input gap %0d slots", level, max_in_gap));
    $display("level %0d: longest pair gap %0d slots, longest input gap %0d slots", level,
             max_pair_gap, max_in_gap);
  endtask

  task automatic wait_slots(int slots);
    automatic longint target = slot_count + slots;
    while (slot_count < target) @(posedge clk);
  endtask

  task automatic pulse_reset(int cycles);
    @(negedge clk);
    dut_rst = 1'b1;
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    dut_rst = 1'b0;
    rst = 1'b0;
  endtask

  initial begin
    longint watchdog;

    errors = 0;
    total_slots = 0;
    checks = 0;
    grants_total = 0;
    first_grants = 0;
    lock_blocks = 0;
    late_grants = 0;
    measured_slots = 0;
    measured_pairs = 0;
    max_pair_gap = 0;
    max_in_gap = 0;
    measure_from = 1 << 30;
    measure_level = 0;
    single_cell_frames = 0;
    pattern_mode = 0;
    window_mode = 0;
    lock_mode = 0;
    reserved_pairs = 0;
    prematched = 0;
    lent = 0;
    scen_runs = 0;
    scen_on_time = 0;
    scen_be_first = 0;
    resv_valid_now = 0;
    resv_classes_now = '0;
    foreach (resv_in_now[o]) resv_in_now[o] = -1;
    resv_valid_q = 1'b0;
    resv_classes_q = '0;
    resv_map_q = '0;
    hot_outputs = 0;
    full_from_class = 0;
    full_to_class = -1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("slots=%d", run_slots)) run_slots = 2000;
    if (!$value$plusargs("load=%d", load_pct)) load_pct = 60;
    level_step_slots = 400;
    model = new();
    for (int o = 0; o < N; o++) for (int c = 0; c < NCL; c++) ready[o][c] = 1;
    icell_valid = '0;
    icell_first = '0;
    icell_data = '0;
    icell_hdr = '0;
    elig_q = '0;
    head_first_q = '0;
    head_last_q = '0;
    elig_after_q = '0;

    case (test_name)
      "full": begin
        full_from_class = 0;
        full_to_class = NCL - 1;
      end
      "lock": begin
        single_cell_frames = 1;
        hot_outputs = (N > 4) ? 4 : 2;
        load_pct = 90;
      end
      "pattern": pattern_mode = 1;
      "prematch": window_mode = 1;
      "prematch_pattern": begin
        window_mode  = 1;
        pattern_mode = 1;
      end
      "window": lock_mode = 1;
      "random", "reset", "fair": ;
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (4) @(negedge clk);
    dut_rst = 1'b0;
    rst = 1'b0;

    case (test_name)
      "full": begin
        restart_measure(NCL - 1);
        wait_slots(run_slots);
        close_measure();
        check_gaps(NCL - 1);
      end
      "fair": run_fair();
      "reset": begin
        automatic int resets = 0;
        while (total_slots < run_slots || resets < 6) begin
          repeat ($urandom_range(700, 150)) @(negedge clk);
          pulse_reset($urandom_range(5, 1));
          resets++;
        end
        $display("resets applied: %0d", resets);
        wait_slots(50);
      end
      default: wait_slots(run_slots);
    endcase

    repeat (3 * SLOT) @(posedge clk);

    $display("slots %0d, grants %0d, first cells %0d, later iterations %0d, lock blocks %0d",
             total_slots, grants_total, first_grants, late_grants, lock_blocks);
    if (measured_slots > 0)
      $display("matched pairs per slot %0.3f of %0d", real'(measured_pairs) / measured_slots, N);

    if (window_mode || lock_mode)
      $display("reserved pairs %0d, pre-matched %0d, lent %0d, scenarios %0d on time %0d after a first cell %0d",
               reserved_pairs, prematched, lent, scen_runs, scen_on_time, scen_be_first);
    if (window_mode && (prematched == 0 || lent == 0)) fail("no pre-match or no lending seen");
    if (lock_mode && (scen_runs < 10 || scen_be_first < scen_runs))
      fail("the best-effort first cell did not go out in the slot before each window");
    if (grants_total == 0) fail("no grant seen");
    if (test_name == "lock" && lock_blocks == 0) fail("the lock never held a request back");
    if (test_name == "full") begin
      if (measured_slots == 0) fail("nothing measured");
      else if (real'(measured_pairs) / measured_slots < 0.95 * N)
        fail($sformatf("throughput %0.3f pairs per slot below %0.2f", real'(measured_pairs) /
                       measured_slots, 0.95 * N));
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2_000_000);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
