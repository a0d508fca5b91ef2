`timescale 1ns / 1ps

module tb_lib_ram_sp_case #(
    parameter int DEPTH     = 256,
    parameter int WIDTH     = 32,
    parameter int ADDR_W    = 8,
    parameter int INPUT_REG = 0
) (
    input  logic clk,
    input  logic run,
    output int   checks,
    output int   errors
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model        [DEPTH];
  bit                written      [DEPTH];
  logic [ WIDTH-1:0] expect_data;
  bit                expect_known;
  bit                read_pending;

  alk_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W   (ADDR_W),
      .INPUT_REG(INPUT_REG)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Fill whole 32-bit lanes and cut the word from them. A part select that runs past the top of
  // the word leaves bits above WIDTH set in Verilator, which then show up in the expected data.
  function automatic logic [WIDTH-1:0] random_word();
    logic [(WIDTH+31)/32*32-1:0] lanes;
    for (int k = 0; k < WIDTH; k += 32) lanes[k+:32] = $urandom;
    return lanes[WIDTH-1:0];
  endfunction

  // the model sees the request when the array does, a cycle later behind the input register
  logic              en_seen;
  logic              we_seen;
  logic [ADDR_W-1:0] addr_seen;
  logic [ WIDTH-1:0] wdata_seen;

  if (INPUT_REG) begin : g_delay
    always @(posedge clk) begin
      en_seen    <= en;
      we_seen    <= we;
      addr_seen  <= addr;
      wdata_seen <= wdata;
    end
  end else begin : g_direct
    assign en_seen    = en;
    assign we_seen    = we;
    assign addr_seen  = addr;
    assign wdata_seen = wdata;
  end

  // read data arrives the cycle after the array sees the read and holds until the next one
  always @(posedge clk) begin
    if (read_pending && expect_known) begin
      if (rdata !== expect_data) begin
        $error("sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expect_data);
        errors++;
      end
      checks++;
    end
    if (en_seen && !we_seen) begin
      read_pending <= 1'b1;
      expect_data  <= model[addr_seen];
      expect_known <= written[addr_seen];
    end
    if (en_seen && we_seen) begin
      model[addr_seen]   <= wdata_seen;
      written[addr_seen] <= 1'b1;
    end
  end

  always @(negedge clk) begin
    en    <= run && ($urandom_range(0, 3) != 0);
    we    <= $urandom_range(0, 1);
    addr  <= $urandom_range(0, DEPTH - 1);
    wdata <= random_word();
  end

  initial begin
    checks = 0;
    errors = 0;
    read_pending = 1'b0;
    en = 1'b0;
  end

endmodule

module tb_lib_ram_1r1w_case #(
    parameter int DEPTH     = 256,
    parameter int WIDTH     = 32,
    parameter int ADDR_W    = 8,
    parameter int INPUT_REG = 0
) (
    input  logic clk,
    input  logic run,
    output int   checks,
    output int   errors
);

  logic              ren;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              wen;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  logic [ WIDTH-1:0] model        [DEPTH];
  bit                written      [DEPTH];
  logic [ WIDTH-1:0] expect_data;
  bit                expect_known;
  bit                read_pending;
  int                collisions;

  alk_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W   (ADDR_W),
      .INPUT_REG(INPUT_REG)
  ) dut (
      .clk  (clk),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [(WIDTH+31)/32*32-1:0] lanes;
    for (int k = 0; k < WIDTH; k += 32) lanes[k+:32] = $urandom;
    return lanes[WIDTH-1:0];
  endfunction

  logic              ren_seen;
  logic              wen_seen;
  logic [ADDR_W-1:0] raddr_seen;
  logic [ADDR_W-1:0] waddr_seen;
  logic [ WIDTH-1:0] wdata_seen;

  if (INPUT_REG) begin : g_delay
    always @(posedge clk) begin
      ren_seen   <= ren;
      wen_seen   <= wen;
      raddr_seen <= raddr;
      waddr_seen <= waddr;
      wdata_seen <= wdata;
    end
  end else begin : g_direct
    assign ren_seen   = ren;
    assign wen_seen   = wen;
    assign raddr_seen = raddr;
    assign waddr_seen = waddr;
    assign wdata_seen = wdata;
  end

  // a read of the address written in the same cycle returns the old word
  always @(posedge clk) begin
    if (read_pending && expect_known) begin
      if (rdata !== expect_data) begin
        $error("1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expect_data);
        errors++;
      end
      checks++;
    end
    if (ren_seen) begin
      read_pending <= 1'b1;
      expect_data  <= model[raddr_seen];
      expect_known <= written[raddr_seen];
      if (wen_seen && waddr_seen == raddr_seen && written[raddr_seen]) collisions++;
    end
    if (wen_seen) begin
      model[waddr_seen]   <= wdata_seen;
      written[waddr_seen] <= 1'b1;
    end
  end

  // a narrow address window makes same-address collisions frequent
  always @(negedge clk) begin
    int base;
    base = $urandom_range(0, DEPTH - 1);
    ren   <= run && $urandom_range(0, 1);
    wen   <= run && $urandom_range(0, 1);
    raddr <= ($urandom_range(0, 3) == 0) ? base : $urandom_range(0, DEPTH - 1);
    waddr <= base;
    wdata <= random_word();
  end

  initial begin
    checks = 0;
    errors = 0;
    collisions = 0;
    read_pending = 1'b0;
    ren = 1'b0;
    wen = 1'b0;
  end

endmodule

module tb_lib_ram;

  localparam int CASES = 11;

  logic clk = 1'b0;
  logic run;
  int checks[CASES];
  int errors[CASES];

  always #1 clk = ~clk;

  // shapes of the switch's arrays and some odd ones, flops or macros by size
  tb_lib_ram_sp_case #(
      .DEPTH (2048),
      .WIDTH (256),
      .ADDR_W(11)
  ) u_sp_cells (
      .clk   (clk),
      .run   (run),
      .checks(checks[0]),
      .errors(errors[0])
  );

  tb_lib_ram_sp_case #(
      .DEPTH (4096),
      .WIDTH (17),
      .ADDR_W(12)
  ) u_sp_vlan (
      .clk   (clk),
      .run   (run),
      .checks(checks[1]),
      .errors(errors[1])
  );

  tb_lib_ram_sp_case #(
      .DEPTH (100),
      .WIDTH (71),
      .ADDR_W(7)
  ) u_sp_odd (
      .clk   (clk),
      .run   (run),
      .checks(checks[2]),
      .errors(errors[2])
  );

  tb_lib_ram_sp_case #(
      .DEPTH (64),
      .WIDTH (40),
      .ADDR_W(6)
  ) u_sp_small (
      .clk   (clk),
      .run   (run),
      .checks(checks[3]),
      .errors(errors[3])
  );

  tb_lib_ram_1r1w_case #(
      .DEPTH (1024),
      .WIDTH (10),
      .ADDR_W(10)
  ) u_1r1w_links (
      .clk   (clk),
      .run   (run),
      .checks(checks[4]),
      .errors(errors[4])
  );

  tb_lib_ram_1r1w_case #(
      .DEPTH (40),
      .WIDTH (150),
      .ADDR_W(6)
  ) u_1r1w_wide (
      .clk   (clk),
      .run   (run),
      .checks(checks[5]),
      .errors(errors[5])
  );

  tb_lib_ram_1r1w_case #(
      .DEPTH (32),
      .WIDTH (16),
      .ADDR_W(5)
  ) u_1r1w_small (
      .clk   (clk),
      .run   (run),
      .checks(checks[6]),
      .errors(errors[6])
  );

  tb_lib_ram_sp_case #(
      .DEPTH    (2048),
      .WIDTH    (256),
      .ADDR_W   (11),
      .INPUT_REG(1)
  ) u_sp_cells_reg (
      .clk   (clk),
      .run   (run),
      .checks(checks[7]),
      .errors(errors[7])
  );

  tb_lib_ram_sp_case #(
      .DEPTH    (1024),
      .WIDTH    (312),
      .ADDR_W   (10),
      .INPUT_REG(1)
  ) u_sp_table_reg (
      .clk   (clk),
      .run   (run),
      .checks(checks[8]),
      .errors(errors[8])
  );

  tb_lib_ram_1r1w_case #(
      .DEPTH    (2048),
      .WIDTH    (29),
      .ADDR_W   (11),
      .INPUT_REG(1)
  ) u_1r1w_desc_reg (
      .clk   (clk),
      .run   (run),
      .checks(checks[9]),
      .errors(errors[9])
  );

  tb_lib_ram_1r1w_case #(
      .DEPTH    (32),
      .WIDTH    (16),
      .ADDR_W   (5),
      .INPUT_REG(1)
  ) u_1r1w_small_reg (
      .clk   (clk),
      .run   (run),
      .checks(checks[10]),
      .errors(errors[10])
  );

  initial begin
    int total_errors;
    run = 1'b0;
    repeat (2) @(posedge clk);
    run = 1'b1;
    repeat (30000) @(posedge clk);
    run = 1'b0;
    repeat (3) @(posedge clk);
    total_errors = 0;
    for (int k = 0; k < CASES; k++) begin
      total_errors += errors[k];
      if (checks[k] < 500) begin
        $error("case %0d checked only %0d reads", k, checks[k]);
        total_errors++;
      end
    end
    if (u_1r1w_wide.collisions == 0 || u_1r1w_small.collisions == 0 ||
        u_1r1w_small_reg.collisions == 0) begin
      $error("no same-address read and write was exercised");
      total_errors++;
    end
`ifdef ALK_ASAP7
    $display("macro build");
`endif
    if (total_errors == 0) begin
      for (int k = 0; k < CASES; k++) $display("case %0d: %0d reads checked", k, checks[k]);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", total_errors);
    end
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "watchdog");
  end

endmodule
