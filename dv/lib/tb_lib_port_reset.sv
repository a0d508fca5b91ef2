`timescale 1ns / 1ps

module tb_lib_port_reset;

  localparam int EPISODES = 200;
  localparam int CORE_GAPS[6] = '{0, 1, 2, 3, 5, 8};

  logic clk_core = 1'b0;
  logic mac_clk = 1'b0;
  logic rst_core;
  logic mac_rst;
  logic port_rst_core;
  logic port_rst_mac;
  real  mac_half;

  always #0.9375 clk_core = ~clk_core;
  initial begin
    mac_half = $test$plusargs("fast_mac") ? 0.41 : 3.2;
    #0.53;
    forever #(mac_half) mac_clk = ~mac_clk;
  end

  alk_port_reset dut (
      .clk_core     (clk_core),
      .rst_core     (rst_core),
      .mac_clk      (mac_clk),
      .mac_rst      (mac_rst),
      .port_rst_core(port_rst_core),
      .port_rst_mac (port_rst_mac)
  );

  int errors;
  int episodes;
  int core_overlap;
  int mac_overlap;
  int core_inputs_low;
  int mac_inputs_low;
  realtime core_input_time;
  realtime mac_input_time;
  bit core_wait;
  bit mac_wait;

  // from a random state with only rst_core at power-up, either half can leave the first reset
  // early, and the episode checks start once the port has been out of reset
  bit settled = !$test$plusargs("core_reset_only");

  always @(posedge clk_core) if (!port_rst_core && !port_rst_mac) settled <= 1'b1;

  // measure each reset episode on both clocks, independently of the bound checker
  always @(posedge clk_core) begin
    if (rst_core || mac_rst) begin
      core_inputs_low <= 0;
    end else begin
      core_inputs_low <= core_inputs_low + 1;
    end
    if (port_rst_core && port_rst_mac) core_overlap <= core_overlap + 1;
    if ($fell(port_rst_core)) begin
      if (core_overlap < 2 && settled) begin
        $error("core half left reset after %0d overlapping core cycles", core_overlap);
        errors++;
      end
      if (($past(rst_core) || $past(mac_rst)) && settled) begin
        $error("core half left reset with an input high");
        errors++;
      end
      core_overlap <= 0;
      episodes++;
    end
  end

  always @(posedge mac_clk) begin
    if (port_rst_core && port_rst_mac) mac_overlap <= mac_overlap + 1;
    if ($fell(port_rst_mac)) begin
      if (mac_overlap < 2 && settled) begin
        $error("mac half left reset after %0d overlapping mac cycles", mac_overlap);
        errors++;
      end
      if ($past(mac_rst) && settled) begin
        $error("mac half left reset with mac_rst high");
        errors++;
      end
      mac_overlap <= 0;
    end
  end

  // every input pulse must put both halves in reset within a bound
  always @(posedge clk_core)
    if (rst_core) begin
      core_input_time = $realtime;
      core_wait = 1;
    end
  always @(posedge mac_clk)
    if (mac_rst) begin
      mac_input_time = $realtime;
      mac_wait = 1;
    end

  always @(posedge clk_core) begin
    if (core_wait && port_rst_core && port_rst_mac) core_wait = 0;
    if (mac_wait && port_rst_core && port_rst_mac) mac_wait = 0;
    if (core_wait && $realtime - core_input_time > 40.0) begin
      $error("rst_core at %0t did not reset both halves", core_input_time);
      errors++;
      core_wait = 0;
    end
    if (mac_wait && $realtime - mac_input_time > 40.0) begin
      $error("mac_rst at %0t did not reset both halves", mac_input_time);
      errors++;
      mac_wait = 0;
    end
  end

  task automatic core_pulse(input int cycles);
    @(posedge clk_core) rst_core <= 1'b1;
    repeat (cycles) @(posedge clk_core);
    rst_core <= 1'b0;
  endtask

  task automatic mac_pulse(input int cycles);
    @(posedge mac_clk) mac_rst <= 1'b1;
    repeat (cycles) @(posedge mac_clk);
    mac_rst <= 1'b0;
  endtask

  // entries into reset of each half, and the order of release, for one isolated pulse
  int core_entries;
  int mac_entries;
  realtime core_fall;
  realtime mac_fall;

  always @(posedge clk_core) if ($rose(port_rst_core)) core_entries++;
  always @(posedge mac_clk) if ($rose(port_rst_mac)) mac_entries++;
  realtime mac_rise;

  always @(posedge port_rst_mac) mac_rise = $realtime;

  // the core half never leaves reset while mac_rst or its asynchronously set copy is high
  always @(negedge port_rst_core) begin
    core_fall = $realtime;
    if (mac_rst || dut.mac_rst_at_core) begin
      $error("core half left reset with mac_rst seen high");
      errors++;
    end
  end
  always @(negedge port_rst_mac) mac_fall = $realtime;

  task automatic isolated(input bit core_side);
    core_entries = 0;
    mac_entries  = 0;
    if (core_side) core_pulse(1);
    else mac_pulse(1);
    expect_release();
    repeat (4) @(posedge mac_clk);
    if (core_entries != 1 || mac_entries != 1) begin
      $error("one pulse gave %0d core and %0d mac reset entries", core_entries, mac_entries);
      errors++;
    end
    if (!(core_fall < mac_fall)) begin
      $error("mac half left reset before the core half");
      errors++;
    end
  endtask

  // mac_rst glitch while an acknowledge crosses, then a core pulse soon after the release.
  // The glitch falls between two mac edges to let the core see its end before the mac half.
  task automatic mac_glitch_in_handshake(input int mac_delay, input int core_gap);
    core_pulse(1);
    wait (port_rst_mac);
    repeat (mac_delay) @(posedge mac_clk);
    #(mac_half / 4) mac_rst = 1'b1;
    #(mac_half / 2) mac_rst = 1'b0;
    expect_release();
    repeat (core_gap) @(posedge clk_core);
    isolated(1);
  endtask

  // a second mac_rst of a glitch or one to three MAC cycles, placed just after the MAC half raised
  // its acknowledge, at core phases 0.1 ns apart
  task automatic mac_after_ack(input int mac_delay, input int cycles, input real phase);
    mac_pulse(3);
    wait (dut.ack_reg);
    repeat (mac_delay) @(posedge mac_clk);
    #(phase) mac_rst = 1'b1;
    if (cycles == 0) #1.0;
    else repeat (cycles) @(posedge mac_clk);
    #0.2 mac_rst = 1'b0;
    expect_release();
  endtask

  // a core reset shortly after the core half has left a mac_rst sequence must reset the MAC half
  // again, and the core half leaves only after that
  task automatic core_after_leave(input int gap, input int cycles);
    realtime core_start;
    mac_pulse(3);
    wait (port_rst_core);
    wait (!port_rst_core);
    repeat (gap) @(posedge clk_core);
    core_start = $realtime;
    core_pulse(cycles);
    expect_release();
    if (!(mac_rise > core_start && core_fall > mac_rise)) begin
      $error("core reset at %0t did not put the mac half in reset again before the core half left",
             core_start);
      errors++;
    end
  endtask

  // both halves must come out of reset once the inputs stay low
  task automatic expect_release();
    fork
      begin
        wait (!port_rst_core && !port_rst_mac);
      end
      begin
        #500;
        $error("port still in reset 500 ns after the inputs went low");
        errors++;
      end
    join_any
    disable fork;
  endtask

  initial begin
    rst_core = 1'b1;
    mac_rst  = !$test$plusargs("core_reset_only");
    repeat (4) @(posedge mac_clk);
    rst_core <= 1'b0;
    mac_rst  <= 1'b0;
    expect_release();

    for (int mac_delay = 0; mac_delay < 8; mac_delay++) begin
      foreach (CORE_GAPS[i]) mac_glitch_in_handshake(mac_delay, CORE_GAPS[i]);
    end

    for (int mac_delay = 0; mac_delay < 3; mac_delay++) begin
      for (int cycles = 0; cycles < 4; cycles++) begin
        for (int step = 0; step < 64; step++) mac_after_ack(mac_delay, cycles, 0.1 * step);
      end
    end

    for (int gap = 0; gap <= 10; gap++) begin
      for (int cycles = 3; cycles <= 12; cycles++) core_after_leave(gap, cycles);
    end

    // one-cycle pulses on each side alone
    repeat (20) begin
      isolated(1);
      repeat ($urandom_range(0, 30)) @(posedge clk_core);
      isolated(0);
    end

    // random mixes, including pulses that land while the port is leaving reset
    while (episodes < EPISODES) begin
      fork
        if ($urandom_range(0, 1)) begin
          repeat ($urandom_range(0, 20)) @(posedge clk_core);
          core_pulse($urandom_range(1, 3) == 1 ? 1 : $urandom_range(1, 40));
        end
        if ($urandom_range(0, 1)) begin
          repeat ($urandom_range(0, 6)) @(posedge mac_clk);
          mac_pulse($urandom_range(1, 3) == 1 ? 1 : $urandom_range(1, 10));
        end
      join
      if ($urandom_range(0, 3) != 0) expect_release();
      else repeat ($urandom_range(0, 8)) @(posedge clk_core);
    end
    expect_release();

    if (errors == 0) begin
      $display("%0d reset episodes checked", episodes);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog: %0d episodes", episodes);
  end

endmodule
