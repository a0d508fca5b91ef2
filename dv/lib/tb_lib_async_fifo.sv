`timescale 1ns / 1ps

module tb_lib_async_fifo;

  localparam int WIDTH = 32;
  localparam int ADDR_W = 3;
  localparam int TRANSFERS = 4000;

  real              wr_half;
  real              rd_half;

  logic             wr_clk = 1'b0;
  logic             rd_clk = 1'b0;
  logic             rst_core;
  logic             mac_rst;
  logic             wr_rst;
  logic             rd_rst;

  logic             wr_valid;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic             rd_valid;
  logic             rd_ready;
  logic [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] model         [$];
  int               received;
  int               errors;
  int               resets;
  int               wr_busy_pct;
  int               rd_busy_pct;
  logic [WIDTH-1:0] next_word;
  int               written_after_reset;

  // write side in the core domain, read side in a MAC domain, or the reverse
  initial begin
    if ($test$plusargs("slow_to_fast")) begin
      wr_half = 3.2;
      rd_half = 0.9375;
    end else begin
      wr_half = 0.9375;
      rd_half = 3.2;
    end
    #0.37;
    forever #(wr_half) wr_clk = ~wr_clk;
  end

  initial begin
    #1.11;
    forever #(rd_half * (1.0 + 0.0002 * $urandom_range(0, 10))) rd_clk = ~rd_clk;
  end

  alk_port_reset u_port_reset (
      .clk_core     (wr_clk),
      .rst_core     (rst_core),
      .mac_clk      (rd_clk),
      .mac_rst      (mac_rst),
      .port_rst_core(wr_rst),
      .port_rst_mac (rd_rst)
  );

  alk_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst  (wr_rst),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst  (rd_rst),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  // writer: counting data, never while its half is in reset
  always @(posedge wr_clk) begin
    if (wr_rst) begin
      wr_valid <= 1'b0;
      written_after_reset <= 0;
    end else begin
      if (wr_valid && wr_ready) begin
        written_after_reset <= written_after_reset + 1;
        model.push_back(wr_data);
        next_word = next_word + 1;
      end
      if (!wr_valid || wr_ready) begin
        wr_valid <= ($urandom_range(0, 99) < wr_busy_pct);
        wr_data  <= next_word;
      end
    end
  end

  // reader and scoreboard
  always @(posedge rd_clk) begin
    if (rd_rst) begin
      rd_ready <= 1'b0;
      if (rd_valid) begin
        $error("rd_valid while the read half is in reset");
        errors++;
      end
    end else begin
      if (rd_valid && rd_ready) begin
        if (model.size() == 0) begin
          $error("read %h from an empty model", rd_data);
          errors++;
        end else begin
          if (rd_data !== model[0]) begin
            $error("read %h, expected %h", rd_data, model[0]);
            errors++;
          end
          void'(model.pop_front());
        end
        received++;
      end
      rd_ready <= ($urandom_range(0, 99) < rd_busy_pct);
    end
  end

  // a port reset discards what is queued; the model forgets it once both halves are in reset
  always @(posedge wr_clk) begin
    if (wr_rst && rd_rst) model.delete();
  end

  task automatic pulse_reset(input bit core_side);
    if (core_side) begin
      @(posedge wr_clk);
      rst_core <= 1'b1;
      @(posedge wr_clk);
      rst_core <= 1'b0;
    end else begin
      @(posedge rd_clk);
      mac_rst <= 1'b1;
      @(posedge rd_clk);
      mac_rst <= 1'b0;
    end
    resets++;
  endtask

  initial begin
    next_word   = 0;
    wr_busy_pct = 70;
    rd_busy_pct = 70;
    rst_core    = 1'b1;
    mac_rst     = 1'b1;
    wr_valid    = 1'b0;
    rd_ready    = 1'b0;
    repeat (10) @(posedge rd_clk);
    rst_core <= 1'b0;
    mac_rst  <= 1'b0;
    wait (!wr_rst && !rd_rst);

    while (received < TRANSFERS) begin
      repeat ($urandom_range(100, 400)) @(posedge rd_clk);
      wr_busy_pct = $urandom_range(5, 100);
      rd_busy_pct = $urandom_range(5, 100);
      if ($urandom_range(0, 3) == 0) begin
        pulse_reset($urandom_range(0, 1));
        wait (wr_rst && rd_rst);
        wait (!wr_rst && !rd_rst);
        // the write half leaves reset first and may already have written
        if (rd_valid && written_after_reset == 0) begin
          $error("data left in the fifo after a port reset");
          errors++;
        end
      end
    end

    wr_busy_pct = 0;
    repeat (50) @(posedge rd_clk);
    if (model.size() != 0 && !rd_valid) begin
      $error("%0d words written but never readable", model.size());
      errors++;
    end
    if (resets == 0) begin
      $error("no reset was exercised");
      errors++;
    end
    if (errors == 0) begin
      $display("%0d words checked across %0d port resets", received, resets);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    #400000;
    $fatal(1, "watchdog: %0d of %0d words", received, TRANSFERS);
  end

endmodule
