`timescale 1ns / 1ps

module tb_csr_cnt_ram;

  localparam int DEPTH = 16;
  localparam int ADDR_W = 4;
  localparam int LANES = 2;
  localparam int INC_W = 21;
  // a read may miss the updates still in the pipeline when it reaches the RAM
  localparam int IN_FLIGHT = 6;

  logic                   clk = 1'b0;
  logic                   rst = 1'b1;
  logic                   op_valid = 1'b0;
  logic [     ADDR_W-1:0] op_addr = '0;
  logic                   op_zero = 1'b0;
  logic [LANES*INC_W-1:0] op_inc = '0;
  logic                   rd_start = 1'b0;
  logic [     ADDR_W-1:0] rd_addr = '0;
  logic                   rd_blocked;
  logic                   rd_valid;
  logic [   LANES*64-1:0] rd_data;
  logic                   clearing;

  always #1 clk = ~clk;

  alk_csr_cnt_ram #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .LANES (LANES),
      .INC_W (INC_W),
      .SWEEP (1)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .clear     (1'b0),
      .op_valid  (op_valid),
      .op_addr   (op_addr),
      .op_zero   (op_zero),
      .op_inc    (op_inc),
      .rd_start  (rd_start),
      .rd_addr   (rd_addr),
      .rd_blocked(rd_blocked),
      .rd_valid  (rd_valid),
      .rd_data   (rd_data),
      .clearing  (clearing)
  );

  // model: the value of every counter after each update, numbered from one
  logic [63:0] model[DEPTH][LANES];
  logic [63:0] history[$][DEPTH][LANES];
  int errors = 0;
  int checks = 0;
  int updates = 0;
  int reads = 0;

  task automatic apply_update(input int addr, input bit zero, input logic [LANES*INC_W-1:0] inc);
    for (int l = 0; l < LANES; l++) begin
      model[addr][l] = (zero ? 64'd0 : model[addr][l]) + 64'(inc[l*INC_W+:INC_W]);
    end
    history.push_back(model);
    updates++;
  endtask

  // a read taken after update u returns the state after some update from u - IN_FLIGHT to u
  task automatic check_read(input int addr, input int taken_after, input logic [LANES*64-1:0] data);
    bit found = 1'b0;
    for (int u = taken_after; u >= 0 && u >= taken_after - IN_FLIGHT; u--) begin
      bit same = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        if (data[l*64+:64] != (u == 0 ? 64'd0 : history[u-1][addr][l])) same = 1'b0;
      end
      if (same) found = 1'b1;
    end
    checks++;
    if (!found) begin
      errors++;
      $error("counter %0d read %h after update %0d, no recent model value matches", addr, data,
             taken_after);
    end
  endtask

  int rd_addr_held;
  int rd_taken_after;
  bit rd_waiting;

  initial begin
    int steps;
    for (int a = 0; a < DEPTH; a++) for (int l = 0; l < LANES; l++) model[a][l] = 64'd0;
    steps = 20000;
    void'($value$plusargs("steps=%d", steps));
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    while (clearing) @(posedge clk);

    // random traffic, most updates on four hot counters
    rd_waiting = 1'b0;
    for (int s = 0; s < steps; s++) begin
      // an answer on the outputs
      @(negedge clk);
      if (rd_valid && rd_waiting) begin
        check_read(rd_addr_held, rd_taken_after, rd_data);
        rd_waiting = 1'b0;
        reads++;
      end

      // the next cycle
      rd_start = 1'b0;
      op_valid = ($urandom_range(0, 99) < 80);
      op_addr = ($urandom_range(0, 3) == 0) ? ADDR_W'($urandom_range(0, DEPTH - 1)) :
          ADDR_W'($urandom_range(0, 3));
      op_zero = ($urandom_range(0, 199) == 0);
      for (int l = 0; l < LANES; l++) begin
        op_inc[l*INC_W+:INC_W] = INC_W'($urandom_range(0, (1 << INC_W) - 1));
      end
      if (!rd_waiting && $urandom_range(0, 19) == 0) begin
        rd_start = 1'b1;
        rd_addr = ADDR_W'($urandom_range(0, 3));
        rd_addr_held = rd_addr;
        rd_waiting = 1'b1;
      end
      if (op_valid) apply_update(op_addr, op_zero, op_inc);
      #0.1;
      if (dut.rd_take) rd_taken_after = updates;

      // a preload on one hot counter while nothing is in flight, near the carry out of the low
      // 32 bits or out of the low 44
      if (s % 1000 == 500 && !rd_waiting) begin
        @(negedge clk);
        op_valid = 1'b0;
        rd_start = 1'b0;
        repeat (10) @(negedge clk);
        for (int l = 0; l < LANES; l++) begin
          model[1][l] = ((s % 2000 == 500) ? 64'h0000_0FFF_FFFF_F000 : 64'h0000_0001_FFFF_F000) +
              64'(l);
          dut.u_ram.g_flops.mem[1][l*64+:64] = model[1][l];
        end
        history.push_back(model);
        updates++;
      end
    end

    // drain, then every counter
    @(negedge clk);
    op_valid = 1'b0;
    rd_start = 1'b0;
    repeat (20) @(posedge clk);
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      rd_start = 1'b1;
      rd_addr = ADDR_W'(a);
      @(negedge clk);
      rd_start = 1'b0;
      while (!rd_valid) @(negedge clk);
      for (int l = 0; l < LANES; l++) begin
        checks++;
        if (rd_data[l*64+:64] != model[a][l]) begin
          errors++;
          $error("counter %0d lane %0d ends at %h, model %h", a, l, rd_data[l*64+:64], model[a][l]);
        end
      end
    end

    $display("%0d updates, %0d reads, %0d checks", updates, reads, checks);
    if (errors == 0 && reads > 100) $display("TEST PASSED");
    else $error("%0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
