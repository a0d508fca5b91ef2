  // reset sequences
  int init_delay = 20;

  // core reset with the init sweep held low for a while; the master presents a read and a
  // write seen_before init_done and expects both to be taken in its first cycle
  task automatic core_reset_with_early_access();
    bit [31:0] data;
    bit [1:0]  bresp_seen, rresp_seen;
    longint    init_cycle;
    @(negedge clk_core);
    rst_core  = 1'b1;
    init_done = 1'b0;
    repeat (8) @(negedge clk_core);
    rst_core = 1'b0;
    model_reset();
    fork
      begin
        repeat (init_delay) @(posedge clk_core);
        init_done <= 1'b1;
        @(posedge clk_core);
        init_cycle = cycle;
      end
      begin
        bit [1:0] resp;
        fork
          send_aw(SCRATCH, 0);
          send_w(32'h5A5A_0001, 4'hF, 0);
        join
        take_b(resp);
        bresp_seen = resp;
      end
      begin
        axi_read(ID, data, rresp_seen);
      end
    join
    check(aw_cycle == init_cycle && w_cycle == init_cycle && ar_cycle == init_cycle,
          $sformatf("first access taken at cycles %0d/%0d/%0d, init_done at %0d", aw_cycle, w_cycle,
                    ar_cycle, init_cycle));
    check(bresp_seen == 2'b00 && rresp_seen == 2'b00 && data == 32'h414C_4B54,
          $sformatf("first access after reset: id %h", data));
    model_write(SCRATCH, 32'h5A5A_0001, 4'hF);
    rd_expect(SCRATCH, 32'h5A5A_0001, "written in the first cycle");
  endtask

  // tests
  task automatic test_defaults();
    bit [15:0] unmapped[$];
    check_outputs("after reset");
    check(cfg_time_incr == 40'(longint'(1.875 * 2.0 ** 32)), "time increment is not 1.875 ns");
    foreach (model_value[a]) begin
      if (a == SCRATCH) continue;
      rd_expect(a, model_value[a], "reset value");
    end
    for (int p = 0; p < N; p++) begin
      check(mac_cfg[p*32+:10] == 10'h200 && mac_cfg[p*32+10+:21] == 0,
            $sformatf("port %0d mac configuration after reset", p));
    end
  endtask

  task automatic test_slverr();
    bit [15:0] unmapped[$];
    bit [31:0] data;
    bit [1:0]  resp;
    unmapped_list(unmapped);
    foreach (unmapped[k]) begin
      axi_read(unmapped[k], data, resp);
      check(resp == 2'b10 && data == 0, $sformatf("read of unmapped %h: resp %0d data %h", unmapped[k],
                                                  resp, data));
      axi_write(unmapped[k], $urandom, 4'hF, resp);
      check(resp == 2'b10, $sformatf("write of unmapped %h: resp %0d", unmapped[k], resp));
    end
    // read-only registers take writes and keep their value
    wr(ID, 32'h1234_5678);
    wr(VERSION, 32'h1234_5678);
    rd_expect(ID, 32'h414C_4B54, "after a write");
    rd_expect(VERSION, model_value[VERSION], "after a write");
  endtask

  task automatic test_random_rw(input int operations);
    bit [15:0] unmapped[$];
    unmapped_list(unmapped);
    repeat (operations) begin
      int        pick;
      bit [15:0] addr;
      bit [31:0] data;
      bit [3:0]  strb;
      bit [1:0]  resp;
      pick = $urandom_range(0, 9);
      addr = rw_addrs[$urandom_range(0, rw_addrs.size() - 1)];
      if (pick < 5) begin
        data = $urandom;
        strb = $urandom_range(0, 15);
        axi_write(addr, data, strb, resp);
        check(resp == 2'b00, $sformatf("write %h: resp %0d", addr, resp));
        model_write(addr, data, strb);
      end else if (pick < 9) begin
        rd_expect(addr, model_value[addr]);
      end else begin
        addr = unmapped[$urandom_range(0, unmapped.size() - 1)];
        axi_read(addr, data, resp);
        check(resp == 2'b10 && data == 0, $sformatf("read of unmapped %h", addr));
      end
    end
    repeat (3) @(posedge clk_core);
    check_outputs("after random writes");
  endtask

  // a read taken in the same cycle as the write returns the old value; one cycle later, the new
  task automatic test_same_address();
    bit [31:0] old_value, data;
    bit [1:0]  resp;
    stall_pct = 0;
    for (int round = 0; round < 8; round++) begin
      bit later;
      later = round[0];
      old_value = model_value[SCRATCH];
      @(negedge clk_core);
      fork
        begin
          fork
            send_aw(SCRATCH, 0);
            send_w(32'hC0DE_0000 + round, 4'hF, 0);
          join
          take_b(resp);
        end
        axi_read(SCRATCH, data, resp);
      join
      check(aw_cycle == ar_cycle && w_cycle == ar_cycle, "same-cycle handshakes did not line up");
      check(data == old_value, $sformatf("same-cycle read returned %h, expected the old %h", data,
                                         old_value));
      model_write(SCRATCH, 32'hC0DE_0000 + round, 4'hF);
      // write first, read address one cycle after the write's last handshake
      old_value = model_value[SCRATCH];
      fork
        begin
          fork
            send_aw(SCRATCH, 0);
            send_w(32'hBEEF_0000 + round, 4'hF, 0);
          join
          take_b(resp);
        end
        begin
          axi_read(SCRATCH, data, resp);
        end
      join
      model_write(SCRATCH, 32'hBEEF_0000 + round, 4'hF);
      if (ar_cycle > aw_cycle && ar_cycle > w_cycle) begin
        check(data == model_value[SCRATCH], "a read after the write returned the old value");
      end
    end
    // read address one cycle after the write data
    @(negedge clk_core);
    fork
      begin
        fork
          send_aw(SCRATCH, 0);
          send_w(32'h0BAD_F00D, 4'hF, 0);
        join
        take_b(resp);
      end
      begin
        @(negedge clk_core);
        axi_read(SCRATCH, data, resp);
      end
    join
    model_write(SCRATCH, 32'h0BAD_F00D, 4'hF);
    check(ar_cycle == w_cycle + 1, "read did not follow the write by one cycle");
    check(data == 32'h0BAD_F00D, $sformatf("read one cycle after the write returned %h", data));
    stall_pct = 30;
  endtask

  // the owner's answer, remembered for the check
  bit [3:0] tbl_cmd_table_held;
  always @(posedge clk_core) if (tbl_cmd_valid) tbl_cmd_table_held <= tbl_cmd_table;

  bit [1:0]   last_status;
  bit [15:0]  last_index;
  bit [127:0] last_rdata;
  always @(posedge clk_core) begin
    if (fdb_tbl_done && tbl_cmd_table_held <= 1) begin
      last_status <= fdb_tbl_status;
      last_index  <= fdb_tbl_index;
      last_rdata  <= fdb_tbl_rdata;
    end
    if (psfp_tbl_done && tbl_cmd_table_held > 1 && tbl_cmd_table_held <= 3) begin
      last_status <= psfp_tbl_status;
      last_index  <= psfp_tbl_index;
      last_rdata  <= psfp_tbl_rdata;
    end
  end

  // table engine
  task automatic table_command(input bit [3:0] table_id, input bit [2:0] op, input bit [15:0] index,
                               input bit [127:0] data, output bit [31:0] status);
    for (int k = 0; k < 4; k++) begin
      wr(TBL_DATA0 + 4 * k, data[32*k+:32]);
      model_write(TBL_DATA0 + 4 * k, data[32*k+:32], 4'hF);
    end
    wr(TBL_INDEX, index);
    model_write(TBL_INDEX, index, 4'hF);
    wr(TBL_CMD, {25'd0, op, table_id});
    do rd(TBL_STATUS, status); while (status[0]);
  endtask

  task automatic test_table(input int commands);
    bit [31:0] status;
    bit [31:0] word;
    int        seen_before;
    stray_done = 1'b1;
    foreach (table_mem[t]) table_mem[t].delete();
    repeat (commands) begin
      tbl_cmd_t   cmd;
      bit [1:0]   expect_status;
      bit [15:0]  expect_index;
      bit [127:0] expect_data;
      bit [127:0] shadow;
      cmd.table_id = $urandom_range(0, 3);
      cmd.op       = $urandom_range(0, 5);
      cmd.index    = $urandom_range(0, 9);
      cmd.data     = {$urandom, $urandom, $urandom, 28'd0, 4'($urandom_range(0, 5))};
      seen_before       = seen_cmds.size();
      table_command(cmd.table_id, cmd.op, cmd.index, cmd.data, status);
      // the owner model already answered; recompute on a copy of the table state
      check(seen_cmds.size() == seen_before + 1, "table command not seen exactly once");
      if (seen_cmds.size() == seen_before + 1) begin
        check(seen_cmds[seen_before] == cmd, $sformatf("table command fields changed on the way: %p", seen_cmds[seen_before]));
      end
      check(status[1] && !status[0], $sformatf("table status %h: not done", status));
      shadow = 0;
      for (int k = 0; k < 4; k++) begin
        rd(TBL_DATA0 + 4 * k, word);
        shadow[32*k+:32] = word;
      end
      expect_status = last_status;
      expect_index  = last_index;
      expect_data   = (cmd.op == `ALK_TBL_OP_READ || cmd.op == `ALK_TBL_OP_LOOKUP) &&
          last_status == `ALK_TBL_ST_OK ? last_rdata : cmd.data;
      check(status[3:2] == expect_status, $sformatf("op %0d table %0d: status %0d, owner said %0d",
                                                    cmd.op, cmd.table_id, status[3:2], expect_status));
      check(status[31:16] == expect_index, $sformatf("op %0d: result index %0d, owner said %0d", cmd.op,
                                                     status[31:16], expect_index));
      check(shadow == expect_data, $sformatf("op %0d: shadow data %h, expected %h", cmd.op, shadow,
                                             expect_data));
      model_value[TBL_DATA0] = shadow[31:0];
      model_value[TBL_DATA0+4] = shadow[63:32];
      model_value[TBL_DATA0+8] = shadow[95:64];
      model_value[TBL_DATA0+12] = shadow[127:96];
    end
    stray_done = 1'b0;

    // tables without an owner are refused without a command
    for (int t = 4; t < 16; t++) begin
      seen_before = seen_cmds.size();
      table_command(t, `ALK_TBL_OP_READ, 1, 0, status);
      check(status[3:2] == `ALK_TBL_ST_REFUSED && status[1] && seen_cmds.size() == seen_before,
            $sformatf("table %0d: status %h", t, status));
    end

    // a command while busy is refused and flagged, and the first one completes
    wr(IRQ_STATUS, 32'hF);
    answer_delay_max = 200;
    seen_before = seen_cmds.size();
    wr(TBL_INDEX, 3);
    model_write(TBL_INDEX, 3, 4'hF);
    wr(TBL_CMD, {25'd0, 3'(`ALK_TBL_OP_READ), 4'd1});
    rd(TBL_STATUS, status);
    if (status[0]) begin
      wr(TBL_CMD, {25'd0, 3'(`ALK_TBL_OP_WRITE), 4'd0});
      rd(TBL_STATUS, status);
      check(status[4], "command while busy not flagged");
      rd(IRQ_STATUS, word);
      check(word[3], "refused command not in the interrupt status");
      do rd(TBL_STATUS, status); while (status[0]);
      check(seen_cmds.size() == seen_before + 1 && seen_cmds[seen_before].table_id == 1,
            "the refused command reached an owner");
      check(status[4] && status[1], "refused flag or done lost at completion");
      wr(IRQ_STATUS, 32'h8);
      rd(TBL_STATUS, status);
      check(!status[4], "refused flag not cleared by a write of one");
    end else begin
      check(0, "engine not busy right after a slow command");
    end
    answer_delay_max = 20;

    // done interrupt
    wr(IRQ_STATUS, 32'hF);
    wr(IRQ_ENABLE, 32'h4);
    model_write(IRQ_ENABLE, 32'h4, 4'hF);
    check(!irq, "irq with nothing pending");
    table_command(2, `ALK_TBL_OP_READ, 5, 0, status);
    repeat (2) @(posedge clk_core);
    check(irq, "no irq after a table command completed");
    wr(IRQ_STATUS, 32'h4);
    repeat (2) @(posedge clk_core);
    check(!irq, "irq still high after the done bit was cleared");
    wr(IRQ_ENABLE, 0);
    model_write(IRQ_ENABLE, 0, 4'hF);

    // an owner that never answers
    owners_silent = 1'b1;
    table_command(0, `ALK_TBL_OP_READ, 7, 0, status);
    check(status[1] && status[5] && status[3:2] == `ALK_TBL_ST_REFUSED,
          $sformatf("timeout status %h", status));
    owners_silent = 1'b0;
    table_command(0, `ALK_TBL_OP_WRITE, 7, 128'h1234, status);
    check(status[1] && !status[5] && status[3:2] == `ALK_TBL_ST_OK, "engine did not recover from a timeout");
  endtask

  // status registers after a core reset, first with nothing behind them and then after a
  // timed-out command and a command refused while busy
  task automatic test_status_reset();
    bit [31:0] status;
    for (int r = 0; r < 2; r++) begin
      rd_expect(TBL_STATUS, 32'h0, "reset value");
      rd_expect(TBL_CMD, 32'h0, "reset value");
      rd_expect(IRQ_STATUS, 32'h0, "reset value");

      owners_silent = 1'b1;
      wr(TBL_CMD, {25'd0, 3'(`ALK_TBL_OP_READ), 4'd0});
      wr(TBL_CMD, {25'd0, 3'(`ALK_TBL_OP_READ), 4'd1});
      do rd(TBL_STATUS, status); while (status[0]);
      owners_silent = 1'b0;
      check(status[5] && status[4] && status[1] && status[3:2] == `ALK_TBL_ST_REFUSED,
            $sformatf("status %h after a timeout and a refused command", status));
      rd_expect(IRQ_STATUS, 32'hC, "after a timeout and a refused command");

      core_reset_with_early_access();
    end
  endtask

  // counters
  task automatic test_counters();
    bit [31:0] word;
    wr(COUNTER_CTRL, 1);
    @(posedge clk_core);
    clear_counts();
    events_on = 1'b1;
    repeat (3000) @(posedge clk_core);
    @(negedge clk_core);
    events_on = 1'b0;
    repeat (6) @(posedge clk_core);
    for (int p = 0; p < N; p++) begin
      rd_expect(CNT_BASE + 128 * p + 0, count_rx[p], $sformatf("port %0d rx frames", p));
      rd_expect(CNT_BASE + 128 * p + 4, count_tx[p], $sformatf("port %0d tx frames", p));
      rd_expect(CNT_BASE + 128 * p + 8, count_ibuf[p], $sformatf("port %0d ibuf drops", p));
      rd_expect(CNT_BASE + 128 * p + 12, count_obuf[p], $sformatf("port %0d obuf discards", p));
      for (int r = 0; r < 16; r++) begin
        rd_expect(CNT_BASE + 128 * p + 64 + 4 * r, count_reason[p][r], $sformatf("port %0d reason %0d", p, r));
      end
    end
    rd_expect(CNT_GLOBAL + 0, count_learn, "learn events");
    rd_expect(CNT_GLOBAL + 4, count_learn_drop, "learn drops");
    rd_expect(CNT_GLOBAL + 8, count_age, "age events");
    check(count_rx[0] > 100 && count_reason[0][3] > 0, "too few events to count");

    // counters keep counting while read, then clear together
    events_on = 1'b1;
    repeat (50) @(posedge clk_core);
    rd(CNT_BASE, word);
    check(word >= count_rx[0] - 60 && word <= count_rx[0], "rx counter not counting during reads");
    @(negedge clk_core);
    events_on = 1'b0;
    wr(COUNTER_CTRL, 1);
    repeat (3) @(posedge clk_core);
    for (int p = 0; p < N; p++) rd_expect(CNT_BASE + 128 * p, 0, "rx frames after clear");
    rd_expect(CNT_GLOBAL, 0, "learn events after clear");
    rd_expect(COUNTER_CTRL, 0, "counter control");
  endtask

  // mac configuration
  // a delivered bundle carries bit 31, the reset value does not
  task automatic wait_mac_cfg(input int p, input bit [31:0] written, input string what);
    int        waited = 0;
    bit [31:0] value;
    value = written | 32'h8000_0000;
    while (mac_cfg[p*32+:32] !== value && waited < 200) begin
      @(posedge mac_clk[p]);
      waited++;
    end
    check(mac_cfg[p*32+:32] === value, $sformatf("port %0d %s: mac side holds %h, expected %h", p, what,
                                                 mac_cfg[p*32+:32], value));
  endtask

  task automatic test_mac();
    bit [31:0] value[N];
    bit [31:0] word;
    for (int p = 0; p < N; p++) begin
      value[p] = $urandom_range(0, 1023);
      wr(PORT_BASE + 32 * p + 12, value[p]);
      model_write(PORT_BASE + 32 * p + 12, value[p], 4'hF);
    end
    for (int p = 0; p < N; p++) wait_mac_cfg(p, value[p], "after a write");
    for (int p = 0; p < N; p++) begin
      rd(PORT_BASE + 32 * p + 16, word);
      check(word == 0, $sformatf("port %0d status %h after delivery", p, word));
    end

    // a mac reset alone clears the mac side, and the bundle is sent again once the port leaves reset
    for (int p = 0; p < N; p++) begin
      int       other;
      bit       saw_default;
      other = (p + 1) % N;
      @(posedge mac_clk[p]);
      mac_rst[p] <= 1'b1;
      @(posedge mac_clk[p]);
      mac_rst[p] <= 1'b0;
      saw_default = 0;
      fork
        begin
          while (!port_rst_core[p]) @(posedge clk_core);
          while (port_rst_core[p] || port_rst_mac[p]) begin
            @(posedge mac_clk[p]);
            if (mac_cfg[p*32+:32] == 32'h200) saw_default = 1;
          end
        end
      join
      check(saw_default, $sformatf("port %0d mac side not reset with the port", p));
      wait_mac_cfg(p, value[p], "after its mac reset");
      if (N > 1) begin
        check(mac_cfg[other*32+:32] == (value[other] | 32'h8000_0000),
              $sformatf("port %0d disturbed by port %0d reset", other, p));
      end
      rd_expect(PORT_BASE + 32 * p + 12, value[p], "register after the mac reset");
    end

    // writes placed around the cycle in which the port leaves reset: the newest value always wins
    begin
      longint pulse_cycle, fall_cycle, exec_cycle;
      int     span;
      int     aim;
      bit     hit_first;
      span      = -1;
      aim       = -4;
      hit_first = 0;
      for (int run = 0; run < 10; run++) begin
        bit [31:0] newer;
        int        delay;
        bit [1:0]  resp;
        newer = $urandom_range(0, 1023);
        @(posedge mac_clk[0]);
        mac_rst[0] <= 1'b1;
        @(posedge mac_clk[0]);
        mac_rst[0] <= 1'b0;
        @(posedge clk_core);
        pulse_cycle = cycle;
        if (span < 0) begin
          while (!port_rst_core[0]) @(posedge clk_core);
          while (port_rst_core[0]) @(posedge clk_core);
          span = cycle - pulse_cycle;
          continue;
        end
        // aim each write at the cycle the port left reset in the run before
        delay = span + aim;
        fork
          begin
            repeat (delay) @(posedge clk_core);
            stall_pct = 0;
            fork
              send_aw(PORT_BASE + 12, 0);
              send_w(newer, 4'hF, 0);
            join
            take_b(resp);
            stall_pct = 30;
          end
          begin
            while (!(dut.write_exec && dut.aw_addr_reg == PORT_BASE + 12)) @(posedge clk_core);
            exec_cycle = cycle;
          end
          begin
            while (!port_rst_core[0]) @(posedge clk_core);
            while (port_rst_core[0]) @(posedge clk_core);
            fall_cycle = cycle;
          end
        join
        if (exec_cycle == fall_cycle) hit_first = 1;
        aim = aim + int'(fall_cycle - exec_cycle) + ((run % 3) - 1);
        model_write(PORT_BASE + 12, newer, 4'hF);
        wait_mac_cfg(0, newer, $sformatf("write %0d cycles from leaving reset", exec_cycle - fall_cycle));
        repeat (40) @(posedge mac_clk[0]);
        check(mac_cfg[31:0] == (newer | 32'h8000_0000), "a stale resend overtook the newer write");
      end
      check(hit_first, "no write landed in the first cycle after the port reset");
    end
  endtask

  // time and time stamps
  task automatic test_time();
    bit [31:0] ns, sec_lo, sec_hi, frac, word;
    bit [111:0] at;
    bit [47:0] sec;
    bit [31:0] set_ns, set_frac;
    int        pulses;
    logic [111:0] set_seen;

    // atomic read: the three words come from one cycle of the clock
    repeat (20) begin
      rd(TIME_NOW_NS, ns);
      rd(TIME_NOW_SEC_LO, sec_lo);
      rd(TIME_NOW_SEC_HI, sec_hi);
      rd(TIME_NOW_FRAC, frac);
      check(history.exists(frac), "fraction of the snapshot never existed");
      if (history.exists(frac)) begin
        at = history[frac];
        check(at[63:32] == ns && at[111:64] == {sec_hi[15:0], sec_lo},
              $sformatf("snapshot mixes cycles: ns %0d sec %h, clock had ns %0d sec %h", ns,
                        {sec_hi[15:0], sec_lo}, at[63:32], at[111:64]));
      end
    end

    // set strobe: one pulse carrying the three set words
    sec      = {$urandom, $urandom};
    set_ns   = $urandom_range(0, 999_999_999);
    set_frac = $urandom;
    wr(TIME_SET_FRAC, set_frac);
    wr(TIME_SET_NS, set_ns);
    wr(TIME_SET_SEC_LO, sec[31:0]);
    wr(TIME_SET_SEC_HI, sec[47:32]);
    model_write(TIME_SET_FRAC, set_frac, 4'hF);
    model_write(TIME_SET_NS, set_ns, 4'hF);
    model_write(TIME_SET_SEC_LO, sec[31:0], 4'hF);
    model_write(TIME_SET_SEC_HI, sec[47:32], 4'hF);
    pulses = 0;
    fork
      wr(TIME_CTRL, 1);
      repeat (60) begin
        @(posedge clk_core);
        if (time_set_valid) begin
          pulses++;
          set_seen = time_set_value;
        end
      end
    join
    check(pulses == 1, $sformatf("%0d set pulses for one write", pulses));
    check(set_seen == {sec, set_ns, set_frac}, $sformatf("set value %h", set_seen));
    wr(TIME_CTRL, 0);
    wr(TIME_CTRL, 1, 4'h2);
    rd_expect(TIME_CTRL, 0, "time control reads zero");

    // increment
    wr(TIME_INCR_NS, 32'h3);
    wr(TIME_INCR_FRAC, 32'h8000_0000);
    model_write(TIME_INCR_NS, 32'h3, 4'hF);
    model_write(TIME_INCR_FRAC, 32'h8000_0000, 4'hF);
    @(posedge clk_core);
    check(cfg_time_incr == 40'h03_8000_0000, "time increment output");

    // time stamp pops: each slot in turn, some empty
    for (int s = 0; s < 2 * N; s++) begin
      int entries = $urandom_range(0, 3);
      for (int k = 0; k < entries; k++) ts_queue[s].push_back({$urandom, $urandom, $urandom, $urandom});
    end
    @(posedge clk_core);
    rd(TS_PENDING, word);
    for (int s = 0; s < 2 * N; s++) check(word[s] == (ts_queue[s].size() != 0), "pending bit of a slot");
    repeat (6 * N) begin
      int        s;
      bit [99:0] expect_rec;
      bit        found;
      bit [31:0] ts_ns, ts_sec_lo, ts_sec_hi;
      s     = $urandom_range(0, 2 * N - 1);
      found = ts_queue[s].size() != 0;
      if (found) expect_rec = ts_queue[s][0];
      rd(TS_POP + 4 * s, word);
      rd(TS_NS, ts_ns);
      rd(TS_SEC_LO, ts_sec_lo);
      rd(TS_SEC_HI, ts_sec_hi);
      if (found) begin
        check(word == {1'b1, 3'd0, expect_rec[83:80], 8'd0, expect_rec[99:84]},
              $sformatf("slot %0d pop word %h", s, word));
        check(ts_ns == expect_rec[31:0] && {ts_sec_hi[15:0], ts_sec_lo} == expect_rec[79:32],
              $sformatf("slot %0d time stamp", s));
      end else begin
        check(word == 0 && ts_ns == 0 && ts_sec_lo == 0, $sformatf("slot %0d empty pop %h", s, word));
      end
    end
    check(ts_requests > 0, "no time stamp request reached the fifo");

    // pending and overflow interrupts
    while (ts_queue[0].size() < 2) ts_queue[0].push_back(100'h5);
    wr(TS_PENDING_EN, 1);
    wr(IRQ_ENABLE, 32'h3);
    model_write(TS_PENDING_EN, 1, 4'hF);
    model_write(IRQ_ENABLE, 32'h3, 4'hF);
    repeat (2) @(posedge clk_core);
    check(irq, "no irq with a pending time stamp");
    while (ts_queue[0].size() != 0) rd(TS_POP, word);
    repeat (2) @(posedge clk_core);
    check(!irq, "irq stays after the fifo was emptied");
    @(negedge clk_core);
    ts_overflow = 2'b10;
    @(negedge clk_core);
    ts_overflow = '0;
    rd(TS_OVERFLOW, word);
    check(word == 2, $sformatf("overflow status %h", word));
    wr(TS_OVERFLOW_EN, 2);
    model_write(TS_OVERFLOW_EN, 2, 4'hF);
    repeat (2) @(posedge clk_core);
    check(irq, "no irq on an enabled overflow");
    rd(IRQ_STATUS, word);
    check(word[1] && !word[0], $sformatf("interrupt status %h", word));
    wr(TS_OVERFLOW, 2);
    rd(TS_OVERFLOW, word);
    check(word == 0, "overflow not cleared by a write of one");
    repeat (2) @(posedge clk_core);
    check(!irq, "irq after the overflow was cleared");
    wr(IRQ_ENABLE, 0);
    model_write(IRQ_ENABLE, 0, 4'hF);
  endtask

  // sequence
  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    axi_idle();
    cycle        = 0;
    now_sec      = 48'h1234;
    now_ns       = 0;
    now_frac     = 0;
    rst_core     = 1'b1;
    mac_rst      = '1;
    init_done    = 1'b0;
    events_on    = 1'b0;
    ts_overflow  = '0;
    owners_silent = 1'b0;
    stray_done   = 1'b0;
    verdict_valid = '0;
    clear_counts();
    repeat (10) @(posedge mac_clk[0]);
    mac_rst = '0;
    core_reset_with_early_access();

    if (test == "all" || test == "regs") begin
      test_defaults();
      test_slverr();
      test_same_address();
      test_random_rw(600);
    end
    if (test == "all" || test == "table") test_table(150);
    if (test == "all" || test == "counters") test_counters();
    if (test == "all" || test == "mac") test_mac();
    if (test == "all" || test == "time") test_time();
    if (test == "status") test_status_reset();
    if (test == "all" || test == "reset") begin
      test_random_rw(100);
      core_reset_with_early_access();
      test_defaults();
      for (int p = 0; p < N; p++) wait_mac_cfg(p, 32'h200, "after a core reset");
    end

    if (checks < 20) begin
      errors++;
      $error("only %0d checks ran", checks);
    end
    if (errors == 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #3000000;
    $fatal(1, "watchdog: %0d checks, %0d errors", checks, errors);
  end
