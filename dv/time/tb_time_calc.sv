`timescale 1ns / 1ps
`include "alk_defs.vh"

module tb_time_calc;

  localparam int C = 18;
  localparam int LATENCY = `ALK_CALC_LATENCY;

  int errors = 0;
  int checked = 0;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #0.9375 clk = ~clk;

  logic [C-1:0] req_valid = '0;
  wire [C-1:0] req_ready;
  logic [C*64-1:0] req_base = '0;
  logic [C*32-1:0] req_cycle = '0;
  logic [C*64-1:0] req_now = '0;
  wire [C-1:0] resp_valid;
  wire resp_future;
  wire [63:0] resp_start;

  alk_time_calc #(
      .CLIENTS(C),
      .IDX_W  (5)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_base   (req_base),
      .req_cycle  (req_cycle),
      .req_now    (req_now),
      .resp_valid (resp_valid),
      .resp_future(resp_future),
      .resp_start (resp_start)
  );

  // expected start by plain 64-bit division
  longint unsigned want_start[C];
  bit want_future[C];
  longint taken_at[C];
  longint asked_at[C];
  bit busy[C];
  longint cycle_count = 0;
  longint worst_service = 0;
  longint worst_wait = 0;

  always @(posedge clk) cycle_count++;

  task automatic ask(int c, longint unsigned base, longint unsigned cycle, longint unsigned now);
    busy[c] = 1;
    want_future[c] = now < base;
    want_start[c] = now < base ? base : base + ((now - base) / cycle) * cycle;
    req_base[c*64+:64] <= base;
    req_cycle[c*32+:32] <= cycle[31:0];
    req_now[c*64+:64] <= now;
    req_valid[c] <= 1'b1;
    asked_at[c] = cycle_count;
  endtask

  always @(posedge clk) begin
    if (!rst) begin
      for (int c = 0; c < C; c++) begin
        if (req_valid[c] && req_ready[c]) begin
          req_valid[c] <= 1'b0;
          taken_at[c] = cycle_count;
        end
        if (resp_valid[c]) begin
          longint service, wait_total;
          service = cycle_count - taken_at[c];
          wait_total = cycle_count - asked_at[c];
          if (!busy[c]) begin errors++; $error("client %0d answered without a request", c); end
          if (resp_future !== want_future[c] || resp_start !== want_start[c]) begin
            errors++;
            $error("client %0d: start %0d future %0d, expected %0d %0d", c, resp_start, resp_future, want_start[c],
                   want_future[c]);
          end
          if (service > LATENCY) begin errors++; $error("client %0d served in %0d cycles", c, service); end
          if (service > worst_service) worst_service = service;
          if (wait_total > worst_wait) worst_wait = wait_total;
          busy[c] = 0;
          checked++;
        end
      end
      if ($countones(resp_valid) > 1) begin errors++; $error("two answers in one cycle"); end
    end
  end

  task automatic wait_all();
    bit any;
    do begin
      @(posedge clk);
      any = 0;
      foreach (busy[c]) any |= busy[c];
    end while (any);
  endtask

  function automatic longint unsigned random64();
    return {$urandom(), $urandom()};
  endfunction

  initial begin
    longint unsigned base, now;
    longint unsigned cycle;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    // corners on one client: now at the base, before it, a multiple of the cycle after it,
    // huge differences after a 1 s step, cycles of 32 ns and 4 s
    base = 64'd5_000_000_000;
    ask(0, base, 1000, base); wait_all();
    ask(0, base, 1000, base - 1); wait_all();
    ask(0, base, 1000, base + 7000); wait_all();
    ask(0, base, 1000, base + 6999); wait_all();
    ask(0, base, 32, base + 64'd1_000_000_031); wait_all();
    ask(0, 0, 32'hEE6B2800, 64'hFFFF_FFFF_FFFF_FFF0); wait_all();
    ask(0, 64'd1, 32'hFFFF_FFFF, 64'h7FFF_FFFF_FFFF_FFFF); wait_all();
    ask(0, 64'hFFFF_FFFF_FFFF_FFFF, 1, 0); wait_all();
    ask(0, 0, 1, 64'hFFFF_FFFF_FFFF_FFFF); wait_all();
    ask(0, 64'd123, 64'd4_000_000_000, 64'd1_000_000_000_123_456_789); wait_all();

    // random operands, every client at once, repeatedly
    for (int round = 0; round < 200; round++) begin
      for (int c = 0; c < C; c++) begin
        base = random64() >> $urandom_range(0, 40);
        case ($urandom_range(0, 4))
          0: cycle = 32;
          1: cycle = 64'd4_000_000_000;
          2: cycle = $urandom_range(1, 100);
          default: cycle = $urandom_range(1, 32'hFFFF_FFFF);
        endcase
        case ($urandom_range(0, 3))
          0: now = base - $urandom_range(0, 1000);
          1: now = base + cycle * $urandom_range(0, 1000);
          2: now = base + 64'd1_000_000_000 + $urandom_range(0, 10000);
          default: now = random64();
        endcase
        ask(c, base, cycle, now);
      end
      wait_all();
    end

    $display("%0d answers checked, worst service %0d cycles, worst wait with %0d clients asking %0d cycles (%0.2f us)",
             checked, worst_service, C, worst_wait, worst_wait * 1.875 / 1000.0);
    if (worst_wait > C * LATENCY) begin errors++; $error("a client waited %0d cycles", worst_wait); end
    if (checked != 10 + 200 * C) begin errors++; $error("only %0d answers", checked); end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $error("time-out");
    $finish;
  end

endmodule
