`timescale 1ns / 1ps
`include "alk_defs.vh"

module tb_xbar #(
    parameter int NUM_PORTS = 16
);

  localparam int N = NUM_PORTS;
  localparam int PW = `ALK_PORT_W;
  localparam int DW = `ALK_DATA_W;
  localparam int HW = `ALK_CH_W;

  logic clk = 1'b0;
  logic rst = 1'b1;
  bit rst_unit;

  always #0.9375 clk = ~clk;

  logic [N-1:0] s_valid;
  logic [N-1:0] s_first;
  logic [N*DW-1:0] s_data;
  logic [N*HW-1:0] s_hdr;
  logic [N-1:0] sel_valid;
  logic [N*PW-1:0] sel_in;
  logic [N-1:0] m_valid;
  logic [N-1:0] m_first;
  logic [N*DW-1:0] m_data;
  logic [N*HW-1:0] m_hdr;

  alk_xbar #(
      .NUM_PORTS(N)
  ) u_xbar (
      .clk         (clk),
      .rst         (rst),
      .s_cell_valid(s_valid),
      .s_cell_first(s_first),
      .s_cell_data (s_data),
      .s_cell_hdr  (s_hdr),
      .sel_valid   (sel_valid),
      .sel_in      (sel_in),
      .m_cell_valid(m_valid),
      .m_cell_first(m_first),
      .m_cell_data (m_data),
      .m_cell_hdr  (m_hdr)
  );

  int     errors;
  longint cells;
  longint idle_checks;

  // expected outputs for the next cycle
  bit              want_valid[N];
  bit              want_first[N];
  logic   [DW-1:0] want_data [N];
  logic   [HW-1:0] want_hdr  [N];

  // source model: random inputs, any output may pick any valid input
  task automatic stimulus();
    for (int i = 0; i < N; i++) begin
      s_valid[i] = $urandom_range(99) < 70;
      s_first[i] = $urandom_range(1);
      s_data[i*DW+:DW] = {$urandom(), $urandom()};
      s_hdr[i*HW+:HW] = $urandom();
    end
    for (int o = 0; o < N; o++) begin
      int src = $urandom_range(N - 1);
      sel_in[o*PW+:PW] = PW'(src);
      sel_valid[o] = s_valid[src] && $urandom_range(99) < 80;
    end
  endtask

  task automatic predict();
    for (int o = 0; o < N; o++) begin
      int src = int'(sel_in[o*PW+:PW]);
      want_valid[o] = sel_valid[o];
      want_first[o] = sel_valid[o] && s_first[src];
      want_data[o]  = s_data[src*DW+:DW];
      want_hdr[o]   = s_hdr[src*HW+:HW];
    end
  endtask

  task automatic check();
    for (int o = 0; o < N; o++) begin
      if (m_valid[o] !== want_valid[o] || m_first[o] !== want_first[o]) begin
        errors++;
        $error("output %0d valid/first %0b%0b, expected %0b%0b", o, m_valid[o], m_first[o],
               want_valid[o], want_first[o]);
      end else if (want_valid[o]) begin
        cells++;
        if (m_data[o*DW+:DW] !== want_data[o] || m_hdr[o*HW+:HW] !== want_hdr[o]) begin
          errors++;
          $error("output %0d data %h/%h, expected %h/%h", o, m_data[o*DW+:DW], m_hdr[o*HW+:HW],
                 want_data[o], want_hdr[o]);
        end
      end else begin
        idle_checks++;
      end
    end
  endtask

  initial begin
    errors = 0;
    cells = 0;
    idle_checks = 0;
    s_valid = '0;
    s_first = '0;
    s_data = '0;
    s_hdr = '0;
    sel_valid = '0;
    sel_in = '0;

    repeat (3) @(negedge clk);
    stimulus();
    @(negedge clk);

    // A reset drops whatever is on the outputs. The unit's logic sees rst through its reset stage,
    // as it was sampled at the edge before.
    rst = 1'b0;
    rst_unit = 1'b1;
    for (int cycle = 0; cycle < 4000; cycle++) begin
      predict();
      if (cycle == 2000) rst = 1'b1;
      if (cycle == 2003) rst = 1'b0;
      @(posedge clk);
      #0.1;
      if (rst_unit) begin
        for (int o = 0; o < N; o++) begin
          want_valid[o] = 0;
          want_first[o] = 0;
        end
      end
      rst_unit = rst;
      check();
      @(negedge clk);
      stimulus();
    end

    $display("cells %0d, idle outputs %0d", cells, idle_checks);
    if (cells == 0) begin
      errors++;
      $error("no cell crossed");
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(100_000);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
