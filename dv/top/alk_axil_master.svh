class alk_axil_master;
  virtual alk_axil_if vif;
  int stall_max = 3;
  int reads;
  int writes;
  int errors;
  bit busy;

  function new(virtual alk_axil_if vif);
    this.vif = vif;
  endfunction

  function void init();
    vif.awvalid = 0;
    vif.wvalid  = 0;
    vif.bready  = 0;
    vif.arvalid = 0;
    vif.rready  = 0;
    vif.awaddr  = 0;
    vif.wdata   = 0;
    vif.wstrb   = 0;
    vif.araddr  = 0;
  endfunction

  task stall();
    int n = $urandom_range(stall_max, 0);
    repeat (n) @(posedge vif.clk);
  endtask

  task lock();
    while (busy) @(posedge vif.clk);
    busy = 1;
  endtask

  // Address and data go out independently, each after its own random delay.
  task write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strobes = 4'hF);
    bit aw_done;
    bit w_done;
    int aw_wait;
    int w_wait;
    lock();
    aw_wait = $urandom_range(stall_max, 0);
    w_wait  = $urandom_range(stall_max, 0);
    aw_done = 0;
    w_done  = 0;
    while (!aw_done || !w_done) begin
      if (!aw_done && aw_wait == 0) begin
        vif.awvalid <= 1;
        vif.awaddr  <= addr;
      end
      if (!w_done && w_wait == 0) begin
        vif.wvalid <= 1;
        vif.wdata  <= data;
        vif.wstrb  <= strobes;
      end
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        aw_done = 1;
        vif.awvalid <= 0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1;
        vif.wvalid <= 0;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
    end
    stall();
    vif.bready <= 1;
    @(posedge vif.clk);
    while (!vif.bvalid) @(posedge vif.clk);
    resp = vif.bresp;
    vif.bready <= 0;
    writes++;
    busy = 0;
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    lock();
    stall();
    vif.arvalid <= 1;
    vif.araddr  <= addr;
    @(posedge vif.clk);
    while (!vif.arready) @(posedge vif.clk);
    vif.arvalid <= 0;
    stall();
    vif.rready <= 1;
    @(posedge vif.clk);
    while (!vif.rvalid) @(posedge vif.clk);
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 0;
    reads++;
    busy = 0;
  endtask

  task write_ok(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp != 0) begin
      $error("axil write %04h: resp %0d", addr, resp);
      errors++;
    end
  endtask

  task read_ok(bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != 0) begin
      $error("axil read %04h: resp %0d", addr, resp);
      errors++;
    end
  endtask

  // A write and a read of one address offered in the same cycle. Returns the cycle numbers of
  // the later write handshake and of the read address handshake, so that the caller can tell
  // which value the read must return.
  task write_and_read(bit [15:0] addr, bit [31:0] data, int read_delay, output bit [31:0] read_data,
                      output int write_cycle, output int read_cycle);
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit r_done;
    bit b_done;
    int cycle;
    lock();
    vif.awvalid <= 1;
    vif.awaddr  <= addr;
    vif.wvalid  <= 1;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hF;
    vif.arvalid <= (read_delay == 0);
    vif.araddr  <= addr;
    vif.bready  <= 1;
    vif.rready  <= 1;
    {aw_done, w_done, ar_done, r_done, b_done} = 0;
    cycle = 0;
    write_cycle = -1;
    read_cycle = -1;
    while (!(aw_done && w_done && ar_done && r_done && b_done)) begin
      @(posedge vif.clk);
      cycle++;
      if (vif.awvalid && vif.awready) begin
        aw_done = 1;
        vif.awvalid <= 0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1;
        vif.wvalid <= 0;
      end
      if (aw_done && w_done && write_cycle < 0) write_cycle = cycle;
      if (cycle == read_delay && !ar_done) vif.arvalid <= 1;
      if (vif.arvalid && vif.arready) begin
        ar_done = 1;
        read_cycle = cycle;
        vif.arvalid <= 0;
      end
      if (vif.rvalid && vif.rready) begin
        r_done = 1;
        read_data = vif.rdata;
        vif.rready <= 0;
      end
      if (vif.bvalid && vif.bready) begin
        b_done = 1;
        vif.bready <= 0;
      end
    end
    busy = 0;
  endtask

  task poll(bit [15:0] addr, bit [31:0] mask, bit [31:0] value, int tries, output bit ok);
    bit [31:0] data;
    ok = 0;
    for (int i = 0; i < tries && !ok; i++) begin
      read_ok(addr, data);
      ok = ((data & mask) == value);
    end
  endtask

  // Core clock edges are numbered from the first one, so that a request can be placed on a given edge
  // and its handshake found again. The core clock of the testbench starts low and runs at 1.875 ns.
  localparam real CorePeriod = 1.875;

  function int edge_now();
    return int'($floor(($realtime - CorePeriod / 2.0) / CorePeriod + 0.001));
  endfunction

  function real edge_time(int number);
    return CorePeriod / 2.0 + CorePeriod * number;
  endfunction

  // A write and a read, each offered in the cycle before its target edge (or at once if that edge has
  // passed) and held until taken. Either may be left out. Each returns the edge of its handshake, the
  // later of address and data for the write, so that the write takes effect and the read samples in the
  // cycle that begins at that edge.
  task timed(bit do_write, bit [15:0] write_addr, bit [31:0] write_data, int write_edge, bit do_read,
             bit [15:0] read_addr, int read_edge, output int write_handshake, output bit [1:0] write_resp,
             output int read_handshake, output bit [31:0] read_data, output bit [1:0] read_resp);
    bit aw_done;
    bit w_done;
    bit b_done;
    bit ar_done;
    bit r_done;
    bit write_offered;
    bit read_offered;
    lock();
    aw_done = !do_write;
    w_done = !do_write;
    b_done = !do_write;
    ar_done = !do_read;
    r_done = !do_read;
    write_offered = !do_write;
    read_offered = !do_read;
    write_handshake = -1;
    read_handshake = -1;
    write_resp = 0;
    read_resp = 0;
    read_data = 0;
    vif.bready <= do_write;
    vif.rready <= do_read;
    while (!(aw_done && w_done && b_done && ar_done && r_done)) begin
      @(negedge vif.clk);
      if (!write_offered && edge_now() + 1 >= write_edge) begin
        vif.awvalid <= 1;
        vif.awaddr <= write_addr;
        vif.wvalid <= 1;
        vif.wdata <= write_data;
        vif.wstrb <= 4'hF;
        write_offered = 1;
      end
      if (!read_offered && edge_now() + 1 >= read_edge) begin
        vif.arvalid <= 1;
        vif.araddr <= read_addr;
        read_offered = 1;
      end
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        aw_done = 1;
        vif.awvalid <= 0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1;
        vif.wvalid <= 0;
      end
      if (do_write && aw_done && w_done && write_handshake < 0) write_handshake = edge_now();
      if (vif.arvalid && vif.arready) begin
        ar_done = 1;
        read_handshake = edge_now();
        vif.arvalid <= 0;
      end
      if (vif.bvalid && vif.bready) begin
        b_done = 1;
        write_resp = vif.bresp;
        vif.bready <= 0;
      end
      if (vif.rvalid && vif.rready) begin
        r_done = 1;
        read_data = vif.rdata;
        read_resp = vif.rresp;
        vif.rready <= 0;
      end
    end
    if (do_write) writes++;
    if (do_read) reads++;
    busy = 0;
  endtask

  task write_at(bit [15:0] addr, bit [31:0] data, int at_edge, output int handshake);
    int unused_edge;
    bit [31:0] unused_data;
    bit [1:0] resp;
    bit [1:0] unused_resp;
    timed(1, addr, data, at_edge, 0, 0, 0, handshake, resp, unused_edge, unused_data, unused_resp);
    if (resp != 0) begin
      $error("axil write %04h: resp %0d", addr, resp);
      errors++;
    end
  endtask

  task read_at(bit [15:0] addr, int at_edge, output bit [31:0] data, output int handshake);
    int unused_edge;
    bit [1:0] resp;
    bit [1:0] unused_resp;
    timed(0, 0, 0, 0, 1, addr, at_edge, unused_edge, unused_resp, handshake, data, resp);
    if (resp != 0) begin
      $error("axil read %04h: resp %0d", addr, resp);
      errors++;
    end
  endtask
endclass
