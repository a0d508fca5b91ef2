  // axi4-lite master: drives at the falling edge, where every ready of the slave is stable
  int      stall_pct = 30;
  longint  aw_cycle;
  longint  w_cycle;
  longint  ar_cycle;

  function automatic int stall();
    int n = 0;
    while ($urandom_range(0, 99) < stall_pct && n < 6) n++;
    return n;
  endfunction

  // every drive starts at a falling edge, so no request races the rising edge it is sampled on
  task automatic send_aw(input bit [15:0] addr, input int delay);
    repeat (delay + 1) @(negedge clk_core);
    awaddr  = addr;
    awvalid = 1'b1;
    while (!awready) @(negedge clk_core);
    @(posedge clk_core);
    aw_cycle = cycle;
    @(negedge clk_core);
    awvalid = 1'b0;
    awaddr  = 16'hxxxx;
  endtask

  task automatic send_w(input bit [31:0] data, input bit [3:0] strb, input int delay);
    repeat (delay + 1) @(negedge clk_core);
    wdata  = data;
    wstrb  = strb;
    wvalid = 1'b1;
    while (!wready) @(negedge clk_core);
    @(posedge clk_core);
    w_cycle = cycle;
    @(negedge clk_core);
    wvalid = 1'b0;
    wdata  = 32'hxxxx_xxxx;
  endtask

  task automatic take_b(output bit [1:0] resp);
    @(negedge clk_core);
    forever begin
      bready = ($urandom_range(0, 99) >= stall_pct);
      if (bvalid && bready) break;
      @(negedge clk_core);
    end
    resp = bresp;
    @(posedge clk_core);
    @(negedge clk_core);
    bready = 1'b0;
  endtask

  task automatic axi_write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
                           output bit [1:0] resp);
    fork
      send_aw(addr, stall());
      send_w(data, strb, stall());
    join
    take_b(resp);
  endtask

  task automatic axi_read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    repeat (stall() + 1) @(negedge clk_core);
    araddr  = addr;
    arvalid = 1'b1;
    while (!arready) @(negedge clk_core);
    @(posedge clk_core);
    ar_cycle = cycle;
    @(negedge clk_core);
    arvalid = 1'b0;
    araddr  = 16'hxxxx;
    forever begin
      rready = ($urandom_range(0, 99) >= stall_pct);
      if (rvalid && rready) break;
      @(negedge clk_core);
    end
    data = rdata;
    resp = rresp;
    @(posedge clk_core);
    @(negedge clk_core);
    rready = 1'b0;
  endtask

  // checked shorthands
  task automatic wr(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    axi_write(addr, data, strb, resp);
    check(resp == 2'b00, $sformatf("write %h: bresp %0d", addr, resp));
  endtask

  task automatic rd(input bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axi_read(addr, data, resp);
    check(resp == 2'b00, $sformatf("read %h: rresp %0d", addr, resp));
  endtask

  task automatic rd_expect(input bit [15:0] addr, input bit [31:0] expected, input string what = "");
    bit [31:0] data;
    rd(addr, data);
    check(data == expected, $sformatf("read %h %s: %h, expected %h", addr, what, data, expected));
  endtask

  task automatic axi_idle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
  endtask
