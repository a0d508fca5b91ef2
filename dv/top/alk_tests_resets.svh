// Resets under traffic with an access in the very first cycle after each one ends.
class alk_reset_tests;
  alk_env env;
  int num_ports;
  int errors;

  function new(alk_env env);
    this.env = env;
    num_ports = env.num_ports;
  endfunction

  static function bit known(string name);
    return name == "reset_first";
  endfunction

  function void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  task run(string name, int frames);
    case (name)
      "reset_first": reset_first(frames > 0 ? frames : 10);
      default: fail($sformatf("unknown reset test %s", name));
    endcase
    env.errors += errors;
  endtask

  function int other_port(int p);
    int q = $urandom_range(num_ports - 2, 0);
    return (q >= p) ? q + 1 : q;
  endfunction

  task background(int frames, int idle_low, int idle_high);
    foreach (env.rx[p]) begin
      env.rx[p].idle_min = idle_low;
      env.rx[p].idle_max = idle_high;
    end
    for (int i = 0; i < frames; i++)
      for (int p = 0; p < num_ports; p++)
        env.rx[p].send(env.make_random(p, env.station(other_port(p), 0), env.station(p, 0)));
  endtask

  // a read of one register offered with no delay, checked against the value it must hold
  task read_at_once(bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    bit [1:0] resp;
    int saved = env.axil.stall_max;
    env.axil.stall_max = 0;
    env.axil.read(addr, data, resp);
    env.axil.stall_max = saved;
    if (resp != 0 || data != expected)
      fail($sformatf("%s: read %08h resp %0d, expected %08h", what, data, resp, expected));
  endtask

  // MAC domain p alone is reset while a frame is on the wire in both directions. In the first cycle
  // after the reset a frame waits on the receive channel, and a register of the port is read in the
  // first core cycle after it.
  task mac_reset_with_access(int p, bit [15:0] addr, bit [31:0] value);
    int offers = env.rx[p].first_offers;
    int ends = env.rx[p].reset_ends;
    realtime deadline = $realtime + 20000.0;
    while (!(env.rx[p].mid_frame && env.tx[p].mid_frame) && $realtime < deadline) env.mac_cycles(p, 1);
    if (!(env.rx[p].mid_frame && env.tx[p].mid_frame))
      $display("port %0d: reset without a frame on the wire in both directions", p);
    env.rx[p].reset_request = 12;
    env.mac_cycles(p, 2);
    env.rx[p].send(env.make(p, env.station(other_port(p), 0), env.station(p, 0), 256));
    while (env.rx[p].in_reset) @(posedge env.axil_vif.clk);
    read_at_once(addr, value, $sformatf("port %0d register in the first cycle after its MAC reset", p));
    env.model.mac_reset(p, env.rx[p].reset_start, env.rx[p].reset_end);
    env.mac_cycles(p, 4);
    if (env.rx[p].reset_ends != ends + 1 || env.rx[p].first_offers != offers + 1)
      fail($sformatf("port %0d: no beat offered in the first cycle after its MAC reset", p));
  endtask

  // Each MAC domain alone and then the core alone are reset in mid-traffic. After each MAC reset a
  // receive beat waits from the first cycle and a register of the port is read in the first core
  // cycle. After the core reset every port offers a beat from the first cycle, and a register read
  // is offered in the first core cycle. Every frame that is not lost to a reset by the model's
  // rules must leave whole, and the register holds its written value, or its reset value after the
  // core reset.
  task reset_first(int frames);
    int offers[16];
    int ends[16];
    env.check_counters = 0;
    for (int p = 0; p < num_ports; p++) begin
      env.axil.write_ok(env.port_reg(p, ALK_REG_PORT_MAX_LEN), 1600 + 16 * p);
      env.model.max_len[p] = 1600 + 16 * p;
    end
    env.teach(1);
    for (int p = 0; p < num_ports; p++) begin
      background(frames, 20, 80);
      for (int i = 0; i < 4; i++) begin
        int q = other_port(p);
        env.rx[q].send(env.make(q, env.station(p, 0), env.station(q, 0), 1518));
      end
      mac_reset_with_access(p, env.port_reg(p, ALK_REG_PORT_MAX_LEN), 1600 + 16 * p);
    end

    background(frames, 20, 80);
    env.core_cycles(6000);
    for (int p = 0; p < num_ports; p++) begin
      env.rx[p].send(env.make(p, env.station(other_port(p), 0), env.station(p, 0), 128));
      offers[p] = env.rx[p].first_offers;
      ends[p] = env.rx[p].reset_ends;
    end
    env.core_reset(16, 1);
    env.core_cycles(16);
    for (int p = 0; p < num_ports; p++) begin
      if (env.rx[p].reset_ends != ends[p] + 1 || env.rx[p].first_offers != offers[p] + 1)
        fail($sformatf("port %0d: no beat offered in the first cycle after the core reset", p));
      env.model.max_len[p] = 2000;
    end
    env.drain();
    for (int p = 0; p < num_ports; p++)
      read_at_once(env.port_reg(p, ALK_REG_PORT_MAX_LEN), 2000,
                   $sformatf("port %0d maximum length after the core reset", p));
    env.teach(1);
    background(frames, 100, 300);
    env.drain();
    foreach (env.rx[p])
      $display("port %0d: %0d resets ended, %0d with a beat offered in the first cycle, ready %0d MAC cycles after",
               p, env.rx[p].reset_ends, env.rx[p].first_offers, env.rx[p].worst_ready_wait);
  endtask
endclass
