`include "alk_defs.vh"

module alk_sched_formal #(
    parameter int NUM_PORTS = 4
) (
    input logic                                            clk,
    input logic                                            rst,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_last,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig_after,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_first,
    input logic                                            resv_valid,
    input logic [                    `ALK_NUM_CLASSES-1:0] resv_classes,
    input logic [                 NUM_PORTS*NUM_PORTS-1:0] resv_map
);

  localparam int N = NUM_PORTS;
  localparam int NC = `ALK_NUM_CLASSES;
  localparam int PW = `ALK_PORT_W;
  localparam int CW = `ALK_CLASS_W;
  localparam int SLOT = `ALK_CELL_BEATS;
  localparam int LOCK_CYCLES = `ALK_L_IBUF + `ALK_L_XBAR + `ALK_L_OBUF_READY + `ALK_L_ELIG;
  localparam int FIRST_GAP = LOCK_CYCLES + SLOT - 1;
  localparam logic [2:0] SEL_PHASE = 3'((`ALK_L_IBUF + SLOT - 1) % SLOT);

  logic [ `ALK_SLOT_W-1:0] slot_phase;
  logic [         N-1:0] grant_valid;
  logic [      N*PW-1:0] grant_out;
  logic [      N*CW-1:0] grant_class;
  logic [         N-1:0] xbar_sel_valid;
  logic [      N*PW-1:0] xbar_sel_in;

  alk_sched_match #(
      .NUM_PORTS(N)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .slot_phase    (slot_phase),
      .elig          (elig),
      .head_last     (head_last),
      .elig_after    (elig_after),
      .head_first    (head_first),
      .resv_valid    (resv_valid),
      .resv_classes  (resv_classes),
      .resv_map      (resv_map),
      .grant_valid   (grant_valid),
      .grant_out     (grant_out),
      .grant_class   (grant_class),
      .xbar_sel_valid(xbar_sel_valid),
      .xbar_sel_in   (xbar_sel_in)
  );

  // start in reset
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (rst);
  end

  // the window is free, but reserves each input and each output at most once, as the table
  // write guarantees
  logic map_clash;

  alk_resv_map_chk #(
      .NUM_PORTS(N)
  ) u_map (
      .resv_map(resv_map),
      .clash   (map_clash)
  );

  always @* assume (!map_clash);

  // one output is watched. The register has no reset and only holds itself, so the
  // solver picks its value once, at the start.
  logic [PW-1:0] watch_out;

  always @(posedge clk) watch_out <= watch_out;

  always @* assume (watch_out < N);

  // last grant, as the scheduler sees it at the next sample
  logic [   N-1:0] prev_valid;
  logic [N*PW-1:0] prev_out;
  logic [N*CW-1:0] prev_class;

  always @(posedge clk) begin
    if (rst) begin
      prev_valid <= '0;
    end else begin
      prev_valid <= grant_valid;
    end
    prev_out   <= grant_out;
    prev_class <= grant_class;
  end

  // corrected request and first flag of every (input, class) to the watched output
  logic [N*NC-1:0] want_elig;
  logic [N*NC-1:0] want_first;
  logic [N*NC-1:0] snap_elig;
  logic [N*NC-1:0] snap_first;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int c = 0; c < NC; c++) begin
        automatic int bit_index = (i * N + watch_out) * NC + c;
        automatic logic was_granted = prev_valid[i] && prev_out[i*PW+:PW] == watch_out &&
            prev_class[i*CW+:CW] == CW'(c);
        want_elig[i*NC+c]  = was_granted ? elig_after[bit_index] : elig[bit_index];
        want_first[i*NC+c] = was_granted ? head_last[bit_index] : head_first[bit_index];
      end
    end
  end

  // reserved input of the watched output and the class it must get
  logic          want_resv;
  logic [  PW-1:0] want_in;
  logic [  CW-1:0] want_class;
  logic          snap_resv;
  logic [  PW-1:0] snap_in;
  logic [  CW-1:0] snap_class;
  logic          snap_window;
  logic [  NC-1:0] snap_classes;
  logic [   N-1:0] snap_map;

  logic [N-1:0] watch_map;

  always_comb begin
    watch_map = '0;
    for (int o = 0; o < N; o++) begin
      if (watch_out == PW'(o)) watch_map = resv_map[o*N+:N];
    end
  end

  always_comb begin
    want_resv  = 1'b0;
    want_in    = '0;
    want_class = '0;
    for (int i = 0; i < N; i++) begin
      if (watch_map[i]) begin
        want_in = PW'(i);
        for (int c = 0; c < NC; c++) begin
          if (resv_valid && resv_classes[c] && want_elig[i*NC+c]) begin
            want_resv  = 1'b1;
            want_class = CW'(c);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (slot_phase == 3'd0) begin
      snap_elig    <= want_elig;
      snap_first   <= want_first;
      snap_resv    <= want_resv;
      snap_in      <= want_in;
      snap_class   <= want_class;
      snap_window  <= resv_valid;
      snap_classes <= resv_classes;
      snap_map     <= watch_map;
    end
  end

  // grants to the watched output; a reserved class on its reserved pair passes the lock
  logic [N-1:0] to_watch;
  logic [N-1:0] to_watch_requested;
  logic [N-1:0] to_watch_first;
  logic [N-1:0] to_watch_free;
  logic         resv_connected;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      automatic int cls = grant_class[i*CW+:CW];
      to_watch[i] = grant_valid[i] && grant_out[i*PW+:PW] == watch_out;
      to_watch_requested[i] = snap_elig[i*NC+cls];
      to_watch_first[i] = to_watch[i] && snap_first[i*NC+cls];
      to_watch_free[i] = to_watch_first[i] && !(snap_window && snap_map[i] && snap_classes[cls]);
    end
    resv_connected = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (snap_in == PW'(i) && grant_valid[i] && grant_out[i*PW+:PW] == watch_out &&
          grant_class[i*CW+:CW] == snap_class)
        resv_connected = 1'b1;
    end
  end

  // cycles since the last first cell granted to the watched output
  logic [5:0] since_first;

  always @(posedge clk) begin
    if (rst) begin
      since_first <= 6'd63;
    end else if (to_watch_first != '0) begin
      since_first <= 6'd1;
    end else if (since_first != 6'd63) begin
      since_first <= since_first + 6'd1;
    end
  end

  // grant map of the last grant cycle, against the crossbar select one slot later
  logic [   N-1:0] map_valid;
  logic [N*PW-1:0] map_in;
  logic [   N-1:0] granted_valid;
  logic [N*PW-1:0] granted_in;

  always_comb begin
    granted_valid = '0;
    granted_in    = '0;
    for (int o = 0; o < N; o++) begin
      for (int i = 0; i < N; i++) begin
        if (grant_valid[i] && grant_out[i*PW+:PW] == PW'(o)) begin
          granted_valid[o]     = 1'b1;
          granted_in[o*PW+:PW] = PW'(i);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      map_valid <= '0;
      map_in    <= '0;
    end else if (slot_phase == SEL_PHASE) begin
      map_valid <= granted_valid;
      map_in    <= granted_in;
    end
  end

  logic          prev_rst;
  logic [   N-1:0] prev_sel_valid;
  logic [N*PW-1:0] prev_sel_in;

  always @(posedge clk) begin
    prev_rst       <= rst;
    prev_sel_valid <= xbar_sel_valid;
    prev_sel_in    <= xbar_sel_in;
  end

  // matching summaries
  logic grant_clash;
  logic sel_clash;
  logic out_of_range;
  logic sel_mismatch;

  always_comb begin
    grant_clash  = 1'b0;
    sel_clash    = 1'b0;
    out_of_range = 1'b0;
    sel_mismatch = 1'b0;
    for (int a = 0; a < N; a++) begin
      if (grant_valid[a] && grant_out[a*PW+:PW] >= N) out_of_range = 1'b1;
      if (xbar_sel_valid[a] && xbar_sel_in[a*PW+:PW] >= N) out_of_range = 1'b1;
      if (xbar_sel_valid[a] != map_valid[a]) sel_mismatch = 1'b1;
      if (xbar_sel_valid[a] && xbar_sel_in[a*PW+:PW] != map_in[a*PW+:PW]) sel_mismatch = 1'b1;
      for (int b = a + 1; b < N; b++) begin
        if (grant_valid[a] && grant_valid[b] && grant_out[a*PW+:PW] == grant_out[b*PW+:PW])
          grant_clash = 1'b1;
        if (xbar_sel_valid[a] && xbar_sel_valid[b] &&
            xbar_sel_in[a*PW+:PW] == xbar_sel_in[b*PW+:PW])
          sel_clash = 1'b1;
      end
    end
  end

  // properties
  always @(posedge clk) begin
    if (started && !rst) begin
      a_grant_one_to_one : assert (!grant_clash);
      a_sel_one_to_one : assert (!sel_clash);
      a_in_range : assert (!out_of_range);
      a_grant_phase : assert (grant_valid == '0 || slot_phase == 3'd7);
      a_grant_requested : assert ((to_watch & ~to_watch_requested) == '0);
      a_first_lock : assert (to_watch_free == '0 || since_first >= 6'(FIRST_GAP));
      a_resv_connected : assert (slot_phase != 3'd7 || !snap_resv || resv_connected);
      a_sel_follows_grant : assert (slot_phase != SEL_PHASE || sel_mismatch == 1'b0);
      a_sel_held : assert (prev_rst || slot_phase == SEL_PHASE ||
          (xbar_sel_valid == prev_sel_valid && xbar_sel_in == prev_sel_in));
    end
  end

  // lemmas that close the induction at length 4
  localparam int LOCK_W = 4;

  logic loaded = 1'b0;
  logic sample_locked;
  logic [LOCK_W-1:0] watch_lock;

  always @(posedge clk) loaded <= started;

  always_comb begin
    watch_lock = '0;
    for (int o = 0; o < N; o++) begin
      if (watch_out == PW'(o)) watch_lock = dut.lock_reg[o*LOCK_W+:LOCK_W];
    end
  end

  always @(posedge clk) begin
    if (slot_phase == 3'd0) sample_locked <= watch_lock != '0;
  end

  logic match_bad;
  logic grant_bad;
  logic prev_bad;
  logic stage_bad;
  logic request_bad;
  logic lock_bad;
  logic resv_bad;

  always_comb begin
    match_bad = 1'b0;
    grant_bad = 1'b0;
    prev_bad = 1'b0;
    stage_bad = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (dut.in_matched_reg[i] && dut.in_out_reg[i*PW+:PW] >= N) match_bad = 1'b1;
      if (dut.out_matched_reg[i] && dut.out_in_reg[i*PW+:PW] >= N) match_bad = 1'b1;
      for (int o = 0; o < N; o++) begin
        if (dut.in_matched_reg[i] && dut.in_out_reg[i*PW+:PW] == PW'(o)) begin
          if (!dut.out_matched_reg[o] || dut.out_in_reg[o*PW+:PW] != PW'(i) ||
              dut.out_class_reg[o*CW+:CW] != dut.in_class_reg[i*CW+:CW])
            match_bad = 1'b1;
        end
        if (dut.out_matched_reg[o] && dut.out_in_reg[o*PW+:PW] == PW'(i)) begin
          if (!dut.in_matched_reg[i] || dut.in_out_reg[i*PW+:PW] != PW'(o)) match_bad = 1'b1;
        end
      end
    end

    // a registered grant names one free input that requested the free output
    for (int o = 0; o < N; o++) begin
      if (dut.grant_any_reg[o]) begin
        if (slot_phase != 3'd2 && slot_phase != 3'd4 && slot_phase != 3'd6) grant_bad = 1'b1;
        if (dut.out_matched_reg[o] || dut.grant_in_reg[o*PW+:PW] >= N) grant_bad = 1'b1;
        for (int i = 0; i < N; i++) begin
          if (dut.grant_oh_reg[o*N+i] != (dut.grant_in_reg[o*PW+:PW] == PW'(i))) grant_bad = 1'b1;
          if (dut.grant_oh_reg[o*N+i] && (dut.in_matched_reg[i] ||
              !dut.req_reg[(o*NC+32'(dut.grant_level_reg[o*CW+:CW]))*N+i]))
            grant_bad = 1'b1;
        end
      end
    end

    // the last grant as the scheduler sees it at the sample
    for (int i = 0; i < N; i++) begin
      if (slot_phase == 3'd0 && prev_valid[i] != dut.in_matched_reg[i]) prev_bad = 1'b1;
      if (slot_phase == 3'd0 && prev_valid[i] &&
          (prev_out[i*PW+:PW] != dut.in_out_reg[i*PW+:PW] ||
           prev_class[i*CW+:CW] != dut.in_class_reg[i*CW+:CW]))
        prev_bad = 1'b1;
      if (slot_phase == 3'd7 && grant_valid[i] != dut.in_matched_reg[i]) prev_bad = 1'b1;
    end

    // the select stage holds the grant map of the last slot
    for (int o = 0; o < N; o++) begin
      if (map_valid[o] && map_in[o*PW+:PW] >= N) stage_bad = 1'b1;
      for (int p = o + 1; p < N; p++) begin
        if (map_valid[o] && map_valid[p] && map_in[o*PW+:PW] == map_in[p*PW+:PW]) stage_bad = 1'b1;
      end
      if (slot_phase != 3'd7 && dut.stage_valid_reg[o] != map_valid[o]) stage_bad = 1'b1;
      if (slot_phase != 3'd7 && map_valid[o] &&
          dut.stage_in_reg[o*PW+:PW] != map_in[o*PW+:PW])
        stage_bad = 1'b1;
    end
  end

  // the samples of the watched output against the scheduler's own, and the lock since the last
  // first cell
  always_comb begin
    request_bad = 1'b0;
    lock_bad = 1'b0;
    resv_bad = 1'b0;
    for (int i = 0; i < N; i++) begin
      for (int c = 0; c < NC; c++) begin
        for (int o = 0; o < N; o++) begin
          if (watch_out == PW'(o)) begin
            automatic int bit_index = (o * NC + c) * N + i;
            if (loaded && dut.first_reg[bit_index] != snap_first[i*NC+c]) request_bad = 1'b1;
            if (loaded && dut.req_reg[bit_index] && !snap_elig[i*NC+c]) request_bad = 1'b1;
            if (loaded && dut.req_reg[bit_index] && dut.first_reg[bit_index] && sample_locked)
              request_bad = 1'b1;
          end
        end
      end
      if (dut.in_matched_reg[i] && dut.in_out_reg[i*PW+:PW] == watch_out) begin
        automatic int cls = dut.in_class_reg[i*CW+:CW];
        if (!snap_elig[i*NC+cls]) request_bad = 1'b1;
        if (loaded && slot_phase != 3'd0 && snap_first[i*NC+cls] && sample_locked &&
            !(snap_window && snap_map[i] && snap_classes[cls]))
          lock_bad = 1'b1;
      end
    end

    case (watch_lock)
      4'd0: begin
        if (since_first < (slot_phase == 3'd0 ? 6'd17 : 6'(slot_phase) + 6'd9)) lock_bad = 1'b1;
        if (loaded && slot_phase != 3'd0 && !sample_locked && since_first < 6'(slot_phase) + 6'd17)
          lock_bad = 1'b1;
      end
      4'd1: begin
        if (loaded && slot_phase != 3'd0 && !sample_locked) lock_bad = 1'b1;
        if (since_first != (slot_phase == 3'd0 ? 6'd9 : 6'(slot_phase) + 6'd1)) lock_bad = 1'b1;
      end
      4'd2: begin
        if (slot_phase != 3'd0 || since_first != 6'd1) lock_bad = 1'b1;
      end
      default: lock_bad = 1'b1;
    endcase

    if (loaded && snap_resv && snap_in >= N) resv_bad = 1'b1;
    if (slot_phase != 3'd0 && snap_resv) begin
      for (int i = 0; i < N; i++) begin
        if (snap_in == PW'(i) && (!dut.in_matched_reg[i] || dut.in_out_reg[i*PW+:PW] != watch_out ||
            dut.in_class_reg[i*CW+:CW] != snap_class))
          resv_bad = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (started) begin
      l_first : assert (loaded || (slot_phase == 3'd0 && prev_valid == '0 && dut.in_matched_reg == '0));
      l_match : assert (!match_bad);
      l_grant : assert (!grant_bad);
      l_prev : assert (!prev_bad);
      l_stage : assert (!stage_bad);
      l_request : assert (!request_bad);
      l_lock : assert (!lock_bad);
      l_resv : assert (!resv_bad);
    end
  end

  // reachability
  always @(posedge clk) begin
    if (started && !rst) begin
      c_full_match : cover (grant_valid == '1);
      c_first_cell : cover (to_watch_first != '0);
      c_resv_first : cover (slot_phase == 3'd7 && snap_resv && to_watch_first != '0);
      c_lent : cover (slot_phase == 3'd7 && snap_window && snap_map != '0 && !snap_resv && to_watch != '0);
    end
  end

endmodule
