`timescale 1ns / 1fs
`include "alk_defs.vh"

module tb_tsel;

  localparam int NC = `ALK_NUM_CLASSES;
  localparam int LW = `ALK_LEN_W;
  localparam longint ORIGIN = 64'd1_700_000_000_000_000_000;

  int errors = 0;
  string test_name;

  // clocks, resets and the ideal time that the master and the replica both read
  real mac_ppm;
  logic clk_core = 1'b0;
  logic mac_clk = 1'b0;
  logic rst_core = 1'b1;
  logic mac_rst = 1'b1;
  wire port_rst_core;
  wire port_rst_mac;

  initial begin
    #(($urandom % 1000) * 0.001);
    forever #(1.875 / 2.0) clk_core = ~clk_core;
  end

  initial begin
    mac_ppm = real'(int'($urandom % 201) - 100);
    #(($urandom % 6400) * 0.001);
    forever #(6.4 * (1.0 + mac_ppm * 1e-6) / 2.0) mac_clk = ~mac_clk;
  end

  alk_port_reset u_port_reset (
      .clk_core     (clk_core),
      .rst_core     (rst_core),
      .mac_clk      (mac_clk),
      .mac_rst      (mac_rst),
      .port_rst_core(port_rst_core),
      .port_rst_mac (port_rst_mac)
  );

  function automatic longint now_ns();
    return ORIGIN + longint'($realtime);
  endfunction

  logic [63:0] sched_now = ORIGIN;
  logic [63:0] mac_sched_ns = ORIGIN;

  always @(posedge clk_core) begin
    #0.01;
    sched_now = 64'(now_ns());
  end

  always @(posedge mac_clk) begin
    #0.01;
    mac_sched_ns = 64'(now_ns());
  end

  // unit under test
  logic commit_valid = 1'b0;
  logic [63:0] commit_time = '0;
  logic [63:0] adm_base = '0;
  logic [31:0] adm_cycle = '0;
  logic [31:0] adm_ext = '0;
  logic [10:0] adm_len = '0;
  logic [8:0] adm_ctrl = '0;
  wire calc_req_valid;
  logic calc_req_ready = 1'b0;
  wire [63:0] calc_req_base;
  wire [31:0] calc_req_cycle;
  wire [63:0] calc_req_now;
  logic calc_resp_valid = 1'b0;
  logic calc_resp_future = 1'b0;
  logic [63:0] calc_resp_start = '0;
  logic tbl_cmd_valid = 1'b0;
  logic [3:0] tbl_cmd_table = '0;
  logic [2:0] tbl_cmd_op = '0;
  logic [15:0] tbl_cmd_index = '0;
  logic [127:0] tbl_cmd_data = '0;
  wire tbl_done;
  wire [1:0] tbl_status;
  wire [15:0] tbl_index;
  wire [127:0] tbl_rdata;
  wire sch_pending;
  wire [63:0] sch_change_time;
  wire [63:0] sch_oper_base;
  wire [31:0] sch_oper_cycle;
  wire [31:0] sch_oper_ext;
  wire [10:0] sch_oper_len;
  wire sch_oper_valid;
  wire evt_change_error;
  wire fetch_valid;
  wire [2:0] fetch_class;
  wire fetch_channel;
  wire [31:0] tsel_status;
  wire tsel_evt_hold;
  wire [2:0] tsel_evt_hold_class;
  wire [1:0] launch;
  wire [2*LW-1:0] launch_len;
  wire [1:0] flush;
  wire [3:0] flush_frames;
  wire tx_hold;
  logic [`ALK_MACCFG_W-1:0] mac_cfg = '0;

  alk_tsel #(
      .PORT_ID(0)
  ) u_tsel (
      .clk_core           (clk_core),
      .rst_core           (rst_core),
      .port_rst_core      (port_rst_core),
      .sched_now          (sched_now),
      .sched_epoch        (4'd0),
      .step_pending       (1'b0),
      .step_at            (64'd0),
      .step_offset        (64'd0),
      .step_epoch         (4'd0),
      .step_apply         (1'b0),
      .commit_valid       (commit_valid),
      .commit_time        (commit_time),
      .adm_base           (adm_base),
      .adm_cycle          (adm_cycle),
      .adm_ext            (adm_ext),
      .adm_len            (adm_len),
      .adm_ctrl           (adm_ctrl),
      .calc_req_valid     (calc_req_valid),
      .calc_req_ready     (calc_req_ready),
      .calc_req_base      (calc_req_base),
      .calc_req_cycle     (calc_req_cycle),
      .calc_req_now       (calc_req_now),
      .calc_resp_valid    (calc_resp_valid),
      .calc_resp_future   (calc_resp_future),
      .calc_resp_start    (calc_resp_start),
      .tbl_cmd_valid      (tbl_cmd_valid),
      .tbl_cmd_table      (tbl_cmd_table),
      .tbl_cmd_op         (tbl_cmd_op),
      .tbl_cmd_index      (tbl_cmd_index),
      .tbl_cmd_data       (tbl_cmd_data),
      .tbl_done           (tbl_done),
      .tbl_status         (tbl_status),
      .tbl_index          (tbl_index),
      .tbl_rdata          (tbl_rdata),
      .sch_pending        (sch_pending),
      .sch_change_time    (sch_change_time),
      .sch_oper_base      (sch_oper_base),
      .sch_oper_cycle     (sch_oper_cycle),
      .sch_oper_ext       (sch_oper_ext),
      .sch_oper_len       (sch_oper_len),
      .sch_oper_valid     (sch_oper_valid),
      .evt_change_error   (evt_change_error),
      .head_valid         ('0),
      .head_len           ('0),
      .head_count         (4'd0),
      .m_fetch_valid      (fetch_valid),
      .m_fetch_ready      (1'b0),
      .m_fetch_class      (fetch_class),
      .m_fetch_channel    (fetch_channel),
      .cfg_tsel           ('0),
      .tsel_status        (tsel_status),
      .tsel_evt_hold      (tsel_evt_hold),
      .tsel_evt_hold_class(tsel_evt_hold_class),
      .mac_clk            (mac_clk),
      .port_rst_mac       (port_rst_mac),
      .mac_sched_ns       (mac_sched_ns),
      .mac_epoch          (4'd0),
      .mac_step_pending   (1'b0),
      .mac_step_at        (64'd0),
      .mac_time_valid     (1'b1),
      .mac_cfg            (mac_cfg),
      .mac_pause_req      (8'hff),
      .pfc_req            (),
      .launch             (launch),
      .launch_len         (launch_len),
      .flush              (flush),
      .flush_frames       (flush_frames),
      .chan_head_ready    (2'b00),
      .chan_frame_done    (2'b00),
      .chan_busy          (2'b00),
      .chan_first_waiting (2'b00),
      .tx_hold            (tx_hold)
  );

  // cycle-start calculator, 3 to 40 cycles per request
  initial begin
    forever begin
      longint unsigned base;
      longint unsigned now;
      longint unsigned cycle;
      @(posedge clk_core);
      if (rst_core || !calc_req_valid) continue;
      base = calc_req_base;
      now = calc_req_now;
      cycle = calc_req_cycle;
      calc_req_ready <= 1'b1;
      @(posedge clk_core);
      calc_req_ready <= 1'b0;
      repeat ($urandom_range(38, 3)) @(posedge clk_core);
      calc_resp_valid <= 1'b1;
      calc_resp_future <= now < base;
      calc_resp_start <= (now < base) ? base : base + ((now - base) / cycle) * cycle;
      @(posedge clk_core);
      calc_resp_valid <= 1'b0;
    end
  end

  // gate list, written through table 7 and kept for the model
  int list_len;
  longint unsigned interval[256];
  logic [7:0] states[256];
  logic [7:0] initial_states;
  longint unsigned current_time;
  longint unsigned change_time;
  bit committed = 0;

  task automatic write_entry(input int index);
    logic [127:0] data;
    data = '0;
    data[`ALK_GCE_STATES] = states[index];
    data[`ALK_GCE_OP] = `ALK_GOP_SET;
    data[`ALK_GCE_INTERVAL] = 32'(interval[index]);
    @(posedge clk_core);
    tbl_cmd_valid <= 1'b1;
    tbl_cmd_table <= `ALK_TBL_GCL;
    tbl_cmd_op <= `ALK_TBL_OP_WRITE;
    tbl_cmd_index <= 16'(index);
    tbl_cmd_data <= data;
    @(posedge clk_core);
    tbl_cmd_valid <= 1'b0;
    while (!tbl_done) @(posedge clk_core);
    if (tbl_status != `ALK_TBL_ST_OK) begin
      errors++;
      $error("entry %0d refused", index);
    end
  endtask

  // the state in force at t: open before the commit, the initial states until the change, then
  // the list from the change time on
  function automatic logic [7:0] list_state(input longint unsigned t);
    longint unsigned cycle;
    longint unsigned offset;
    if (!committed || t < current_time) return 8'hff;
    if (t < change_time) return initial_states;
    cycle = 0;
    for (int i = 0; i < list_len; i++) cycle += interval[i];
    offset = (t - change_time) % cycle;
    for (int i = 0; i < list_len; i++) begin
      if (offset < interval[i]) return states[i];
      offset -= interval[i];
    end
    return states[list_len-1];
  endfunction

  // every MAC cycle once the launcher is ready
  int compared = 0;
  int mismatches = 0;
  int changes = 0;
  logic [7:0] last_seen = 8'hff;

  always @(posedge mac_clk) begin
    logic [7:0] dut;
    logic [7:0] expect_states;
    if (!port_rst_mac && u_tsel.u_egress.u_gate.ready_reg) begin
      dut = u_tsel.u_egress.u_gate.gate_state;
      expect_states = list_state(mac_sched_ns + `ALK_TS_GATE_LEAD_NS);
      compared++;
      if (dut != last_seen) changes++;
      last_seen = dut;
      if (dut !== expect_states) begin
        mismatches++;
        if (mismatches < 6)
          $error("replica %0d ns: gate states %02x, list gives %02x", mac_sched_ns, dut, expect_states);
      end
    end
  end

  task automatic wait_core(input int cycles);
    repeat (cycles) @(posedge clk_core);
  endtask

  task automatic mac_reset();
    @(posedge mac_clk);
    #0.02;
    mac_rst = 1'b1;
    repeat (3) @(posedge mac_clk);
    #0.02;
    mac_rst = 1'b0;
  endtask

  initial begin
    longint unsigned cycle_sum;
    if (!$value$plusargs("test=%s", test_name)) test_name = "list";
    repeat (8) @(posedge clk_core);
    rst_core = 1'b0;
    mac_rst = 1'b0;
    mac_cfg[`ALK_MACCFG_DELIVERED] = 1'b1;
    mac_cfg[`ALK_MACCFG_TX_EN] = 1'b1;
    wait (!port_rst_core && !port_rst_mac);
    wait_core(2000);

    // a list of 6 to 12 entries of 200 to 900 ns, base time in the past
    list_len = 6 + $urandom % 7;
    cycle_sum = 0;
    for (int i = 0; i < list_len; i++) begin
      interval[i] = 200 + $urandom % 700;
      states[i] = 8'($urandom);
      cycle_sum += interval[i];
      write_entry(i);
    end
    initial_states = 8'($urandom);
    @(posedge clk_core);
    current_time = sched_now + `ALK_COMMIT_LEAD_NS;
    adm_base <= sched_now - 12345;
    adm_cycle <= 32'(cycle_sum);
    adm_ext <= 32'd0;
    adm_len <= 11'(list_len);
    adm_ctrl <= {1'b1, initial_states};
    commit_time <= current_time;
    commit_valid <= 1'b1;
    @(posedge clk_core);
    commit_valid <= 1'b0;
    change_time = adm_base + ((current_time - adm_base + cycle_sum - 1) / cycle_sum) * cycle_sum;
    committed = 1;
    $display("list of %0d entries, cycle %0d ns, commit at %0d, change at %0d", list_len, cycle_sum,
             current_time, change_time);

    // run through the change and many cycles, reset the MAC domain twice in between
    while (now_ns() < change_time + 20 * cycle_sum) @(posedge clk_core);
    mac_reset();
    while (now_ns() < change_time + 40 * cycle_sum) @(posedge clk_core);
    mac_reset();
    while (now_ns() < change_time + 60 * cycle_sum) @(posedge clk_core);

    $display("%0d MAC cycles compared, %0d changes of the gate states, %0d mismatches (MAC %0.0f ppm)",
             compared, changes, mismatches, mac_ppm);
    errors += mismatches;
    if (compared < 10000 || changes < 40) begin
      errors++;
      $error("too little compared");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
