  // reset sequences
  // longer than the counter sweep, so that init_done is the later of the two
  int init_delay = 1200;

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
    if (init_delay > 1100) begin
      check(aw_cycle == init_cycle && w_cycle == init_cycle && ar_cycle == init_cycle,
            $sformatf("first access taken at cycles %0d/%0d/%0d, init_done at %0d", aw_cycle,
                      w_cycle, ar_cycle, init_cycle));
    end else begin
      // the 1,024-entry counter sweep ends later than init_done
      check(aw_cycle == w_cycle && w_cycle == ar_cycle && aw_cycle >= init_cycle + 1024 - init_delay &&
            aw_cycle <= init_cycle + 1100 - init_delay,
            $sformatf("first access taken at cycle %0d, init_done at %0d", aw_cycle, init_cycle));
    end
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
    for (int o = 0; o < 4; o++) begin
      if (owner_done[o] && owner_of(tbl_cmd_table_held) == o) begin
        last_status <= owner_status[o];
        last_index  <= owner_index[o];
        last_rdata  <= owner_rdata[o];
      end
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
      cmd.table_id = $urandom_range(0, 8);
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

    // every owned table reaches its owner, checked above; the rest are refused without a command
    for (int t = 0; t < 9; t++) begin
      bit found = 0;
      foreach (seen_cmds[k]) if (seen_cmds[k].table_id == t) found = 1;
      check(found, $sformatf("no command for table %0d reached an owner", t));
    end
    for (int t = 9; t < 16; t++) begin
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
  localparam bit [2:0] G_PORT = 0, G_CLASS = 1, G_STREAM = 2, G_METER = 3;

  task automatic read_window(input bit [2:0] group, input int index, input int counter,
                             output bit [63:0] value);
    bit [31:0] lo, hi;
    wr(CNT_SEL, {5'd0, group, 3'd0, 5'(counter), 6'd0, 10'(index)});
    model_write(CNT_SEL, {5'd0, group, 3'd0, 5'(counter), 6'd0, 10'(index)}, 4'hF);
    rd(CNT_LO, lo);
    rd(CNT_HI, hi);
    value = {hi, lo};
  endtask

  task automatic read_direct(input int p, input int k, output bit [63:0] value);
    bit [31:0] lo, hi;
    rd(CNT_BASE + 128 * p + 4 * k, lo);
    rd(CNT_HI, hi);
    value = {hi, lo};
  endtask

  task automatic wait_clear_done();
    bit [31:0] word;
    int        polls = 0;
    do begin
      rd(CNT_STATUS, word);
      polls++;
    end while (word[0] && polls < 1000);
    check(!word[0], "counter sweep did not end");
  endtask

  // every walked counter is visited within two passes once the events stop
  task automatic wait_drain();
    repeat (2 * 32 * N + 64) @(posedge clk_core);
  endtask

  function automatic bit port_slot(input int k);
    return k < 11 || k >= 16;
  endfunction

  task automatic check_all_counters(input string when);
    bit [63:0] value;
    bit [31:0] word;
    int        f;
    int        m;
    for (int p = 0; p < N; p++) begin
      for (int k = 0; k < 32; k++) begin
        if (!port_slot(k)) continue;
        if ((k + p) % 2 == 0) read_direct(p, k, value);
        else read_window(G_PORT, p, k, value);
        check(value == count_port[p][k], $sformatf("%s: port %0d counter %0d is %0d, model %0d", when,
                                                   p, k, value, count_port[p][k]));
      end
      for (int c = 0; c < 8; c++) begin
        for (int k = 0; k < 4; k++) begin
          read_window(G_CLASS, p * 8 + c, k, value);
          check(value == count_class[p][c][k], $sformatf("%s: port %0d class %0d counter %0d is %0d, model %0d",
                                                         when, p, c, k, value, count_class[p][c][k]));
        end
      end
    end
    stream_used[1023] = 1;
    stream_used[5] = 1;
    if (stream_used.first(f)) begin
      do begin
        for (int k = 0; k < 6; k++) begin
          read_window(G_STREAM, f, k, value);
          check(value == count_stream[f][k], $sformatf("%s: stream %0d counter %0d is %0d, model %0d",
                                                       when, f, k, value, count_stream[f][k]));
        end
      end while (stream_used.next(f));
    end
    meter_used[255] = 1;
    meter_used[3] = 1;
    if (meter_used.first(m)) begin
      do begin
        for (int k = 0; k < 3; k++) begin
          read_window(G_METER, m, k, value);
          check(value == count_meter[m][k], $sformatf("%s: meter %0d counter %0d is %0d, model %0d", when,
                                                      m, k, value, count_meter[m][k]));
        end
      end while (meter_used.next(m));
    end
    for (int k = 0; k < 3; k++) begin
      rd(CNT_GLOBAL + 4 * k, word);
      check(word == 32'(count_global[k]), $sformatf("%s: fdb counter %0d is %0d, model %0d", when, k,
                                                    word, count_global[k]));
    end
  endtask

  task automatic test_counters();
    bit [63:0] value;
    bit [31:0] word;
    bit [1:0]  resp;
    event_mode = 0;
    wr(COUNTER_CTRL, 1);
    wait_clear_done();
    wait_drain();
    clear_counts();

    // random events, then every event in every cycle with one hot filter and meter, then random again
    hot_filter = 517;
    hot_meter  = 129;
    event_mode = 1;
    repeat (3000) @(posedge clk_core);
    @(negedge clk_core);
    event_mode = 2;
    repeat (6 * 32 * N) @(posedge clk_core);
    @(negedge clk_core);
    event_mode = 1;
    repeat (1000) @(posedge clk_core);
    @(negedge clk_core);
    event_mode = 0;
    wait_drain();
    check(count_port[0][0] > 1000 && count_stream[hot_filter][0] > 100 && count_port[0][19] > 0,
          "too few events to count");
    check_all_counters("after traffic");

    // selections outside a group are refused
    wr(CNT_SEL, {5'd0, 3'd0, 3'd0, 5'd12, 6'd0, 10'd0});
    axi_read(CNT_LO, word, resp);
    check(resp == 2'b10 && word == 0, "port counter 12 answered");
    wr(CNT_SEL, {5'd0, 3'd2, 3'd0, 5'd6, 6'd0, 10'd0});
    axi_read(CNT_LO, word, resp);
    check(resp == 2'b10, "stream counter 6 answered");
    wr(CNT_SEL, {5'd0, 3'd5, 3'd0, 5'd0, 6'd0, 10'd0});
    axi_read(CNT_LO, word, resp);
    check(resp == 2'b10, "group 5 answered");
    wr(CNT_SEL, {5'd0, 3'd0, 3'd0, 5'd0, 6'd0, 10'(N)});
    axi_read(CNT_LO, word, resp);
    check(resp == 2'b10, "a port beyond the build answered");
    model_value[CNT_SEL] = {5'd0, 3'd0, 3'd0, 5'd0, 6'd0, 10'(N)};

    // a clear with no events leaves every counter at zero
    wr(COUNTER_CTRL, 1);
    rd(CNT_STATUS, word);
    check(word[0], "no sweep running right after the clear");
    wait_clear_done();
    clear_counts();
    check_all_counters("after a clear");

    // a clear under traffic: each counter ends between the events since the clear and those since the
    // sweep ended
    begin
      longint unsigned at_clear[N][32];
      longint unsigned at_done[N][32];
      longint unsigned stream_at_clear[1024][6];
      longint unsigned stream_at_done[1024][6];
      int              f;
      event_mode = 1;
      repeat (500) @(posedge clk_core);
      @(negedge clk_core);
      at_clear = count_port;
      stream_at_clear = count_stream;
      wr(COUNTER_CTRL, 1);
      wait_clear_done();
      @(negedge clk_core);
      at_done = count_port;
      stream_at_done = count_stream;
      repeat (300) @(posedge clk_core);
      @(negedge clk_core);
      event_mode = 0;
      wait_drain();
      if (stream_used.first(f)) begin
        do begin
          for (int k = 0; k < 6; k++) begin
            read_window(G_STREAM, f, k, value);
            check(value <= count_stream[f][k] - stream_at_clear[f][k] &&
                  value >= count_stream[f][k] - stream_at_done[f][k],
                  $sformatf("stream %0d counter %0d is %0d after a clear under traffic", f, k, value));
          end
        end while (stream_used.next(f));
      end
      for (int p = 0; p < N; p++) begin
        for (int k = 0; k < 32; k++) begin
          if (!port_slot(k)) continue;
          read_direct(p, k, value);
          check(value <= count_port[p][k] - at_clear[p][k] && value >= count_port[p][k] - at_done[p][k],
                $sformatf("port %0d counter %0d is %0d after a clear under traffic, bounds %0d to %0d", p,
                          k, value, count_port[p][k] - at_done[p][k], count_port[p][k] - at_clear[p][k]));
        end
      end
    end

    test_counter_carry();
  endtask

  // a 64-bit read taken while the low word carries never mixes two values
  task automatic test_counter_carry();
    bit [63:0] value, earlier, after, preload;
    int        addr;
    int        reads;
    int        walk_at;
    bit [31:0] word;
    event_mode = 0;
    wr(COUNTER_CTRL, 1);
    wait_clear_done();
    wait_drain();
    clear_counts();

    // stream group: the hot filter hit in every cycle across its carry
    hot_filter = 77;
    hot_meter  = 200;
    preload    = 64'h0000_0004_FFFF_FF80;
    dut.u_counters.u_stream_ram.u_ram.g_flops.mem[hot_filter][63:0] = preload;
    dut.u_counters.u_meter_ram.u_ram.g_flops.mem[hot_meter][191:128] = preload;
    count_stream[hot_filter][0] = preload;
    count_meter[hot_meter][2] = preload;
    @(negedge clk_core);
    event_mode = 2;
    repeat (400) @(posedge clk_core);
    @(negedge clk_core);
    event_mode = 0;
    repeat (20) @(posedge clk_core);
    read_window(G_STREAM, hot_filter, 0, value);
    check(value == count_stream[hot_filter][0] && value > 64'h0000_0005_0000_0000,
          $sformatf("matching frames of filter %0d across the carry: %h, model %h", hot_filter, value,
                    count_stream[hot_filter][0]));
    read_window(G_METER, hot_meter, 2, value);
    check(value == count_meter[hot_meter][2], $sformatf("red frames of meter %0d across the carry: %h, model %h",
                                                        hot_meter, value, count_meter[hot_meter][2]));

    // short bursts on one filter with the carry at every position of the burst
    for (int length = 1; length <= 5; length++) begin
      for (int at = 1; at <= length; at++) begin
        hot_filter = 900 + length * 8 + at;
        preload = {32'h0000_0009, 32'hFFFF_FFFF - 32'(at - 1)};
        dut.u_counters.u_stream_ram.u_ram.g_flops.mem[hot_filter][63:0] = preload;
        count_stream[hot_filter][0] = preload;
        @(negedge clk_core);
        event_mode = 2;
        repeat (length) @(negedge clk_core);
        event_mode = 0;
        repeat (12) @(posedge clk_core);
        read_window(G_STREAM, hot_filter, 0, value);
        check(value == count_stream[hot_filter][0] && value == preload + length,
              $sformatf("burst of %0d with the carry at %0d: %h, model %h", length, at, value,
                        count_stream[hot_filter][0]));
      end
    end

    // two updates of one filter with idle cycles between them, the first one carrying
    for (int gap = 1; gap <= 4; gap++) begin
      hot_filter = 960 + gap;
      preload = {32'h0000_000A, 32'hFFFF_FFFF};
      dut.u_counters.u_stream_ram.u_ram.g_flops.mem[hot_filter][63:0] = preload;
      count_stream[hot_filter][0] = preload;
      @(negedge clk_core);
      event_mode = 2;
      @(negedge clk_core);
      event_mode = 0;
      repeat (gap) @(negedge clk_core);
      event_mode = 2;
      @(negedge clk_core);
      event_mode = 0;
      repeat (12) @(posedge clk_core);
      read_window(G_STREAM, hot_filter, 0, value);
      check(value == preload + 2 && value == count_stream[hot_filter][0],
            $sformatf("two updates %0d cycles apart across the carry: %h, expected %h", gap + 1, value,
                      preload + 2));
    end

    // walked group: port 0 transmitted octets, preloaded while the walk is far from it and after
    // a whole walk has taken the increments of the bursts above into the RAM
    addr = `ALK_CNT_TX_OCTETS;
    preload = 64'h0000_0002_FFF0_0000;
    wait_drain();
    do begin
      @(negedge clk_core);
      walk_at = dut.u_counters.u_port_walk.walk_reg;
    end while (walk_at != (addr + 16 * N) % (32 * N));
    dut.u_counters.u_port_ram.u_ram.g_flops.mem[addr] = preload;
    count_port[0][addr] = preload;
    event_mode = 2;
    reads = 0;
    repeat (60) begin
      earlier = count_port[0][addr];
      read_direct(0, addr, value);
      after = count_port[0][addr];
      reads++;
      check(value <= after && value + 64'd4_000_000 >= earlier,
            $sformatf("tx octets read %h while the model went from %h to %h", value, earlier, after));
    end
    @(negedge clk_core);
    event_mode = 0;
    wait_drain();
    read_direct(0, addr, value);
    check(value == count_port[0][addr] && value > 64'h0000_0003_0000_0000,
          $sformatf("tx octets after the carry %h, model %h", value, count_port[0][addr]));
  endtask

  // runts: one pulse of a runt, a verdict or both on port p in one cycle
  task automatic pulse_rx(input int p, input bit runt, input bit error, input bit verdict,
                          input bit drop, input bit [3:0] reason, input int length);
    bit [`ALK_VER_W-1:0] word;
    word = {$urandom, $urandom};
    word[`ALK_VER_DROP] = drop;
    word[`ALK_VER_REASON] = reason;
    word[`ALK_VER_LEN] = length;
    verdict_valid[p] = verdict;
    verdict_data[p*`ALK_VER_W+:`ALK_VER_W] = word;
    rx_runt[p] = runt;
    rx_runt_error[p] = error;
  endtask

  task automatic quiet_rx(input int p);
    verdict_valid[p] = 1'b0;
    rx_runt[p] = 1'b0;
    rx_runt_error[p] = $urandom_range(0, 1);
  endtask

  // receive counters of a port that a runt can touch: frames, octets, dropped frames and octets,
  // and the reasons receive error, runt and too long
  localparam int RX_SLOTS[7] = '{0, 4, 6, 7, 17, 18, 19};

  task automatic check_rx_slots(input int p, input longint unsigned expected[7], input string when);
    bit [63:0] value;
    for (int k = 0; k < 7; k++) begin
      read_direct(p, RX_SLOTS[k], value);
      check(value == expected[k] && value == count_port[p][RX_SLOTS[k]],
            $sformatf("%s: port %0d counter %0d is %0d, expected %0d, model %0d", when, p, RX_SLOTS[k],
                      value, expected[k], count_port[p][RX_SLOTS[k]]));
    end
  endtask

  // runt, error, verdict, drop, reason, length, then the expected change of each receive counter
  typedef struct {
    bit       runt;
    bit       error;
    bit       verdict;
    bit       drop;
    bit [3:0] reason;
    int       length;
    longint   delta[7];
  } rx_case_t;

  task automatic test_runts();
    rx_case_t cases[$];
    longint unsigned expected[N][7];
    bit [63:0] value;

    cases.push_back('{1, 0, 0, 0, 0, 0, '{1, 0, 1, 0, 0, 1, 0}});
    cases.push_back('{1, 1, 0, 0, 0, 0, '{1, 0, 1, 0, 1, 0, 0}});
    cases.push_back('{1, 0, 1, 0, 0, 100, '{2, 100, 1, 0, 0, 1, 0}});
    cases.push_back('{1, 1, 1, 1, 1, 80, '{2, 80, 2, 80, 2, 0, 0}});
    cases.push_back('{1, 0, 1, 1, 2, 70, '{2, 70, 2, 70, 0, 2, 0}});
    cases.push_back('{1, 1, 1, 1, 3, 2000, '{2, 2000, 2, 2000, 1, 0, 1}});
    cases.push_back('{1, 0, 1, 1, 3, 1500, '{2, 1500, 2, 1500, 0, 1, 1}});
    cases.push_back('{0, 1, 1, 1, 1, 90, '{1, 90, 1, 90, 1, 0, 0}});
    cases.push_back('{0, 1, 1, 0, 0, 64, '{1, 64, 0, 0, 0, 0, 0}});

    event_mode = 0;
    wr(COUNTER_CTRL, 1);
    wait_clear_done();
    wait_drain();
    clear_counts();
    foreach (expected[p, k]) expected[p][k] = 0;
    @(negedge clk_core);
    event_mode = 3;

    // each case alone on port 0, checked against its own expected change
    foreach (cases[c]) begin
      @(negedge clk_core);
      pulse_rx(0, cases[c].runt, cases[c].error, cases[c].verdict, cases[c].drop, cases[c].reason,
               cases[c].length);
      @(negedge clk_core);
      quiet_rx(0);
      for (int k = 0; k < 7; k++) expected[0][k] += cases[c].delta[k];
      wait_drain();
      check_rx_slots(0, expected[0], $sformatf("case %0d alone", c));
    end

    // every case back to back on every port at once, each port starting at another case
    for (int round = 0; round < cases.size(); round++) begin
      @(negedge clk_core);
      for (int p = 0; p < N; p++) begin
        int c;
        c = (round + p) % cases.size();
        pulse_rx(p, cases[c].runt, cases[c].error, cases[c].verdict, cases[c].drop, cases[c].reason,
                 cases[c].length);
        for (int k = 0; k < 7; k++) expected[p][k] += cases[c].delta[k];
      end
    end
    @(negedge clk_core);
    for (int p = 0; p < N; p++) quiet_rx(p);
    wait_drain();
    for (int p = 0; p < N; p++) check_rx_slots(p, expected[p], "cases back to back");
    event_mode = 0;

    // a runt and a verdict on every port in every cycle while reads stretch the walk
    @(negedge clk_core);
    event_mode = 2;
    repeat (3 * 32 * N / 8) begin
      read_direct(N - 1, 0, value);
      read_window(G_PORT, 0, 6, value);
    end
    @(negedge clk_core);
    event_mode = 1;
    repeat (2000) @(posedge clk_core);
    @(negedge clk_core);
    event_mode = 0;
    wait_drain();
    check(count_port[0][17] + count_port[0][18] > 32 * N, "too few runts to count");
    check_all_counters("after runts and verdicts in every cycle");
  endtask

  // Verdicts of frames longer than 2,047 bytes add their whole length to the received and dropped
  // octets, alone and on every port in every cycle at the largest length while reads stretch the walk.
  task automatic test_long_lengths();
    int lengths[6] = '{2048, 2100, 4096, 9000, 20000, RX_LEN_MAX};
    longint unsigned expected[N][7];
    longint unsigned verdicts[N];
    bit [63:0] value;

    event_mode = 0;
    wr(COUNTER_CTRL, 1);
    wait_clear_done();
    wait_drain();
    clear_counts();
    foreach (expected[p, k]) expected[p][k] = 0;
    @(negedge clk_core);
    event_mode = 3;

    // one too-long verdict and one passed verdict of each length, on every port in turn
    foreach (lengths[i]) begin
      for (int drop = 0; drop < 2; drop++) begin
        int p = (2 * i + drop) % N;
        @(negedge clk_core);
        pulse_rx(p, 0, 0, 1, drop == 1, (drop == 1) ? `ALK_DROP_TOO_LONG : `ALK_DROP_NONE,
                 lengths[i]);
        @(negedge clk_core);
        quiet_rx(p);
        expected[p][0] += 1;
        expected[p][1] += lengths[i];
        if (drop == 1) begin
          expected[p][2] += 1;
          expected[p][3] += lengths[i];
          expected[p][6] += 1;
        end
        wait_drain();
        check_rx_slots(p, expected[p], $sformatf("verdict of %0d bytes", lengths[i]));
      end
    end

    // the largest length on every port in every cycle, with reads stretching the walk
    foreach (verdicts[p]) verdicts[p] = count_port[p][0];
    @(negedge clk_core);
    event_mode = 2;
    repeat (4 * 32 * N / 8) begin
      read_direct(N - 1, 0, value);
      read_window(G_PORT, 0, 6, value);
    end
    @(negedge clk_core);
    event_mode = 0;
    wait_drain();
    for (int p = 0; p < N; p++) begin
      longint unsigned burst = count_port[p][0] - verdicts[p] - (count_port[p][17] + count_port[p][18]);
      read_direct(p, 4, value);
      check(value == expected[p][1] + burst * RX_LEN_MAX,
            $sformatf("port %0d received octets %0d after the burst, expected %0d", p, value,
                      expected[p][1] + burst * RX_LEN_MAX));
    end
    check(count_port[0][0] - verdicts[0] > 2 * 32 * N, "too short a burst");
    check_all_counters("after verdicts of the largest length in every cycle");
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
            while (!(dut.wr_en && dut.wr_addr == PORT_BASE + 12)) @(posedge clk_core);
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

  // joint commit
  function automatic bit [S-1:0] mask_vector(input bit [31:0] word);
    bit [S-1:0] vector;
    vector[1:0] = word[1:0];
    for (int p = 0; p < N; p++) vector[2+p] = word[16+p];
    return vector;
  endfunction

  task automatic commit(input bit [31:0] mask_word, output bit [63:0] expected_time);
    bit [1:0] resp;
    wr(COMMIT_MASK, mask_word);
    model_write(COMMIT_MASK, mask_word, 4'hF);
    axi_write(COMMIT_CTRL, 1, 4'hF, resp);
    check(resp == 2'b00, "commit write refused");
    // the write takes effect in the cycle after its later handshake
    expected_time = sched_hist[(aw_cycle > w_cycle ? aw_cycle : w_cycle) + 1] + 64'd32768;
    repeat (4) @(posedge clk_core);
  endtask

  task automatic wait_engines();
    int waited = 0;
    while (busy_engines != 0 && waited < 5000) begin
      @(posedge clk_core);
      waited++;
    end
    repeat (4) @(posedge clk_core);
  endtask

  task automatic test_commit();
    bit [63:0] expected;
    bit [31:0] word, mask_word;
    int        earlier;
    wr(IRQ_STATUS, 32'h3FFF);
    pending_hold_min = 60;
    pending_hold_max = 160;

    // an empty mask is ignored
    earlier = commit_pulses;
    commit(0, expected);
    check(commit_pulses == earlier, "a commit with an empty mask was sent");
    rd_expect(COMMIT_STATUS, 0, "after an empty commit");

    // accepted, with the lead carried into the high word
    @(negedge clk_core);
    sched_now = 64'h0000_0005_FFFF_C000 + $urandom_range(0, 16'h3FFF);
    mask_word = 32'h1 | (32'h1 << (16 + N - 1));
    earlier = commit_pulses;
    commit(mask_word, expected);
    check(commit_pulses == earlier + 1, $sformatf("%0d commit pulses for one commit", commit_pulses - earlier));
    check(last_commit_mask == mask_vector(mask_word), $sformatf("commit mask %b", last_commit_mask));
    check(last_commit_time == expected && expected[63:32] == 32'h6,
          $sformatf("commit time %h, expected %h", last_commit_time, expected));
    rd_expect(COMMIT_TIME_LO, expected[31:0], "commit time");
    rd_expect(COMMIT_TIME_HI, expected[63:32], "commit time");
    rd(COMMIT_STATUS, word);
    check(word[0] && !word[1], $sformatf("status %h while the schedules are pending", word));

    // refused while a schedule of the mask, or any other, is pending
    earlier = commit_pulses;
    commit(32'h1, expected);
    commit(32'h2, expected);
    check(commit_pulses == earlier, "a commit went out while a schedule was pending");
    rd(COMMIT_STATUS, word);
    check(word[1], "refusal not shown in the commit status");
    rd(IRQ_STATUS, word);
    check(word[5] && !word[4], $sformatf("interrupt status %h after a refusal", word));

    // done once every committed schedule has left pending
    wait_engines();
    rd(IRQ_STATUS, word);
    check(word[4], "no commit done after the schedules left pending");
    rd(COMMIT_STATUS, word);
    check(!word[0] && word[1], $sformatf("status %h after the change", word));
    wr(IRQ_STATUS, 32'h30);
    rd_expect(IRQ_STATUS, 0, "after clearing the commit bits");

    // the next accepted commit clears the refusal
    earlier = commit_pulses;
    commit(32'h2 | (32'h1 << 16), expected);
    check(commit_pulses == earlier + 1 && last_commit_mask == mask_vector(32'h2 | (32'h1 << 16)),
          "second commit");
    rd(COMMIT_STATUS, word);
    check(!word[1] && word[0], $sformatf("status %h after an accepted commit", word));
    wait_engines();

    // a schedule that never raises pending counts as done after the limit, and is pending until then
    mute_engines = '1;
    stall_pct = 0;
    earlier = commit_pulses;
    wr(COMMIT_MASK, 1);
    model_write(COMMIT_MASK, 1, 4'hF);
    wr(COMMIT_CTRL, 1);
    rd(COMMIT_STATUS, word);
    check(word[0] && !word[1], $sformatf("status %h before a silent schedule reached the limit", word));
    wr(COMMIT_MASK, 2);
    model_write(COMMIT_MASK, 2, 4'hF);
    wr(COMMIT_CTRL, 1);
    rd(COMMIT_STATUS, word);
    check(word[1], "a commit right after another was not refused");
    check(commit_pulses == earlier + 1, "a commit right after another was sent");
    stall_pct = 30;
    mute_engines = 0;
    repeat (30) @(posedge clk_core);
    rd(IRQ_STATUS, word);
    check(word[4], "no commit done for a schedule that never went pending");
    rd(COMMIT_STATUS, word);
    check(word == (32'h2 | 32'(lead_expected()) << 3), $sformatf("status %h after a silent schedule", word));
    wr(IRQ_STATUS, 32'h30);

    // change error from any engine, cleared from either register
    for (int round = 0; round < 2; round++) begin
      @(negedge clk_core);
      evt_change_error[$urandom_range(0, S-1)] = 1'b1;
      @(negedge clk_core);
      evt_change_error = '0;
      rd(COMMIT_STATUS, word);
      check(word[2], "change error not in the commit status");
      rd(IRQ_STATUS, word);
      check(word[6], "change error not in the interrupt status");
      if (round == 0) wr(COMMIT_STATUS, 32'h4);
      else wr(IRQ_STATUS, 32'h40);
      rd(COMMIT_STATUS, word);
      check(word == (32'h2 | 32'(lead_expected()) << 3), $sformatf("status %h after clearing the change error",
                                                                   word));
      rd_expect(IRQ_STATUS, 0, "after clearing the change error");
    end
  endtask

  // the lead bit a read of COMMIT_STATUS must show: the read samples in the cycle after its
  // handshake, and the bit clears two cycles after the schedule time reaches the commit time
  function automatic bit lead_expected();
    return commit_pulses != 0 && sched_hist[ar_cycle - 1] < last_commit_time;
  endfunction

  task automatic wait_commit_lead();
    bit [31:0] word;
    int        polls = 0;
    do begin
      rd(COMMIT_STATUS, word);
      polls++;
    end while (word[3] && polls < 2000);
    check(!word[3], "commit lead did not end");
  endtask

  // a commit and a step in each other's lead: the later request is refused
  task automatic test_commit_step();
    bit [63:0] expected;
    bit [63:0] offset;
    bit [31:0] word;
    bit [3:0]  epoch;
    int        earlier_commits;
    int        earlier_steps;
    int        polls;
    wr(IRQ_STATUS, 32'h3FFF);
    wait_commit_lead();
    offset = 64'd5000;
    wr(STEP_OFFSET_LO, offset[31:0]);
    wr(STEP_OFFSET_HI, offset[63:32]);
    model_write(STEP_OFFSET_LO, offset[31:0], 4'hF);
    model_write(STEP_OFFSET_HI, offset[63:32], 4'hF);

    // a step request inside a commit's lead never reaches the time unit
    earlier_commits = commit_pulses;
    commit(32'h1, expected);
    check(commit_pulses == earlier_commits + 1, "commit with no step pending was not sent");
    rd(COMMIT_STATUS, word);
    check(word[3] && !word[1], $sformatf("commit status %h in the lead", word));
    earlier_steps = step_requests;
    wr(STEP_CTRL, 1);
    repeat (4) @(posedge clk_core);
    check(step_requests == earlier_steps, "a step requested in a commit's lead reached the time unit");
    rd(STEP_STATUS, word);
    check(word[8] && !word[0], $sformatf("step status %h after a step in a commit's lead", word));
    rd(IRQ_STATUS, word);
    check(word[8], $sformatf("interrupt status %h after a step in a commit's lead", word));
    wr(IRQ_STATUS, 32'h3FFF);

    // the lead holds until the schedule time reaches the commit time, and clears right after
    while (sched_now + 64'd7 * 40 < expected) @(posedge clk_core);
    polls = 0;
    do begin
      rd(COMMIT_STATUS, word);
      check(word[3] == lead_expected(), $sformatf("lead bit %0d with the schedule time %0d against %0d",
                                                  word[3], sched_hist[ar_cycle + 1], expected));
      polls++;
    end while (word[3] && polls < 200);
    check(!word[3], "commit lead did not end at the commit time");

    // after the lead a step is taken, and a commit while it is pending is refused
    earlier_steps = step_requests;
    epoch = sched_epoch;
    wr(STEP_CTRL, 1);
    repeat (3) @(posedge clk_core);
    check(step_requests == earlier_steps + 1, "a step after the commit lead was not sent");
    rd(STEP_STATUS, word);
    check(word[0] && !word[8], $sformatf("step status %h after a step past the lead", word));
    earlier_commits = commit_pulses;
    commit(32'h2, expected);
    check(commit_pulses == earlier_commits, "a commit while a step was pending was sent");
    rd(COMMIT_STATUS, word);
    check(word[1] && !word[3], $sformatf("commit status %h after a commit while a step was pending", word));
    rd(IRQ_STATUS, word);
    check(word[5], $sformatf("interrupt status %h after a commit while a step was pending", word));

    // the step applies unchanged, and a commit after it is taken
    while (step_pending) @(posedge clk_core);
    repeat (3) @(posedge clk_core);
    check(sched_epoch == 4'(epoch + 1), "the step did not apply");
    check(step_offsets[$] == offset, "the step offset changed");
    earlier_commits = commit_pulses;
    commit(32'h2, expected);
    check(commit_pulses == earlier_commits + 1, "a commit after the step was not sent");
    rd(COMMIT_STATUS, word);
    check(!word[1] && word[3], $sformatf("commit status %h after the step", word));
    wait_engines();
    wait_commit_lead();
    wr(IRQ_STATUS, 32'h3FFF);
  endtask

  // a commit and a time set in each other's lead: the later request is refused
  task automatic test_commit_set();
    bit [63:0] expected;
    bit [31:0] word;
    int        earlier_commits;
    int        earlier_sets;
    wr(IRQ_STATUS, 32'h3FFF);
    wait_commit_lead();

    // a set in a commit's lead never reaches the time unit and is flagged
    earlier_commits = commit_pulses;
    commit(32'h1, expected);
    check(commit_pulses == earlier_commits + 1, "commit with no set in progress was not sent");
    earlier_sets = set_pulses;
    wr(TIME_CTRL, 1);
    repeat (4) @(posedge clk_core);
    check(set_pulses == earlier_sets, "a time set in a commit's lead reached the time unit");
    rd(STEP_STATUS, word);
    check(word[9], $sformatf("step status %h after a time set in a commit's lead", word));
    rd(COMMIT_STATUS, word);
    check(word[3] && !word[1], $sformatf("commit status %h after a time set in its lead", word));
    wait_engines();
    wait_commit_lead();

    // after the lead a set is taken and clears the flag
    wr(TIME_CTRL, 1);
    repeat (2) @(posedge clk_core);
    check(set_pulses == earlier_sets + 1, "a time set after the commit lead was not sent");
    rd(STEP_STATUS, word);
    check(!word[9], $sformatf("step status %h after a time set past the lead", word));

    // a commit in the set's lead is refused
    wr(IRQ_STATUS, 32'h3FFF);
    earlier_commits = commit_pulses;
    commit(32'h2, expected);
    check(commit_pulses == earlier_commits, "a commit in a time set's lead was sent");
    rd(COMMIT_STATUS, word);
    check(word[1] && !word[3], $sformatf("commit status %h after a commit in a set's lead", word));
    rd(IRQ_STATUS, word);
    check(word[5], $sformatf("interrupt status %h after a commit in a set's lead", word));

    // a commit written right after a set is refused
    while (time_set_busy) @(posedge clk_core);
    fork
      wr(TIME_CTRL, 1);
      begin
        @(posedge clk_core);
        while (!time_set_valid) @(posedge clk_core);
        wr(COMMIT_MASK, 32'h2);
        model_write(COMMIT_MASK, 32'h2, 4'hF);
      end
    join
    earlier_commits = commit_pulses;
    wr(COMMIT_CTRL, 1);
    repeat (4) @(posedge clk_core);
    check(commit_pulses == earlier_commits, "a commit just after a time set was sent");

    // once the set's lead has ended a commit is taken again
    while (time_set_busy) @(posedge clk_core);
    earlier_commits = commit_pulses;
    commit(32'h2, expected);
    check(commit_pulses == earlier_commits + 1, "a commit after the set's lead was not sent");
    rd(COMMIT_STATUS, word);
    check(!word[1] && word[3], $sformatf("commit status %h after the set's lead", word));
    wait_engines();
    wait_commit_lead();
    wr(IRQ_STATUS, 32'h3FFF);
  endtask

  // schedule time read while a step is pending, up to and past the step
  task automatic test_step_reads();
    bit [31:0] lo, hi;
    bit        answered;
    bit        found;
    int        reads;
    wr(STEP_OFFSET_LO, 32'd1000);
    wr(STEP_OFFSET_HI, 32'd0);
    model_write(STEP_OFFSET_LO, 32'd1000, 4'hF);
    model_write(STEP_OFFSET_HI, 32'd0, 4'hF);
    wr(STEP_CTRL, 1);
    while (!step_pending) @(posedge clk_core);
    reads = 0;
    while (step_pending || reads < 4) begin
      if (!step_pending) reads++;
      answered = 0;
      fork
        begin
          rd(SCHED_TIME_LO, lo);
          rd(SCHED_TIME_HI, hi);
          answered = 1;
        end
        repeat (200) @(posedge clk_core);
      join_any
      disable fork;
      check(answered, "a schedule time read got no response while a step was pending");
      if (!answered) break;
      found = 0;
      foreach (sched_hist[c]) if (sched_hist[c] == {hi, lo}) found = 1;
      check(found, $sformatf("schedule time %h never existed", {hi, lo}));
    end
    wr(IRQ_STATUS, 32'h180);
  endtask

  // steps, schedule time and replica lock
  task automatic test_step();
    bit [63:0] offset;
    bit [31:0] word, lo, hi;
    int        earlier;
    bit        found;
    bit [3:0]  epoch;
    wr(IRQ_STATUS, 32'h3FFF);
    wait_commit_lead();
    epoch  = sched_epoch;
    offset = {$urandom, $urandom};
    wr(STEP_OFFSET_LO, offset[31:0]);
    wr(STEP_OFFSET_HI, offset[63:32]);
    model_write(STEP_OFFSET_LO, offset[31:0], 4'hF);
    model_write(STEP_OFFSET_HI, offset[63:32], 4'hF);
    earlier = step_requests;
    wr(STEP_CTRL, 1);
    repeat (3) @(posedge clk_core);
    check(step_requests == earlier + 1 && step_offsets[$] == offset,
          $sformatf("%0d step requests, offset %h", step_requests - earlier, step_offsets[$]));
    rd(STEP_STATUS, word);
    check(word[0] && word[7:4] == epoch && !word[8], $sformatf("step status %h while pending", word));
    rd_expect(STEP_TIME_LO, step_at[31:0], "step time");
    rd_expect(STEP_TIME_HI, step_at[63:32], "step time");
    rd_expect(STEP_CTRL, 0, "step control reads zero");

    // a second request while pending is refused
    wr(STEP_CTRL, 1);
    repeat (4) @(posedge clk_core);
    rd(STEP_STATUS, word);
    check(word[8] && word[0], $sformatf("step status %h after a refused request", word));
    rd(IRQ_STATUS, word);
    check(word[8] && !word[7], $sformatf("interrupt status %h after a refused step", word));

    // applied: epoch moves, the step time stays readable
    while (step_pending) @(posedge clk_core);
    repeat (3) @(posedge clk_core);
    rd(STEP_STATUS, word);
    check(!word[0] && word[7:4] == 4'(epoch + 1), $sformatf("step status %h after the step", word));
    rd(IRQ_STATUS, word);
    check(word[7], "step applied not in the interrupt status");
    rd_expect(STEP_TIME_LO, step_at[31:0], "step time after the step");
    wr(STEP_CTRL, 1);
    repeat (4) @(posedge clk_core);
    rd(STEP_STATUS, word);
    check(!word[8], "refusal not cleared by a later request");
    while (step_pending) @(posedge clk_core);
    wr(IRQ_STATUS, 32'h180);

    // schedule time: the high word comes from the cycle of the low word
    repeat (10) begin
      // the low word is about to wrap, so a late copy of the high word would not match
      @(negedge clk_core);
      sched_now = {sched_now[63:32], 32'hFFFF_FFFF - 32'($urandom_range(0, 40))};
      rd(SCHED_TIME_LO, lo);
      rd(SCHED_TIME_HI, hi);
      found = 0;
      foreach (sched_hist[c]) if (sched_hist[c] == {hi, lo}) found = 1;
      check(found, $sformatf("schedule time %h never existed", {hi, lo}));
    end

    // replica lock: a falling lock sets its bit, the interrupt needs the enable
    rd_expect(REPLICA_LOCKED, (64'd1 << N) - 1, "all replicas locked");
    rd_expect(REPLICA_UNLOCK, 0, "no replica has left lock");
    wr(IRQ_ENABLE, 32'h200);
    model_write(IRQ_ENABLE, 32'h200, 4'hF);
    for (int p = 0; p < N; p++) begin
      @(negedge clk_core);
      replica_locked[p] = 1'b0;
      repeat (3) @(posedge clk_core);
      rd_expect(REPLICA_UNLOCK, 32'h1 << p, "unlock bit");
      rd_expect(REPLICA_LOCKED, ((64'd1 << N) - 1) & ~(64'd1 << p), "locked bits");
      check(!irq, "replica irq without its enable");
      wr(REPLICA_UNLOCK_EN, 32'h1 << p);
      model_write(REPLICA_UNLOCK_EN, 32'h1 << p, 4'hF);
      repeat (3) @(posedge clk_core);
      check(irq, "no irq for an enabled unlock");
      rd(IRQ_STATUS, word);
      check(word[9], "replica bit missing from the interrupt status");
      replica_locked[p] = 1'b1;
      wr(REPLICA_UNLOCK, 32'h1 << p);
      repeat (3) @(posedge clk_core);
      check(!irq, "irq after the unlock bit was cleared");
      rd_expect(REPLICA_UNLOCK, 0, "after the write of one");
    end
    wr(IRQ_ENABLE, 0);
    model_write(IRQ_ENABLE, 0, 4'hF);
  endtask

  // schedule blocks and transmission selection words
  task automatic test_sched_blocks();
    for (int b = 0; b < S; b++) begin
      sch_change_time[b*64+:64] = {$urandom, $urandom};
      sch_oper_base[b*64+:64]   = {$urandom, $urandom};
      sch_oper_cycle[b*32+:32]  = $urandom;
      sch_oper_ext[b*32+:32]    = $urandom;
      sch_oper_len[b*11+:11]    = $urandom;
    end
    sch_pending    = {S{1'b0}};
    sch_oper_valid = $urandom;
    for (int p = 0; p < N; p++) tsel_status[p*32+:32] = $urandom;
    for (int b = 0; b < S; b++) begin
      bit [31:0] status;
      status = {30'd0, sch_oper_valid[b] && b != 1, sch_pending[b]};
      if (b != 1) begin
        rd_expect(SCH_BASE + 64 * b + 16'h20, sch_oper_base[b*64+:32], "operational base");
        rd_expect(SCH_BASE + 64 * b + 16'h24, sch_oper_base[b*64+32+:32], "operational base");
        rd_expect(SCH_BASE + 64 * b + 16'h28, sch_oper_cycle[b*32+:32], "operational cycle");
        rd_expect(SCH_BASE + 64 * b + 16'h2C, sch_oper_ext[b*32+:32], "operational extension");
        rd_expect(SCH_BASE + 64 * b + 16'h30, sch_oper_len[b*11+:11], "operational length");
        rd_expect(SCH_BASE + 64 * b + 16'h34, sch_change_time[b*64+:32], "change time");
        rd_expect(SCH_BASE + 64 * b + 16'h38, sch_change_time[b*64+32+:32], "change time");
      end
      rd_expect(SCH_BASE + 64 * b + 16'h3C, status, $sformatf("status of block %0d", b));
      @(negedge clk_core);
      sch_pending[b] = 1'b1;
      rd_expect(SCH_BASE + 64 * b + 16'h3C, status | 1, $sformatf("pending status of block %0d", b));
      rd(COMMIT_STATUS, status);
      check(status[0], "commit status not pending with a pending schedule");
      sch_pending[b] = 1'b0;
    end
    for (int p = 0; p < N; p++) begin
      rd_expect(TSEL_BASE + 64 * p + 16'h30, tsel_status[p*32+:32], "transmission selection status");
    end
    test_random_rw(300);
  endtask

  // every write-one-to-clear interrupt source: set, enable, clear
  task automatic trigger_irq(input int bit_index);
    bit [31:0] status;
    bit [63:0] expected;
    case (bit_index)
      2: table_command(0, `ALK_TBL_OP_WRITE, 1, 0, status);
      3: begin
        answer_delay_max = 300;
        wr(TBL_CMD, {25'd0, 3'(`ALK_TBL_OP_WRITE), 4'd1});
        wr(TBL_CMD, {25'd0, 3'(`ALK_TBL_OP_WRITE), 4'd1});
        do rd(TBL_STATUS, status); while (status[0]);
        answer_delay_max = 20;
        wr(IRQ_STATUS, 32'h4);
      end
      4: begin
        commit(32'h1, expected);
        wait_engines();
      end
      5: begin
        commit(32'h1, expected);
        commit(32'h1, expected);
        wait_engines();
        wr(IRQ_STATUS, 32'h10);
      end
      6: begin
        @(negedge clk_core);
        evt_change_error[0] = 1'b1;
        @(negedge clk_core);
        evt_change_error = '0;
      end
      7: begin
        // a step is refused in the lead of the commits above
        wait_commit_lead();
        wr(STEP_CTRL, 1);
        repeat (4) @(posedge clk_core);
        while (step_pending) @(posedge clk_core);
      end
      8: begin
        wait_commit_lead();
        wr(STEP_CTRL, 1);
        wr(STEP_CTRL, 1);
        while (step_pending) @(posedge clk_core);
        wr(IRQ_STATUS, 32'h80);
      end
      10: begin
        @(negedge clk_core);
        psfp_evt_blocked = 1'b1;
        @(negedge clk_core);
        psfp_evt_blocked = 1'b0;
      end
      11: begin
        @(negedge clk_core);
        force_learn_drop = 1'b1;
        @(negedge clk_core);
        force_learn_drop = 1'b0;
      end
      13: begin
        @(negedge clk_core);
        force_forced = 1'b1;
        @(negedge clk_core);
        force_forced = 1'b0;
      end
      default: begin
        @(negedge clk_core);
        pps = 1'b1;
        repeat (5) @(negedge clk_core);
        pps = 1'b0;
      end
    endcase
    repeat (3) @(posedge clk_core);
  endtask

  task automatic test_irq();
    bit [31:0] word;
    int        sources[$] = '{2, 3, 4, 5, 6, 7, 8, 10, 11, 12, 13};
    wr(IRQ_STATUS, 32'h3FFF);
    wr(IRQ_ENABLE, 0);
    rd_expect(IRQ_STATUS, 0, "before the sources");
    foreach (sources[k]) begin
      int b = sources[k];
      trigger_irq(b);
      rd(IRQ_STATUS, word);
      check(word == (32'h1 << b), $sformatf("interrupt status %h after source %0d", word, b));
      check(!irq, $sformatf("irq for source %0d without its enable", b));
      wr(IRQ_ENABLE, 32'h3FFF & ~(32'h1 << b));
      repeat (3) @(posedge clk_core);
      check(!irq, $sformatf("irq for source %0d with the other enables", b));
      wr(IRQ_ENABLE, 32'h1 << b);
      repeat (3) @(posedge clk_core);
      check(irq, $sformatf("no irq for source %0d", b));
      wr(IRQ_STATUS, ~(32'h1 << b));
      rd(IRQ_STATUS, word);
      check(word[b], $sformatf("source %0d cleared by a write to the other bits", b));
      wr(IRQ_STATUS, 32'h1 << b);
      repeat (3) @(posedge clk_core);
      rd_expect(IRQ_STATUS, 0, $sformatf("after clearing source %0d", b));
      check(!irq, $sformatf("irq after clearing source %0d", b));
      wr(IRQ_ENABLE, 0);
    end
    model_write(IRQ_ENABLE, 0, 4'hF);

    // pps counts its rising edge only, so a cleared bit stays clear while pps is high
    @(negedge clk_core);
    pps = 1'b1;
    repeat (3) @(posedge clk_core);
    wr(IRQ_STATUS, 32'h1000);
    repeat (3) @(posedge clk_core);
    rd_expect(IRQ_STATUS, 0, "cleared while pps stays high");
    @(negedge clk_core);
    pps = 1'b0;
  endtask

  // counter read latency: cycles from the edge of the address handshake to the first edge at which
  // rvalid is high, with rready held high; a read that outlasts the time-out stops the events so it ends
  localparam int WalkedReadBound = 11;
  localparam int PolicedReadBound = 10;
  localparam int RegisterReadCycles = 3;
  localparam int ReadTimeout = 400;

  task automatic timed_read(input bit [15:0] addr, output bit [31:0] data, output int latency);
    longint handshake;
    repeat (stall() + 1) @(negedge clk_core);
    araddr  = addr;
    arvalid = 1'b1;
    rready  = 1'b1;
    while (!arready) @(negedge clk_core);
    @(posedge clk_core);
    handshake = cycle;
    @(negedge clk_core);
    arvalid = 1'b0;
    araddr  = 16'hxxxx;
    while (!rvalid && cycle - handshake < ReadTimeout) @(negedge clk_core);
    if (!rvalid) begin
      latency = ReadTimeout;
      event_mode = 0;
      while (!rvalid) @(negedge clk_core);
    end else begin
      latency = int'(cycle - handshake);
    end
    data = rdata;
    check(rresp == 2'b00, $sformatf("read %h: rresp %0d", addr, rresp));
    @(posedge clk_core);
    @(negedge clk_core);
    rready = 1'b0;
  endtask

  task automatic test_counter_latency();
    bit [31:0] word;
    int        latency;
    int        worst[4];
    int        reads[4];
    string     names[4] = '{"port", "class", "stream", "meter"};
    event_mode = 0;
    wr(COUNTER_CTRL, 1);
    wait_clear_done();
    wait_drain();
    clear_counts();

    // the register path itself, as a reference for the counting
    timed_read(IRQ_ENABLE, word, latency);
    check(latency == RegisterReadCycles, $sformatf("register read took %0d cycles, expected %0d", latency,
                                                   RegisterReadCycles));

    // every group updated in every cycle, the policer's records spread over filters and meters
    // and then all on one filter and meter
    hot_filter = 300;
    hot_meter  = 77;
    foreach (worst[g]) begin
      worst[g] = 0;
      reads[g] = 0;
    end
    for (int phase = 0; phase < 2; phase++) begin
      @(negedge clk_core);
      event_mode = phase == 0 ? 4 : 2;
      repeat (50) @(posedge clk_core);
      for (int i = 0; i < 60 && event_mode != 0; i++) begin
        int g = i % 4;
        int index;
        int counter;
        case (g)
          0: begin
            index = $urandom_range(0, N - 1);
            counter = $urandom_range(0, 9);
          end
          1: begin
            index = $urandom_range(0, N * 8 - 1);
            counter = $urandom_range(0, 3);
          end
          2: begin
            index = $urandom_range(0, 1023);
            counter = $urandom_range(0, 5);
          end
          default: begin
            index = $urandom_range(0, 255);
            counter = $urandom_range(0, 2);
          end
        endcase
        if (phase == 1 && g == 2) index = hot_filter;
        if (phase == 1 && g == 3) index = hot_meter;
        wr(CNT_SEL, {5'd0, 3'(g), 3'd0, 5'(counter), 6'd0, 10'(index)});
        model_write(CNT_SEL, {5'd0, 3'(g), 3'd0, 5'(counter), 6'd0, 10'(index)}, 4'hF);
        timed_read(CNT_LO, word, latency);
        if (latency > worst[g]) worst[g] = latency;
        reads[g]++;
        check(latency <= (g < 2 ? WalkedReadBound : PolicedReadBound),
              $sformatf("%s counter read took %0d cycles under updates in every cycle", names[g], latency));
        if (g == 0) begin
          timed_read(CNT_BASE + 128 * index + 4 * counter, word, latency);
          if (latency > worst[0]) worst[0] = latency;
          check(latency <= WalkedReadBound, $sformatf("port counter window read took %0d cycles", latency));
        end
      end
      timed_read(CNT_GLOBAL + 4 * (phase + 1), word, latency);
      check(latency == 6, $sformatf("fdb counter read took %0d cycles", latency));
      check(event_mode != 0, "a counter read timed out, so the events were stopped");
    end
    @(negedge clk_core);
    event_mode = 0;
    foreach (worst[g]) begin
      $display("counter read latency, %s: worst %0d cycles over %0d reads", names[g], worst[g], reads[g]);
    end

    // nothing was lost to the reads
    wait_drain();
    check_all_counters("after reads under updates in every cycle");
  endtask

  // byte strobes
  // The writable bits of each lane take a nonzero value picked by the register's place in rw_addrs.
  // A fully writable lane differs between any two registers fewer than 255 places apart, and lanes 1 to 3
  // also between registers exactly 255 places apart. The other bits take noise.
  function automatic bit [31:0] strobe_fill(input int place, input bit [31:0] mask);
    bit [31:0] fill;
    fill = $urandom;
    for (int b = 0; b < 4; b++) begin
      bit [7:0] lane_mask;
      int       values;
      int       pick;
      int       used;
      lane_mask = mask[8*b+:8];
      values    = (1 << $countones(lane_mask)) - 1;
      if (values == 0) continue;
      pick = (place + b * (85 + place / 255)) % values + 1;
      used = 0;
      for (int k = 0; k < 8; k++) begin
        if (lane_mask[k]) begin
          fill[8*b+k] = pick[used];
          used++;
        end
      end
    end
    return fill;
  endfunction

  task automatic test_strobes();
    bit [3:0] order[16];
    int       writes;
    int       reads;
    int       commands_before;
    int       commits_before;
    int       steps_before;
    int       sets_before;
    longint   start_cycle;
    bit       fills_taken[bit [31:0]];

    // all four strobes come second, so every lane is kept at least once holding its fill and once holding
    // its complement
    order[0] = 4'h0;
    order[1] = 4'hF;
    for (int k = 2; k < 16; k++) order[k] = 4'(k - 1);
    commands_before = seen_cmds.size();
    commits_before  = commit_pulses;
    steps_before    = step_requests;
    sets_before     = set_pulses;
    start_cycle     = cycle;

    // fills, no two alike
    foreach (rw_addrs[i]) begin
      bit [15:0] addr;
      bit [31:0] fill;
      int        place;
      addr  = rw_addrs[i];
      place = i;
      fill  = strobe_fill(place, model_mask[addr]);
      while (fills_taken.exists(fill & model_mask[addr]) && place < i + 255) begin
        place++;
        fill = strobe_fill(place, model_mask[addr]);
      end
      check(!fills_taken.exists(fill & model_mask[addr]), $sformatf("no fill of its own for %h", addr));
      fills_taken[fill & model_mask[addr]] = 1'b1;
      wr(addr, fill);
      model_write(addr, fill, 4'hF);
      writes++;
    end
    foreach (rw_addrs[i]) begin
      rd_expect(rw_addrs[i], model_value[rw_addrs[i]], "fill");
      reads++;
    end
    repeat (3) @(posedge clk_core);
    check_outputs("after the fills");

    foreach (rw_addrs[i]) begin
      bit [15:0] addr;
      string     when;
      addr = rw_addrs[i];
      when = $sformatf("after the strobe sweep of %h", addr);
      rd_expect(addr, model_value[addr], "before its strobe sweep");
      reads++;

      // each write flips the writable bits and puts noise in the others
      foreach (order[k]) begin
        bit [31:0] data;
        data = (~model_value[addr] & model_mask[addr]) | ($urandom & ~model_mask[addr]);
        wr(addr, data, order[k]);
        model_write(addr, data, order[k]);
        writes++;
        rd_expect(addr, model_value[addr], $sformatf("strobes %b", order[k]));
        reads++;
      end

      // the outputs and the mac side of a port
      repeat (3) @(posedge clk_core);
      check_outputs(when);
      check(!irq, {when, ": irq with no event raised"});
      if (addr >= PORT_BASE && addr < PORT_BASE + 32 * N && addr[4:0] == 5'd12) begin
        wait_mac_cfg((addr - PORT_BASE) / 32, model_value[addr], when);
      end
    end

    // A write that lands in another register shows when that register is read before its own sweep, or
    // here for one swept earlier, at far fewer reads than reading every register after each sweep.
    foreach (rw_addrs[i]) begin
      rd_expect(rw_addrs[i], model_value[rw_addrs[i]], "after every strobe sweep");
      reads++;
    end

    // no write started a command of its own
    check(seen_cmds.size() == commands_before, "a register write sent a table command");
    check(commit_pulses == commits_before, "a register write sent a commit");
    check(step_requests == steps_before, "a register write requested a step");
    check(set_pulses == sets_before, "a register write set the time");
    rd_expect(IRQ_STATUS, 0, "with no event raised");
    $display("strobe sweep: %0d registers, %0d writes, %0d reads in %0d cycles", rw_addrs.size(), writes,
             reads, cycle - start_cycle);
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
    ts_overflow  = '0;
    owners_silent = 1'b0;
    stray_done   = 1'b0;
    verdict_valid = '0;
    rx_runt      = '0;
    rx_runt_error = '0;
    event_mode   = 0;
    mute_engines = '0;
    force_learn_drop = 1'b0;
    pps          = 1'b0;
    psfp_evt_blocked = 1'b0;
    replica_locked = '1;
    sched_now    = 64'h0000_0001_0000_0000;
    sch_oper_valid = '0;
    sch_change_time = '0;
    sch_oper_base = '0;
    sch_oper_cycle = '0;
    sch_oper_ext = '0;
    sch_oper_len = '0;
    tsel_status  = '0;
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
    if (test == "all" || test == "counter_latency") test_counter_latency();
    if (test == "all" || test == "runt") test_runts();
    if (test == "all" || test == "long") test_long_lengths();
    if (test == "all" || test == "mac") test_mac();
    if (test == "all" || test == "commit") test_commit();
    if (test == "all" || test == "step") test_step();
    if (test == "all" || test == "commit_step") test_commit_step();
    if (test == "all" || test == "commit_set") test_commit_set();
    if (test == "all" || test == "step_reads") test_step_reads();
    if (test == "all" || test == "sched") test_sched_blocks();
    if (test == "all" || test == "irq") test_irq();
    if (test == "all" || test == "time") test_time();
    if (test == "status") test_status_reset();
    if (test == "strobes") test_strobes();
    if (test == "all" || test == "reset") begin
      test_random_rw(100);
      core_reset_with_early_access();
      test_defaults();
      init_delay = 20;
      core_reset_with_early_access();
      init_delay = 1200;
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
    #20000000;
    $fatal(1, "watchdog: %0d checks, %0d errors", checks, errors);
  end
