`include "alk_defs.vh"
`include "alk_sched.vh"

module alk_resv_walk_formal #(
    parameter int NUM_PORTS = 4,
    parameter int WINDOWS   = 2,
    parameter int RECORDS_W = 1,
    parameter int MARGIN_NS = 96
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        tbl_cmd_valid,
    input logic [   `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input logic [`ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input logic [ `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    input logic                        pending,
    input logic                        bank_swap,
    input logic [                11:0] offer_ahead,
    input logic [                11:0] offer_late,
    input logic [                11:0] offer_cycle,
    input logic [      `ALK_LEN_W-1:0] offer_len,
    output logic [    `ALK_SLOT_W-1:0] slot_phase,
    output logic                        resv_valid,
    output logic [`ALK_NUM_CLASSES-1:0] resv_classes,
    output logic [ NUM_PORTS*NUM_PORTS-1:0] resv_map,
    output logic                        exp_valid,
    output logic [`ALK_NUM_CLASSES-1:0] exp_classes,
    output logic [ NUM_PORTS*NUM_PORTS-1:0] exp_map
);

  localparam int N = NUM_PORTS;
  localparam int NC = `ALK_NUM_CLASSES;
  localparam int PW = `ALK_PORT_W;
  localparam int RW = `ALK_RSV_PAIR_W;
  localparam int LSB = `ALK_RSV_PAIR_LSB;
  localparam int EW = LSB + N * RW;
  localparam int TW = `ALK_STIME_W;
  localparam int LW = `ALK_LEN_W;
  localparam int IW = `ALK_SCHED_INDEX_W;
  localparam int DW = `ALK_TBL_DATA_W;
  localparam int MAX_OUT = `ALK_MAX_PORTS;
  localparam logic [TW-1:0] LOOKAHEAD = `ALK_SCHED_LOOKAHEAD_NS;

  // start in reset, then leave it
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started)
      assume (rst);
      else assume (!rst);
  end

  // schedule time at exactly 1.875 ns per cycle. Every compare in the walker is between two
  // times, so one start stands for all; it lies 64 ns below 2^32 so that the low halves wrap
  // within the proof.
  localparam logic [TW-1:0] TIME_ORIGIN = 64'h0000_0000_ffff_ffc0;
  logic [TW-1:0] now = TIME_ORIGIN;
  logic [   2:0] frac = 3'd0;

  always @(posedge clk) {now, frac} <= {now, frac} + {{(TW - 1) {1'b0}}, 4'd15};

  // slot phase, as the matcher drives it
  always @(posedge clk) begin
    if (rst) slot_phase <= '0;
    else slot_phase <= slot_phase + 1'b1;
  end

  // table command bus, one command at a time
  logic                        tbl_done;
  logic [   `ALK_TBL_ST_W-1:0] tbl_status;
  logic [`ALK_TBL_INDEX_W-1:0] tbl_index;
  logic [              DW-1:0] tbl_rdata;
  logic                        busy;
  logic                        pending_held;
  logic                        admin_model;

  always @(posedge clk) begin
    if (rst) busy <= 1'b0;
    else if (tbl_cmd_valid) busy <= 1'b1;
    else if (tbl_done) busy <= 1'b0;
  end

  always @(posedge clk) pending_held <= pending;

  always @* begin
    if (busy || tbl_done) assume (!tbl_cmd_valid);
    if (tbl_cmd_valid) assume (tbl_cmd_index[IW-1:0] < WINDOWS);
    if (tbl_cmd_valid) assume (tbl_cmd_data[`ALK_RSV_DURATION] < 32'd4096);
    if (busy) assume (pending == pending_held && !bank_swap);
  end

  // the list timer swaps the banks once, before it hands over the first cycle
  logic swapped;
  logic handed;

  always @(posedge clk) begin
    if (rst) swapped <= 1'b0;
    else if (bank_swap) swapped <= 1'b1;
  end

  always @* begin
    if (swapped || rst) assume (!bank_swap);
  end

  always @(posedge clk) begin
    if (rst) admin_model <= 1'b1;
    else if (bank_swap) admin_model <= !admin_model;
  end

  // expected answer of a command, from the table rules
  logic [`ALK_TBL_OP_W-1:0] cmd_op;
  logic [`ALK_TBL_INDEX_W-1:0] cmd_index;
  logic [DW-1:0] cmd_data;

  always @(posedge clk) begin
    if (tbl_cmd_valid) begin
      cmd_op    <= tbl_cmd_op;
      cmd_index <= tbl_cmd_index;
      cmd_data  <= tbl_cmd_data;
    end
  end

  logic is_read;
  logic is_write;
  logic bad_window;
  logic refuse;

  always_comb begin
    is_read = cmd_op == `ALK_TBL_OP_READ;
    is_write = cmd_op == `ALK_TBL_OP_WRITE;
    bad_window = cmd_data[`ALK_RSV_DURATION] < `ALK_RSV_MIN_NS;
    for (int o = 0; o < MAX_OUT; o++) begin
      if (cmd_data[LSB+o*RW+PW]) begin
        if (o >= N || cmd_data[LSB+o*RW+:PW] >= N) bad_window = 1'b1;
        for (int p = o + 1; p < MAX_OUT; p++) begin
          if (cmd_data[LSB+p*RW+PW] && cmd_data[LSB+p*RW+:PW] == cmd_data[LSB+o*RW+:PW])
            bad_window = 1'b1;
        end
      end
    end
    refuse = cmd_index[`ALK_SCHED_TBL_SPARE] != '0 || !(is_read || is_write) ||
        (is_write && (cmd_index[`ALK_SCHED_TBL_OPER] || pending || bad_window));
  end

  // model of both banks
  logic [EW-1:0] bank_model[2][WINDOWS];
  logic [IW-1:0] cmd_slot;

  assign cmd_slot = cmd_index[IW-1:0];

  always @(posedge clk) begin
    if (rst) begin
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < WINDOWS; w++) bank_model[b][w] <= '0;
      end
    end else if (tbl_done && is_write && !refuse) begin
      bank_model[admin_model][cmd_slot] <= cmd_data[EW-1:0];
    end
  end

  // cycles handed over: the first one from a free start, free point of force, cycle time and
  // length, then every following cycle back to back
  logic           cycle_valid;
  logic           cycle_ready;
  logic [ TW-1:0] first_start;
  logic [ TW-1:0] first_from;
  logic [ TW-1:0] cycle_time;
  logic [ LW-1:0] cycle_len;
  logic [ TW-1:0] next_start;
  logic [ TW-1:0] cycle_start;
  logic [ TW-1:0] cycle_from;

  // the first cycle is handed over at a fixed cycle after reset, time enough for two table
  // writes and the swap; the slot phase and the schedule time it meets are set by its start
  localparam int HANDOVER = 12;
  logic [5:0] age;

  always @(posedge clk) begin
    if (rst) age <= '0;
    else if (age != '1) age <= age + 1'b1;
  end

  // the first cycle starts up to 4 us ahead and is in force from a point inside it; windows and
  // cycles longer than 4 us add nothing within the bound
  logic [TW-1:0] offer_start;
  logic [TW-1:0] offer_from;

  assign offer_start = now + TW'(offer_ahead);
  assign offer_from  = offer_start + TW'(offer_late);

  always @* begin
    if (!rst && age == 6'(HANDOVER)) begin
      assume (offer_len >= 1 && offer_len <= WINDOWS);
      assume (offer_cycle >= `ALK_RSV_MIN_NS);
      assume (offer_late < offer_cycle);
      assume (offer_from >= now + MARGIN_NS);
      for (int w = 0; w < WINDOWS; w++) begin
        if (w < offer_len)
          assume (bank_model[!admin_model][w][`ALK_RSV_DURATION] >= `ALK_RSV_MIN_NS);
      end
    end
  end

  always @* begin
    if (!rst && age == 6'(HANDOVER)) assume (swapped && !busy);
  end

  assign cycle_valid = cycle_ready && (handed || (!rst && age == 6'(HANDOVER)));
  assign cycle_start = handed ? next_start : offer_start;
  assign cycle_from  = handed ? next_start : offer_from;

  always @(posedge clk) begin
    if (rst) begin
      handed <= 1'b0;
    end else if (cycle_valid) begin
      handed <= 1'b1;
      if (!handed) begin
        first_start <= offer_start;
        first_from  <= offer_from;
        cycle_time  <= TW'(offer_cycle);
        cycle_len   <= offer_len;
        next_start  <= offer_start + TW'(offer_cycle);
      end else begin
        next_start <= next_start + cycle_time;
      end
    end
  end

  logic          walk_req;
  logic          walk_bank;
  logic [IW-1:0] walk_index;
  logic          walk_grant;
  logic [EW-1:0] walk_rdata;

  alk_sched_table #(
      .NUM_PORTS(N),
      .WINDOWS  (WINDOWS)
  ) u_table (
      .clk          (clk),
      .rst          (rst),
      .tbl_cmd_valid(tbl_cmd_valid),
      .tbl_cmd_table(`ALK_TBL_RESV),
      .tbl_cmd_op   (tbl_cmd_op),
      .tbl_cmd_index(tbl_cmd_index),
      .tbl_cmd_data (tbl_cmd_data),
      .tbl_done     (tbl_done),
      .tbl_status   (tbl_status),
      .tbl_index    (tbl_index),
      .tbl_rdata    (tbl_rdata),
      .pending      (pending),
      .bank_swap    (bank_swap),
      .walk_req     (walk_req),
      .walk_bank    (walk_bank),
      .walk_index   (walk_index),
      .walk_grant   (walk_grant),
      .walk_rdata   (walk_rdata),
      .admin_bank   (),
      .init_done    ()
  );

  alk_sched_walk #(
      .NUM_PORTS  (N),
      .FIFO_ADDR_W(RECORDS_W)
  ) u_walk (
      .clk         (clk),
      .rst         (rst),
      .slot_phase  (slot_phase),
      .sched_now   (now),
      .sched_epoch ('0),
      .step_pending(1'b0),
      .step_at     ('0),
      .step_offset ('0),
      .step_epoch  ('0),
      .view_time   (now + LOOKAHEAD),
      .view_epoch  ('0),
      .cycle_valid (cycle_valid),
      .cycle_ready (cycle_ready),
      .cycle_start (cycle_start),
      .cycle_end   (cycle_start + (handed ? cycle_time : TW'(offer_cycle))),
      .cycle_from  (cycle_from),
      .cycle_bank  (!admin_model),
      .cycle_len   (handed ? cycle_len : offer_len),
      .cycle_idle  (1'b0),
      .cycle_epoch ('0),
      .land_valid  (1'b0),
      .land_ready  (),
      .land_start  ('0),
      .land_end    ('0),
      .land_from   ('0),
      .land_bank   (1'b0),
      .land_len    ('0),
      .land_idle   (1'b0),
      .land_epoch  ('0),
      .cut_valid   (1'b0),
      .cut_end     ('0),
      .cut_epoch   ('0),
      .restart     (1'b0),
      .walk_req    (walk_req),
      .walk_bank   (walk_bank),
      .walk_index  (walk_index),
      .walk_grant  (walk_grant),
      .walk_rdata  (walk_rdata),
      .resv_valid  (resv_valid),
      .resv_classes(resv_classes),
      .resv_map    (resv_map)
  );

  // time of the first beat of the sampled slot at the crossbar, 15 cycles after the sample
  logic [TW-1:0] beat_time;

  assign beat_time = now + TW'((frac + 8'd225) >> 3);

  // cycle in force at the beat time; beat times advance by 15 ns a slot and cycles are at
  // least 32 ns long, so the model passes at most one cycle end per slot. Window k starts at the
  // cycle start plus the durations of windows 0 to k-1.
  logic [ TW-1:0] model_start;
  logic [ TW-1:0] model_end;
  logic [ TW-1:0] force_start;
  logic [ TW-1:0] window_start;
  logic [ IW-1:0] window;
  logic [ EW-1:0] entry;
  logic           passed_end;

  always @(posedge clk) begin
    if (cycle_valid && !handed) begin
      model_start <= offer_start;
      model_end   <= offer_start + TW'(offer_cycle);
    end else if (slot_phase == 3'd0 && handed && passed_end) begin
      model_start <= model_end;
      model_end   <= model_end + cycle_time;
    end
  end

  always_comb begin
    passed_end = beat_time >= model_end;
    force_start = passed_end ? model_end : model_start;
    window = '0;
    window_start = force_start;
    for (int w = 0; w < WINDOWS - 1; w++) begin
      window_start = window_start + TW'(bank_model[!admin_model][w][`ALK_RSV_DURATION]);
      if (w + 1 < cycle_len && beat_time >= window_start) window = IW'(w + 1);
    end
    entry = bank_model[!admin_model][window];
    exp_valid = handed && beat_time >= first_from;
    exp_classes = exp_valid ? entry[`ALK_RSV_CLASSES] : '0;
    exp_map = '0;
    for (int o = 0; o < N; o++) begin
      for (int i = 0; i < N; i++) begin
        exp_map[o*N+i] = exp_valid && entry[LSB+o*RW+PW] && entry[LSB+o*RW+:PW] == PW'(i);
      end
    end
  end

  // every reserved input and output at most once
  logic map_clash;

  alk_resv_map_chk #(
      .NUM_PORTS(N)
  ) u_map (
      .resv_map(resv_map),
      .clash   (map_clash)
  );

  // properties
  always @(posedge clk) begin
    if (started && !rst) begin
      a_window_in_force :
      assert (slot_phase != 3'd0 ||
          (resv_valid == exp_valid && resv_classes == exp_classes && resv_map == exp_map));
      a_map_one_to_one : assert (!map_clash);
      a_table_status :
      assert (!tbl_done || tbl_status == (refuse ? `ALK_TBL_ST_REFUSED : `ALK_TBL_ST_OK));
    end
  end

  // reachability
  always @(posedge clk) begin
    if (started && !rst) begin
      c_second_window : cover (slot_phase == 3'd0 && exp_valid && window == 1 && resv_map != '0);
      c_next_cycle :
      cover (slot_phase == 3'd0 && exp_valid && force_start > first_start && window == 0);
      c_refused : cover (tbl_done && tbl_status == `ALK_TBL_ST_REFUSED && is_write);
    end
  end

endmodule
