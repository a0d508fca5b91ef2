`timescale 1ns / 1ps

module tb_lib_fifo;

  localparam int WIDTH = 16;
  localparam int ADDR_W = 3;
  localparam int DEPTH = 1 << ADDR_W;
  localparam int TRANSFERS = 3000;

  logic             clk = 1'b0;
  logic             rst;
  logic             wr_valid;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic             rd_valid;
  logic             rd_ready;
  logic [WIDTH-1:0] rd_data;
  logic [ ADDR_W:0] count;

  logic [WIDTH-1:0] model      [$];
  int               received;
  int               errors;
  int               full_seen;
  int               cycles;

  always #1 clk = ~clk;

  alk_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .count   (count)
  );

  // stimulus and scoreboard
  always @(posedge clk) begin
    if (!rst) begin
      if (count != model.size()) begin
        $error("count %0d, model holds %0d", count, model.size());
        errors++;
      end
      if (rd_valid != (model.size() != 0)) begin
        $error("rd_valid %0b with %0d entries", rd_valid, model.size());
        errors++;
      end
      if (wr_ready != (model.size() < DEPTH)) begin
        $error("wr_ready %0b with %0d entries", wr_ready, model.size());
        errors++;
      end
      if (model.size() == DEPTH) full_seen++;
      if (rd_valid && rd_ready) begin
        if (rd_data !== model[0]) begin
          $error("read %h, expected %h", rd_data, model[0]);
          errors++;
        end
        void'(model.pop_front());
        received++;
      end
      if (wr_valid && wr_ready) model.push_back(wr_data);
    end
  end

  // phases: fill, drain, then random
  always @(negedge clk) begin
    int phase;
    phase = (cycles / 500) % 3;
    wr_valid <= (phase == 0) ? ($urandom_range(
        0, 9
    ) < 8) : (phase == 1) ? ($urandom_range(
        0, 9
    ) < 2) : $urandom_range(
        0, 1
    );
    rd_ready <= (phase == 0) ? ($urandom_range(
        0, 9
    ) < 2) : (phase == 1) ? ($urandom_range(
        0, 9
    ) < 8) : $urandom_range(
        0, 1
    );
    wr_data <= $urandom;
    cycles++;
  end

  initial begin
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    wait (received >= TRANSFERS);
    @(posedge clk);
    if (full_seen == 0) begin
      $error("fifo never filled");
      errors++;
    end
    if (errors == 0) begin
      $display("%0d transfers checked, full in %0d cycles", received, full_seen);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "watchdog: %0d of %0d transfers", received, TRANSFERS);
  end

endmodule
