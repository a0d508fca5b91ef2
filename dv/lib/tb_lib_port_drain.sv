`timescale 1ns / 1ps

module tb_lib_port_drain;

  localparam int WIDTH = 16;
  localparam int ADDR_W = 3;
  localparam int RESETS = 300;

  logic clk_core = 1'b0;
  logic mac_clk = 1'b0;
  logic rst_core;
  logic mac_rst;
  real  mac_half;

  always #0.9375 clk_core = ~clk_core;
  initial begin
    mac_half = 3.2 * (1.0 + 0.0001 * $urandom_range(0, 2) - 0.0001);
    #($urandom_range(0, 6400) / 1000.0);
    forever #(mac_half) mac_clk = ~mac_clk;
  end

  // reset trees as built at the top: one stage at the top and one in the unit on each side, and
  // the mac outputs held off from the reset input on
  logic port_rst_core;
  logic port_rst_mac_in;
  logic port_rst_mac;
  logic port_rst_mac_shadow;
  logic mac_rst_local;
  logic core_rst_local;
  logic mac_busy;

  alk_port_reset dut (
      .clk_core     (clk_core),
      .rst_core     (rst_core),
      .mac_clk      (mac_clk),
      .mac_rst      (mac_rst),
      .port_rst_core(port_rst_core),
      .port_rst_mac (port_rst_mac_in)
  );

  alk_reset_stage u_mac_top (
      .clk    (mac_clk),
      .rst_in (port_rst_mac_in),
      .rst_out(port_rst_mac)
  );

  alk_reset_stage u_mac_shadow (
      .clk    (mac_clk),
      .rst_in (port_rst_mac),
      .rst_out(port_rst_mac_shadow)
  );

  alk_reset_stage u_mac_unit (
      .clk    (mac_clk),
      .rst_in (port_rst_mac),
      .rst_out(mac_rst_local)
  );

  alk_reset_stage u_core_unit (
      .clk    (clk_core),
      .rst_in (port_rst_core),
      .rst_out(core_rst_local)
  );

  assign mac_busy = port_rst_mac_in || port_rst_mac || port_rst_mac_shadow;

  // a beat crossing and a record crossing out of the mac half. A record is made by an accepted
  // beat and written a cycle later, as the commit of a first beat is.
  logic             beat_valid;
  logic             beat_ready;
  logic [WIDTH-1:0] beat_data;
  logic             beat_rd_valid;
  logic [WIDTH-1:0] beat_rd_data;
  logic             rec_pend;
  logic [WIDTH-1:0] rec_data;
  logic             rec_ready;
  logic             rec_rd_valid;
  logic [WIDTH-1:0] rec_rd_data;

  alk_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_beats (
      .wr_clk  (mac_clk),
      .wr_rst  (mac_rst_local),
      .wr_valid(beat_valid),
      .wr_ready(beat_ready),
      .wr_data (beat_data),
      .rd_clk  (clk_core),
      .rd_rst  (core_rst_local),
      .rd_valid(beat_rd_valid),
      .rd_ready(!core_rst_local),
      .rd_data (beat_rd_data)
  );

  alk_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(2)
  ) u_records (
      .wr_clk  (mac_clk),
      .wr_rst  (mac_rst_local),
      .wr_valid(rec_pend),
      .wr_ready(rec_ready),
      .wr_data (rec_data),
      .rd_clk  (clk_core),
      .rd_rst  (core_rst_local),
      .rd_valid(rec_rd_valid),
      .rd_ready(1'b1),
      .rd_data (rec_rd_data)
  );

  // the mac client offers a beat in most cycles and the unit takes it while ready, as s_rx_tready
  logic             offer;
  logic [WIDTH-1:0] next_beat;
  logic [WIDTH-1:0] beats_sent      [$];
  logic [WIDTH-1:0] records_sent    [$];
  int               errors;
  int               beats_read;
  int               records_read;
  int               beats_lost;
  bit               core_episode;

  assign beat_valid = offer && !mac_busy && !mac_rst_local && beat_ready;
  assign beat_data  = next_beat;

  always @(posedge mac_clk) begin
    offer <= ($urandom_range(0, 99) < 80);
    if (beat_valid) begin
      beats_sent.push_back(next_beat);
      next_beat <= next_beat + 1'b1;
    end
    if (mac_rst_local) begin
      rec_pend <= 1'b0;
    end else begin
      if (rec_pend && rec_ready) begin
        records_sent.push_back(rec_data);
        rec_pend <= 1'b0;
      end
      if (beat_valid && beat_data[1:0] == 2'd0) begin
        rec_pend <= 1'b1;
        rec_data <= beat_data;
      end
    end
  end

  // the core half reads both crossings in every cycle out of reset and must find every word that
  // the mac half wrote, in order
  task automatic take(input logic [WIDTH-1:0] word, ref logic [WIDTH-1:0] sent[$], input string what);
    if (sent.size() == 0) begin
      $error("%s %0d read but never written", what, word);
      errors++;
    end else begin
      if (sent[0] != word) begin
        $error("%s %0d read where %0d was next", what, word, sent[0]);
        errors++;
      end
      void'(sent.pop_front());
    end
  endtask

  always @(posedge clk_core) begin
    if (beat_rd_valid && !core_rst_local) begin
      take(beat_rd_data, beats_sent, "beat");
      beats_read++;
    end
    if (rec_rd_valid && !core_rst_local) begin
      take(rec_rd_data, records_sent, "record");
      records_read++;
    end
  end

  // With both halves in reset the crossings clear. Whatever the mac half wrote and the core half
  // has not read is lost then, which only a core reset in the same episode allows.
  always @(posedge clk_core) begin
    if (rst_core) begin
      core_episode <= 1'b1;
    end else if (!port_rst_core && !core_rst_local && !mac_busy && !mac_rst_local) begin
      core_episode <= 1'b0;
    end
    if (core_rst_local && mac_rst_local && (beats_sent.size() != 0 || records_sent.size() != 0))
    begin
      if (!core_episode) begin
        $error("%0d beats and %0d records written by the mac half lost in a port reset",
               beats_sent.size(), records_sent.size());
        errors++;
        beats_lost += beats_sent.size();
      end
      beats_sent.delete();
      records_sent.delete();
    end
  end

  task automatic mac_pulse(input int cycles);
    @(posedge mac_clk);
    #0.2 mac_rst = 1'b1;
    repeat (cycles) @(posedge mac_clk);
    #0.2 mac_rst = 1'b0;
  endtask

  task automatic core_pulse(input int cycles);
    @(posedge clk_core);
    #0.1 rst_core = 1'b1;
    repeat (cycles) @(posedge clk_core);
    #0.1 rst_core = 1'b0;
  endtask

  task automatic wait_out();
    fork
      wait (!port_rst_core && !mac_busy && !core_rst_local && !mac_rst_local);
      begin
        #1000;
        $error("port still in reset 1 us after its inputs fell");
        errors++;
      end
    join_any
    disable fork;
  endtask

  int resets;

  initial begin
    rst_core    = 1'b1;
    mac_rst     = 1'b1;
    offer       = 1'b0;
    rec_pend    = 1'b0;
    next_beat   = '0;
    core_episode = 1'b1;
    repeat (6) @(posedge mac_clk);
    rst_core = 1'b0;
    mac_rst  = 1'b0;
    wait_out();

    for (resets = 0; resets < RESETS; resets++) begin
      repeat ($urandom_range(3, 40)) @(posedge mac_clk);
      #($urandom_range(0, 6400) / 1000.0);
      case ($urandom_range(0, 9))
        // a second mac_rst while the port is still in its reset sequence, at any point of it
        0, 1: begin
          fork
            mac_pulse($urandom_range(3, 6));
            begin
              repeat ($urandom_range(1, 40)) @(posedge clk_core);
              mac_pulse($urandom_range(3, 6));
            end
          join
        end
        // a second mac_rst soon after the core half has left reset
        2: begin
          mac_pulse(3);
          wait (!port_rst_core);
          repeat ($urandom_range(0, 12)) @(posedge clk_core);
          mac_pulse($urandom_range(3, 5));
        end
        // a core reset during a mac reset
        3: begin
          fork
            mac_pulse($urandom_range(3, 8));
            begin
              repeat ($urandom_range(0, 30)) @(posedge clk_core);
              core_pulse($urandom_range(3, 10));
            end
          join
        end
        4: core_pulse($urandom_range(3, 10));
        default: mac_pulse($urandom_range(3, 12));
      endcase
      wait_out();
    end

    offer = 1'b0;
    repeat (40) @(posedge mac_clk);
    if (beats_read < 1000 || records_read < 100) begin
      $error("only %0d beats and %0d records read", beats_read, records_read);
      errors++;
    end
    if (errors == 0) begin
      $display("%0d beats and %0d records checked across %0d resets", beats_read, records_read,
               resets);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    #3000000;
    $fatal(1, "watchdog after %0d resets", resets);
  end

endmodule
