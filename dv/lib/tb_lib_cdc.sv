`timescale 1ns / 1ps

module tb_lib_cdc;

  localparam int WIDTH = 32;
  localparam int BUNDLES = 300;
  localparam int PULSES = 600;

  logic fast_clk = 1'b0;
  logic slow_clk = 1'b0;
  logic rst_core;
  logic mac_rst;
  logic fast_rst;
  logic slow_rst;

  always #0.9375 fast_clk = ~fast_clk;
  initial begin
    #0.71;
    forever #3.2 slow_clk = ~slow_clk;
  end

  alk_port_reset u_port_reset (
      .clk_core     (fast_clk),
      .rst_core     (rst_core),
      .mac_clk      (slow_clk),
      .mac_rst      (mac_rst),
      .port_rst_core(fast_rst),
      .port_rst_mac (slow_rst)
  );

  // bundles both ways
  logic             fs_valid;
  logic             fs_ready;
  logic [WIDTH-1:0] fs_data;
  logic             fs_out_valid;
  logic [WIDTH-1:0] fs_out_data;
  logic             sf_valid;
  logic             sf_ready;
  logic [WIDTH-1:0] sf_data;
  logic             sf_out_valid;
  logic [WIDTH-1:0] sf_out_data;

  alk_cdc_bundle #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(32'h0000_0200)
  ) u_bundle_fs (
      .src_clk  (fast_clk),
      .src_rst  (fast_rst),
      .src_valid(fs_valid),
      .src_ready(fs_ready),
      .src_data (fs_data),
      .dst_clk  (slow_clk),
      .dst_rst  (slow_rst),
      .dst_valid(fs_out_valid),
      .dst_data (fs_out_data)
  );

  alk_cdc_bundle #(
      .WIDTH(WIDTH)
  ) u_bundle_sf (
      .src_clk  (slow_clk),
      .src_rst  (slow_rst),
      .src_valid(sf_valid),
      .src_ready(sf_ready),
      .src_data (sf_data),
      .dst_clk  (fast_clk),
      .dst_rst  (fast_rst),
      .dst_valid(sf_out_valid),
      .dst_data (sf_out_data)
  );

  // pulses both ways
  logic fs_pulse;
  logic fs_out_pulse;
  logic sf_pulse;
  logic sf_out_pulse;

  alk_cdc_pulse u_pulse_fs (
      .src_clk  (fast_clk),
      .src_rst  (fast_rst),
      .src_pulse(fs_pulse),
      .dst_clk  (slow_clk),
      .dst_rst  (slow_rst),
      .dst_pulse(fs_out_pulse)
  );

  alk_cdc_pulse u_pulse_sf (
      .src_clk  (slow_clk),
      .src_rst  (slow_rst),
      .src_pulse(sf_pulse),
      .dst_clk  (fast_clk),
      .dst_rst  (fast_rst),
      .dst_pulse(sf_out_pulse)
  );

  int errors;
  int fs_sent, fs_got, sf_sent, sf_got;
  int fs_pulses_sent, fs_pulses_got, sf_pulses_sent, sf_pulses_got;
  logic [WIDTH-1:0] fs_expect[$];
  logic [WIDTH-1:0] sf_expect[$];
  int fs_burst;
  int fs_cooldown;
  int pulses_total;
  bit traffic;

  // fast source: bundles and bursts of pulses, sent only while out of reset
  always @(posedge fast_clk) begin
    if (fast_rst) begin
      fs_valid <= 1'b0;
      fs_pulse <= 1'b0;
      fs_burst <= 0;
      fs_cooldown <= 0;
    end else begin
      if (fs_valid && fs_ready) begin
        fs_expect.push_back(fs_data);
        fs_sent++;
      end
      if (!fs_valid || fs_ready) begin
        fs_valid <= traffic && ($urandom_range(0, 3) == 0);
        fs_data  <= $urandom;
      end
      if (fs_pulse) fs_pulses_sent++;
      // bursts of up to 6 back-to-back pulses, then a long gap for the slow side to drain
      if (fs_burst > 0) begin
        fs_pulse <= 1'b1;
        fs_burst <= fs_burst - 1;
        fs_cooldown <= 40;
      end else if (fs_cooldown > 0) begin
        fs_pulse    <= 1'b0;
        fs_cooldown <= fs_cooldown - 1;
      end else if (traffic && $urandom_range(0, 9) == 0) begin
        fs_burst <= $urandom_range(0, 5);
        fs_pulse <= 1'b1;
      end else begin
        fs_pulse <= 1'b0;
      end
    end
  end

  always @(posedge slow_clk) begin
    if (slow_rst) begin
      sf_valid <= 1'b0;
      sf_pulse <= 1'b0;
    end else begin
      if (sf_valid && sf_ready) begin
        sf_expect.push_back(sf_data);
        sf_sent++;
      end
      if (!sf_valid || sf_ready) begin
        sf_valid <= traffic && $urandom_range(0, 1);
        sf_data  <= $urandom;
      end
      if (sf_pulse) sf_pulses_sent++;
      sf_pulse <= traffic && $urandom_range(0, 1);
    end
  end

  // destinations
  always @(posedge slow_clk) begin
    if (!slow_rst) begin
      if (fs_out_valid) begin
        if (fs_expect.size() == 0) begin
          $error("fast to slow: bundle %h not sent", fs_out_data);
          errors++;
        end else begin
          if (fs_out_data !== fs_expect[0]) begin
            $error("fast to slow: got %h, expected %h", fs_out_data, fs_expect[0]);
            errors++;
          end
          void'(fs_expect.pop_front());
        end
        fs_got++;
      end
      if (fs_out_pulse) fs_pulses_got++;
    end
  end

  always @(posedge fast_clk) begin
    if (!fast_rst) begin
      if (sf_out_valid) begin
        if (sf_expect.size() == 0) begin
          $error("slow to fast: bundle %h not sent", sf_out_data);
          errors++;
        end else begin
          if (sf_out_data !== sf_expect[0]) begin
            $error("slow to fast: got %h, expected %h", sf_out_data, sf_expect[0]);
            errors++;
          end
          void'(sf_expect.pop_front());
        end
        sf_got++;
      end
      if (sf_out_pulse) sf_pulses_got++;
    end
  end

  // the output keeps the last bundle between pulses
  logic [WIDTH-1:0] fs_last;
  always @(posedge slow_clk) begin
    if (slow_rst) begin
      fs_last <= 32'h0000_0200;
    end else begin
      if (!fs_out_valid && fs_out_data !== fs_last) begin
        $error("fast to slow: output changed without dst_valid");
        errors++;
      end
      if (fs_out_valid) fs_last <= fs_out_data;
    end
  end

  task automatic drain_and_check(input string phase);
    traffic = 0;
    repeat (60) @(posedge slow_clk);
    if (fs_expect.size() != 0 || sf_expect.size() != 0) begin
      $error("%s: %0d and %0d bundles never arrived", phase, fs_expect.size(), sf_expect.size());
      errors++;
    end
    if (fs_pulses_got != fs_pulses_sent || sf_pulses_got != sf_pulses_sent) begin
      $error("%s: pulses fast to slow %0d of %0d, slow to fast %0d of %0d", phase, fs_pulses_got,
             fs_pulses_sent, sf_pulses_got, sf_pulses_sent);
      errors++;
    end
  endtask

  task automatic clear_counts();
    pulses_total += fs_pulses_got + sf_pulses_got;
    fs_expect.delete();
    sf_expect.delete();
    fs_pulses_sent = 0;
    fs_pulses_got  = 0;
    sf_pulses_sent = 0;
    sf_pulses_got  = 0;
  endtask

  initial begin
    traffic  = 0;
    rst_core = 1'b1;
    mac_rst  = 1'b1;
    repeat (6) @(posedge slow_clk);
    rst_core <= 1'b0;
    mac_rst  <= 1'b0;
    wait (!fast_rst && !slow_rst);
    @(posedge slow_clk);
    if (fs_out_data !== 32'h0000_0200) begin
      $error("bundle output %h after reset, expected the reset value", fs_out_data);
      errors++;
    end

    for (int round = 0; round < 4; round++) begin
      traffic = 1;
      repeat (2000) @(posedge slow_clk);
      drain_and_check("traffic");

      // reset in mid-traffic, alternating sides; what was in flight is discarded
      traffic = 1;
      repeat ($urandom_range(1, 40)) @(posedge fast_clk);
      if (round % 2 == 0) begin
        @(posedge fast_clk) rst_core <= 1'b1;
        @(posedge fast_clk) rst_core <= 1'b0;
      end else begin
        @(posedge slow_clk) mac_rst <= 1'b1;
        @(posedge slow_clk) mac_rst <= 1'b0;
      end
      traffic = 0;
      wait (fast_rst && slow_rst);
      clear_counts();
      wait (!fast_rst && !slow_rst);
      repeat (20) @(posedge slow_clk);
      if (fs_out_valid || sf_out_valid || fs_pulses_got != 0 || sf_pulses_got != 0) begin
        $error("a crossing delivered something after the port reset");
        errors++;
      end
      clear_counts();
    end

    if (fs_got < BUNDLES || sf_got < BUNDLES || pulses_total < PULSES) begin
      $error("too little traffic: %0d and %0d bundles", fs_got, sf_got);
      errors++;
    end
    if (errors == 0) begin
      $display("bundles %0d fast to slow, %0d slow to fast, %0d pulses", fs_got, sf_got,
               pulses_total);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    #500000;
    $fatal(1, "watchdog");
  end

endmodule
