// a plain read/write register with its writable bits, reset value, fill and the model's value
class alk_rw_register;
  string name;
  bit [15:0] addr;
  bit [31:0] mask;
  bit [31:0] reset_value;
  bit [31:0] fill;
  bit [31:0] value;

  function new(string name, bit [15:0] addr, bit [31:0] mask, bit [31:0] reset_value);
    this.name = name;
    this.addr = addr;
    this.mask = mask;
    this.reset_value = reset_value;
  endfunction
endclass

// Every byte strobe pattern on every plain read/write register of the build. A write that lands in another
// register shows when that register is read just before its own sweep, or in the read of every register
// after the last sweep, at far fewer reads than reading all of them after each sweep.
class alk_strobe_tests;
  localparam int ShownErrors = 20;
  // the 28 us lock time after a set, with room for the set to take effect
  localparam realtime LockWait = 40000.0;

  alk_env env;
  int num_ports;
  int errors;
  alk_rw_register registers[$];
  int strobed_writes;
  int fill_writes;
  int reads;
  realtime sweep_time;

  function new(alk_env env);
    this.env = env;
    num_ports = env.num_ports;
  endfunction

  static function bit known(string name);
    return name == "register_strobes";
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= ShownErrors) $error("%s", text);
  endfunction

  task run(string name, int frames);
    case (name)
      "register_strobes": register_strobes();
      default: fail($sformatf("unknown strobe test %s", name));
    endcase
    if (errors > ShownErrors) $error("register strobes: %0d errors, the first %0d shown", errors, ShownErrors);
    env.errors += errors;
  endtask

  function bit [31:0] low_bits(int count);
    return (count >= 32) ? 32'hFFFFFFFF : (32'h1 << count) - 1;
  endfunction

  function void add(string name, bit [15:0] addr, bit [31:0] mask, bit [31:0] reset_value);
    alk_rw_register r = new(name, addr, mask, reset_value);
    registers.push_back(r);
  endfunction

  // writable bits and reset values as the Registers document gives them
  function void collect();
    string tsel_names[12] = '{"TSEL_CTRL", "TSEL_ADVANCE", "CBS_CTRL0", "CBS_IDLE0", "CBS_SEND0", "CBS_HI0",
                              "CBS_LO0", "CBS_CTRL1", "CBS_IDLE1", "CBS_SEND1", "CBS_HI1", "CBS_LO1"};
    string admin_names[6] = '{"ADMIN_BASE_LO", "ADMIN_BASE_HI", "ADMIN_CYCLE", "ADMIN_CYCLE_EXT", "ADMIN_LEN",
                              "ADMIN_CTRL"};
    bit [31:0] admin_masks[6] = '{32'hFFFFFFFF, 32'hFFFFFFFF, 32'hFFFFFFFF, 32'hFFFFFFFF, 32'h000007FF,
                                  32'h000001FF};

    // global
    add("CTRL", ALK_REG_CTRL, 32'h00000003, 32'h00000001);
    add("SCRATCH", ALK_REG_SCRATCH, 32'hFFFFFFFF, 32'h00000000);
    add("AGE_PERIOD", ALK_REG_AGE_PERIOD, 32'hFFFFFFFF, 32'h04A81800);
    add("MGMT_MASK", ALK_REG_MGMT_MASK, 32'h0000FFFF, 32'h00000000);
    add("LOSSLESS_MASK", ALK_REG_LOSSLESS_MASK, 32'h000000FF, 32'h00000000);
    add("IBUF_SHARED", ALK_REG_IBUF_SHARED, 32'h000F07FF, 32'h00010300);
    add("IRQ_ENABLE", ALK_REG_IRQ_ENABLE, 32'h00003FFF, 32'h00000000);
    add("TS_PENDING_EN", ALK_REG_TS_PENDING_EN, low_bits(2 * num_ports), 32'h00000000);
    add("TS_OVERFLOW_EN", ALK_REG_TS_OVERFLOW_EN, low_bits(2 * num_ports), 32'h00000000);

    // time
    add("TIME_INCR_FRAC", ALK_REG_TIME_INCR_FRAC, 32'hFFFFFFFF, 32'hE0000000);
    add("TIME_INCR_NS", ALK_REG_TIME_INCR_NS, 32'h000000FF, 32'h00000001);
    add("TIME_SET_FRAC", ALK_REG_TIME_SET_FRAC, 32'hFFFFFFFF, 32'h00000000);
    add("TIME_SET_NS", ALK_REG_TIME_SET_NS, 32'hFFFFFFFF, 32'h00000000);
    add("TIME_SET_SEC_LO", ALK_REG_TIME_SET_SEC_LO, 32'hFFFFFFFF, 32'h00000000);
    add("TIME_SET_SEC_HI", ALK_REG_TIME_SET_SEC_HI, 32'h0000FFFF, 32'h00000000);

    // ports
    for (int p = 0; p < num_ports; p++) begin
      add($sformatf("PORT_VLAN[%0d]", p), env.port_reg(p, ALK_REG_PORT_VLAN), 32'h00007FFF, 32'h00000001);
      add($sformatf("PORT_MAX_LEN[%0d]", p), env.port_reg(p, ALK_REG_PORT_MAX_LEN), 32'h000007FF, 32'h000007D0);
      add($sformatf("PORT_PCP_MAP[%0d]", p), env.port_reg(p, ALK_REG_PORT_PCP_MAP), 32'h00FFFFFF, 32'h00FAC688);
      add($sformatf("PORT_MAC_CFG[%0d]", p), env.port_reg(p, ALK_REG_PORT_MAC_CFG), 32'h000003FF, 32'h00000200);
    end

    // classes
    for (int c = 0; c < 8; c++) begin
      bit [15:0] base = ALK_REG_CLASS_STRIDE * c;
      add($sformatf("CLASS_CELLS[%0d]", c), ALK_REG_CLASS_CELLS + base, 32'h07FF07FF, 32'h04000020);
      add($sformatf("CLASS_CELL_PFC[%0d]", c), ALK_REG_CLASS_CELL_PFC + base, 32'h07FF07FF, 32'h00800100);
      add($sformatf("CLASS_DESCS[%0d]", c), ALK_REG_CLASS_DESCS + base, 32'h0FFF0FFF, 32'h08000040);
      add($sformatf("CLASS_DESC_PFC[%0d]", c), ALK_REG_CLASS_DESC_PFC + base, 32'h0FFF0FFF, 32'h006000E0);
      add($sformatf("OBUF_MIN[%0d]", c), ALK_REG_OBUF_MIN + 4 * c, 32'h000003FF, 32'h00000020);
    end

    // table shadows, plain storage while no command runs
    for (int w = 0; w < 4; w++)
      add($sformatf("TBL_DATA%0d", w), ALK_REG_TBL_DATA0 + 4 * w, 32'hFFFFFFFF, 32'h00000000);
    add("TBL_INDEX", ALK_REG_TBL_INDEX, 32'h0000FFFF, 32'h00000000);

    // counter window and schedule control
    add("CNT_SEL", ALK_REG_CNT_SEL, 32'h071F03FF, 32'h00000000);
    add("COMMIT_MASK", ALK_REG_COMMIT_MASK, 32'h00000003 | (low_bits(num_ports) << ALK_COMMIT_GCL_SHIFT),
        32'h00000000);
    add("STEP_OFFSET_LO", ALK_REG_STEP_OFFSET_LO, 32'hFFFFFFFF, 32'h00000000);
    add("STEP_OFFSET_HI", ALK_REG_STEP_OFFSET_HI, 32'hFFFFFFFF, 32'h00000000);
    add("REPLICA_UNLOCK_EN", ALK_REG_REPLICA_UNLOCK_EN, low_bits(num_ports), 32'h00000000);

    // admin words of every schedule block but the stream gates
    for (int s = 0; s < num_ports + 2; s++) begin
      if (s == 1) continue;
      for (int w = 0; w < 6; w++)
        add($sformatf("%s[%0d]", admin_names[w], s), ALK_REG_SCH_BASE + ALK_REG_SCH_STRIDE * s + 4 * w,
            admin_masks[w], 32'h00000000);
    end

    // transmission selection, stored as written
    for (int p = 0; p < num_ports; p++) begin
      for (int w = 0; w < 12; w++)
        add($sformatf("%s[%0d]", tsel_names[w], p), ALK_REG_TSEL_BASE + ALK_REG_TSEL_STRIDE * p + 4 * w,
            32'hFFFFFFFF, 32'h00000000);
    end
  endfunction

  // the low bits of a value placed on the set bits of a lane mask, and back
  function bit [7:0] spread(bit [7:0] value, bit [7:0] lanes);
    bit [7:0] result = 0;
    int k = 0;
    for (int b = 0; b < 8; b++)
      if (lanes[b]) begin
        result[b] = value[k];
        k++;
      end
    return result;
  endfunction

  function bit [7:0] gather(bit [7:0] field, bit [7:0] lanes);
    bit [7:0] result = 0;
    int k = 0;
    for (int b = 0; b < 8; b++)
      if (lanes[b]) begin
        result[k] = field[b];
        k++;
      end
    return result;
  endfunction

  // Each writable byte of a fill is non-zero, and not all ones where its field has two bits or more, so
  // that its complement is non-zero too. Byte b differs from byte b of every other fill as far as the width
  // of the field allows. Past one fill per field value the sequence is shifted by a different amount in
  // each byte, so that two fills of full words never share more than one byte.
  function bit [31:0] fill_value(int index, bit [31:0] mask);
    bit [31:0] fill = 0;
    for (int b = 0; b < 4; b++) begin
      bit [7:0] lanes = mask[8*b+:8];
      int span = (1 << $countones(lanes)) - 2;
      if (lanes == 0) continue;
      if (span < 1) fill[8*b+:8] = lanes;
      else fill[8*b+:8] = spread(8'(1 + (index + 61 * b + (index / span) * 37 * (b + 1)) % span), lanes);
    end
    return fill;
  endfunction

  // Writable bits of the data of a strobed write: the complement of the fill on even patterns and
  // another non-zero field value on odd ones. The bits outside the mask are random.
  function bit [31:0] sweep_data(alk_rw_register r, int pattern);
    bit [31:0] data = $urandom;
    for (int b = 0; b < 4; b++) begin
      bit [7:0] lanes = r.mask[8*b+:8];
      int full = (1 << $countones(lanes)) - 1;
      int fill = gather(r.fill[8*b+:8], lanes);
      int value = full ^ fill;
      if (lanes == 0) continue;
      if (pattern % 2 == 1 && full > 2) begin
        value = 1 + (fill + 17 * pattern + 5 * b) % full;
        if (value == fill) value = full ^ fill;
      end
      data[8*b+:8] = (data[8*b+:8] & ~lanes) | spread(8'(value), lanes);
    end
    return data;
  endfunction

  function bit [31:0] lanes_of(bit [3:0] strobes);
    return {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
  endfunction

  task write_register(alk_rw_register r, bit [31:0] data, bit [3:0] strobes);
    bit [1:0] resp;
    bit [31:0] taken = lanes_of(strobes) & r.mask;
    env.axil.write(r.addr, data, resp, strobes);
    if (resp != 0)
      fail($sformatf("%s: write of %08h with strobes %04b answered %0d", r.name, data, strobes, resp));
    r.value = (r.value & ~taken) | (data & taken);
  endtask

  task check_register(alk_rw_register r, string when);
    bit [31:0] data;
    bit [1:0] resp;
    env.axil.read(r.addr, data, resp);
    reads++;
    if (resp != 0 || data != r.value)
      fail($sformatf("%s %s: read %08h resp %0d, expected %08h", r.name, when, data, resp, r.value));
  endtask

  task register_strobes();
    int stalls = env.axil.stall_max;
    realtime start = $realtime;
    bit seen[bit [15:0]];
    collect();
    foreach (registers[i]) begin
      if (seen.exists(registers[i].addr)) fail($sformatf("%s listed twice", registers[i].name));
      seen[registers[i].addr] = 1;
      registers[i].fill = fill_value(i, registers[i].mask);
      registers[i].value = registers[i].reset_value;
    end
    if (registers.size() == 0) fail("no register to sweep");

    // reset values, then every register at its own fill
    foreach (registers[i]) check_register(registers[i], "after reset");
    foreach (registers[i]) begin
      write_register(registers[i], registers[i].fill, 4'hF);
      fill_writes++;
    end
    foreach (registers[i]) check_register(registers[i], "after the fills");

    // The first pattern strobes no byte and starts from the fill, so every byte must keep a value that no
    // other register holds in that byte. Only the strobed writes keep the random stalls of the master.
    env.axil.stall_max = 0;
    foreach (registers[i]) begin
      alk_rw_register r = registers[i];
      realtime begin_time = $realtime;
      check_register(r, "before its sweep");
      for (int s = 0; s < 16; s++) begin
        bit [31:0] data = sweep_data(r, s);
        env.axil.stall_max = stalls;
        write_register(r, data, 4'(s));
        env.axil.stall_max = 0;
        strobed_writes++;
        check_register(r, $sformatf("after %08h with strobes %04b", data, 4'(s)));
      end
      write_register(r, r.fill, 4'hF);
      fill_writes++;
      sweep_time += $realtime - begin_time;
    end
    foreach (registers[i]) check_register(registers[i], "after every sweep");

    // reset values back for the traffic at the end
    foreach (registers[i]) write_register(registers[i], registers[i].reset_value, 4'hF);
    foreach (registers[i]) check_register(registers[i], "after the reset value was written back");
    env.axil.stall_max = stalls;

    $display("register strobes: %0d registers, %0d strobed writes and %0d fill writes, %0d reads checked",
             registers.size(), strobed_writes, fill_writes, reads);
    $display("register strobes: sweeps %.1f us, %.1f us in all", sweep_time / 1000.0,
             ($realtime - start) / 1000.0);
    expect_counts();
    resume_traffic();
  endtask

  task expect_counts();
    int expected_reads = 5 * registers.size() + 16 * registers.size();
    if (strobed_writes != 16 * registers.size() || reads != expected_reads)
      fail($sformatf("register strobes: %0d strobed writes and %0d reads, expected %0d and %0d", strobed_writes,
                     reads, 16 * registers.size(), expected_reads));
  endtask

  // The fills ran the clock at other increments, which the time replicas need not follow. The clock is
  // therefore set again, the ideal clock anchored to it, and every replica must lock within the time the
  // Registers document allows after a set.
  task resume_traffic();
    bit [31:0] status;
    bit [31:0] locked;
    bit [31:0] low;
    bit [31:0] high;
    realtime deadline;
    realtime read_start;
    env.axil.read_ok(ALK_REG_REPLICA_LOCKED, locked);
    $display("register strobes: replicas locked after the sweep %0h", locked);
    env.axil.write_ok(ALK_REG_TIME_CTRL, 1);
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    if (status[9]) fail($sformatf("time set after the sweep refused, STEP_STATUS %08h", status));
    deadline = $realtime + LockWait;
    do begin
      env.core_cycles(100);
      env.axil.read_ok(ALK_REG_REPLICA_LOCKED, locked);
    end while (locked != low_bits(num_ports) && $realtime < deadline);
    if (locked != low_bits(num_ports))
      fail($sformatf("replicas locked %0h %.0f ns after the time set", locked, LockWait));

    read_start = $realtime;
    env.axil.read_ok(ALK_REG_SCHED_TIME_LO, low);
    env.axil.read_ok(ALK_REG_SCHED_TIME_HI, high);
    env.ptp.start(read_start, real'({high, low}), 1.0);

    for (int p = 0; p < num_ports; p++) begin
      bit ok;
      env.axil.poll(env.port_reg(p, ALK_REG_PORT_STATUS), 32'h1, 32'h0, 200, ok);
      if (!ok) fail($sformatf("port %0d: PORT_MAC_CFG never reached the MAC domain", p));
    end
    env.teach(1);
  endtask
endclass
