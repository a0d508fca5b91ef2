  // time base stand-in
  // ns wraps quickly so that seconds change often; frac counts cycles, so every sample is unique
  logic [47:0] now_sec;
  logic [31:0] now_ns;
  logic [31:0] now_frac;
  logic [111:0] history[longint];

  assign time_now = {now_sec, now_ns, now_frac};

  always @(posedge clk_core) begin
    if (now_ns == 32'd6) begin
      now_ns  <= 32'd0;
      now_sec <= now_sec + 48'h0001_0000_0001;
    end else begin
      now_ns <= now_ns + 32'd1;
    end
    now_frac <= now_frac + 32'd1;
    history[now_frac] = time_now;
  end

  // time stamp fifo stand-in
  logic [99:0] ts_queue[2*N][$];
  int          ts_requests;

  always_comb begin
    for (int s = 0; s < 2 * N; s++) ts_pending[s] = (ts_queue[s].size() != 0);
  end

  always @(posedge clk_core) begin
    int slot;
    ts_rd_valid <= 1'b0;
    if (ts_rd_req) begin
      slot = 2 * ts_rd_port + ts_rd_dir;
      ts_requests++;
      ts_rd_valid <= 1'b1;
      if (slot < 2 * N && ts_queue[slot].size() != 0) begin
        ts_rd_data <= {1'b1, 27'd0, ts_queue[slot].pop_front()};
      end else begin
        ts_rd_data <= 128'd0;
      end
    end
  end

  // table owners: 0 fdb, 1 psfp, 2 sched, 3 tsel
  typedef struct {
    bit [3:0]   table_id;
    bit [2:0]   op;
    bit [15:0]  index;
    bit [127:0] data;
  } tbl_cmd_t;

  bit [127:0] table_mem[16][int];
  tbl_cmd_t   seen_cmds[$];
  int         answer_delay_max = 20;
  bit         owners_silent;
  bit         stray_done;
  logic       owner_done[4];
  logic [1:0] owner_status[4];
  logic [15:0] owner_index[4];
  logic [127:0] owner_rdata[4];

  // tables 0 and 1 to fdb, 2 to 5 and 8 to psfp, 6 to sched, 7 to tsel, the rest to nobody
  function automatic int owner_of(input bit [3:0] table_id);
    case (table_id)
      0, 1: return 0;
      2, 3, 4, 5, 8: return 1;
      6: return 2;
      7: return 3;
      default: return -1;
    endcase
  endfunction

  always_comb begin
    fdb_tbl_done     = owner_done[0];
    fdb_tbl_status   = owner_status[0];
    fdb_tbl_index    = owner_index[0];
    fdb_tbl_rdata    = owner_rdata[0];
    psfp_tbl_done    = owner_done[1];
    psfp_tbl_status  = owner_status[1];
    psfp_tbl_index   = owner_index[1];
    psfp_tbl_rdata   = owner_rdata[1];
    sched_tbl_done   = owner_done[2];
    sched_tbl_status = owner_status[2];
    sched_tbl_index  = owner_index[2];
    sched_tbl_rdata  = owner_rdata[2];
    tsel_tbl_done    = owner_done[3];
    tsel_tbl_status  = owner_status[3];
    tsel_tbl_index   = owner_index[3];
    tsel_tbl_rdata   = owner_rdata[3];
  end

  function automatic void table_answer(input tbl_cmd_t cmd, output bit [1:0] status,
                                       output bit [15:0] index, output bit [127:0] rdata);
    int k;
    int free;
    status = `ALK_TBL_ST_OK;
    index  = cmd.index;
    rdata  = '0;
    case (cmd.op)
      `ALK_TBL_OP_READ: begin
        if (table_mem[cmd.table_id].exists(cmd.index)) rdata = table_mem[cmd.table_id][cmd.index];
        else status = `ALK_TBL_ST_NOTFOUND;
      end
      `ALK_TBL_OP_WRITE: table_mem[cmd.table_id][cmd.index] = cmd.data;
      `ALK_TBL_OP_LOOKUP, `ALK_TBL_OP_DELETE: begin
        status = `ALK_TBL_ST_NOTFOUND;
        if (table_mem[cmd.table_id].first(k)) begin
          do begin
            if (table_mem[cmd.table_id][k][59:0] == cmd.data[59:0]) begin
              status = `ALK_TBL_ST_OK;
              index  = k;
              rdata  = table_mem[cmd.table_id][k];
            end
          end while (table_mem[cmd.table_id].next(k));
        end
        if (cmd.op == `ALK_TBL_OP_DELETE && status == `ALK_TBL_ST_OK) begin
          table_mem[cmd.table_id].delete(index);
          rdata = '0;
        end
      end
      `ALK_TBL_OP_INSERT: begin
        free   = -1;
        status = `ALK_TBL_ST_FULL;
        if (table_mem[cmd.table_id].first(k)) begin
          do begin
            if (table_mem[cmd.table_id][k][59:0] == cmd.data[59:0]) free = k;
          end while (table_mem[cmd.table_id].next(k));
        end
        if (free < 0) begin
          for (int slot = 7; slot >= 0; slot--) if (!table_mem[cmd.table_id].exists(slot)) free = slot;
        end
        if (free >= 0) begin
          table_mem[cmd.table_id][free] = cmd.data;
          status = `ALK_TBL_ST_OK;
          index  = free;
        end
      end
      default: status = `ALK_TBL_ST_REFUSED;
    endcase
  endfunction

  // each owner answers its own tables after a random delay; the others may pulse done at random,
  // which the engine must ignore
  initial begin
    foreach (owner_done[o]) owner_done[o] = 1'b0;
    forever begin
      @(posedge clk_core);
      if (tbl_cmd_valid && !rst_core) begin
        tbl_cmd_t   cmd;
        bit [1:0]   status;
        bit [15:0]  index;
        bit [127:0] data;
        int         owner;
        cmd.table_id = tbl_cmd_table;
        cmd.op       = tbl_cmd_op;
        cmd.index    = tbl_cmd_index;
        cmd.data     = tbl_cmd_data;
        seen_cmds.push_back(cmd);
        owner = owner_of(cmd.table_id);
        if (owner < 0) begin
          errors++;
          $error("table command for table %0d, which no unit owns", cmd.table_id);
        end else if (!owners_silent) begin
          table_answer(cmd, status, index, data);
          repeat ($urandom_range(0, answer_delay_max)) begin
            @(negedge clk_core);
            if (stray_done && $urandom_range(0, 3) == 0) begin
              automatic int other = (owner + $urandom_range(1, 3)) % 4;
              owner_done[other]   = 1'b1;
              owner_status[other] = 2'd3;
              owner_index[other]  = $urandom;
              owner_rdata[other]  = {4{$urandom}};
            end
            @(posedge clk_core);
            @(negedge clk_core);
            foreach (owner_done[o]) owner_done[o] = 1'b0;
          end
          @(negedge clk_core);
          owner_done[owner]   = 1'b1;
          owner_status[owner] = status;
          owner_index[owner]  = index;
          owner_rdata[owner]  = data;
          @(negedge clk_core);
          foreach (owner_done[o]) owner_done[o] = 1'b0;
        end
      end
    end
  end

  // counted events; a mode of 2 raises every event in every cycle, a mode of 3 leaves the event
  // inputs to a directed test, and a mode of 4 raises every event in every cycle on spread counters
  int          event_mode;
  bit          force_learn_drop;
  bit          force_forced;
  int          hot_filter;
  int          hot_meter;
  longint unsigned count_port[N][32];
  longint unsigned count_class[N][8][4];
  longint unsigned count_stream[1024][6];
  longint unsigned count_meter[256][3];
  longint unsigned count_global[3];
  bit          stream_used[int];
  bit          meter_used[int];

  task automatic clear_counts();
    foreach (count_port[p, k]) count_port[p][k] = 0;
    foreach (count_class[p, c, k]) count_class[p][c][k] = 0;
    foreach (count_stream[f, k]) count_stream[f][k] = 0;
    foreach (count_meter[m, k]) count_meter[m][k] = 0;
    foreach (count_global[k]) count_global[k] = 0;
    stream_used.delete();
    meter_used.delete();
  endtask

  function automatic bit chance(input int one_in);
    if (event_mode == 2 || event_mode == 4) return 1'b1;
    return event_mode == 1 && $urandom_range(0, one_in - 1) == 0;
  endfunction

  always @(negedge clk_core) begin
    if (event_mode != 3) drive_events();
  end

  function automatic void drive_events();
    for (int p = 0; p < N; p++) begin
      bit [`ALK_VER_W-1:0] verdict;
      verdict = {$urandom, $urandom};
      if (event_mode == 2) begin
        verdict[`ALK_VER_DROP] = 1'b1;
        verdict[`ALK_VER_REASON] = 4'd3;
        verdict[`ALK_VER_LEN] = RX_LEN_MAX;
      end
      verdict_valid[p]    = chance(3);
      verdict_data[p*`ALK_VER_W+:`ALK_VER_W] = verdict;
      // the error flag of a runt is held between runts, so it is random in the other cycles
      rx_runt[p]          = chance(4);
      rx_runt_error[p]    = $urandom_range(0, 1);
      ibuf_evt_drop[p]    = chance(5);
      ibuf_evt_class[p*3+:3] = event_mode == 2 ? 3'd7 : 3'($urandom);
      ibuf_evt_pfc[p]     = chance(9);
      ibuf_evt_pause[p]   = chance(11);
      obuf_evt_discard[p] = chance(7);
      obuf_evt_class[p*3+:3] = event_mode == 2 ? 3'd7 : 3'($urandom);
      commit_valid[p]     = chance(2);
      commit_class[p*3+:3] = event_mode == 2 ? 3'd7 : 3'($urandom);
      commit_len[p*11+:11] = event_mode == 2 ? 11'd2047 : 11'($urandom_range(64, 2000));
      tsel_evt_hold[p]    = chance(6);
      tsel_evt_forced[p]  = chance(13) || (p == 0 && force_forced);
      tsel_evt_hold_class[p*3+:3] = event_mode == 2 ? 3'd7 : 3'($urandom);
    end
    fdb_evt_learn      = chance(4);
    fdb_evt_learn_drop = chance(10) || force_learn_drop;
    fdb_evt_age        = chance(6);
    pst_valid          = chance(2);
    pst_data           = $urandom;
    pst_data[`ALK_PST_FILTER] = event_mode == 2 ? 10'(hot_filter) : 10'($urandom_range(0, 15) * 61);
    pst_data[`ALK_PST_METER] = event_mode == 2 ? 8'(hot_meter) : 8'($urandom_range(0, 7) * 31);
    if (event_mode == 2) begin
      pst_data[`ALK_PST_METER_EN] = 1'b1;
      pst_data[`ALK_PST_COLOR] = 2'd2;
    end
    if (event_mode == 4) begin
      pst_data[`ALK_PST_FILTER] = 10'($urandom_range(0, 1023));
      pst_data[`ALK_PST_METER] = 8'($urandom_range(0, 255));
      pst_data[`ALK_PST_METER_EN] = 1'b1;
    end
  endfunction

  always @(posedge clk_core) begin
    if (!rst_core) begin
      for (int p = 0; p < N; p++) begin
        bit [`ALK_VER_W-1:0] verdict;
        verdict = verdict_data[p*`ALK_VER_W+:`ALK_VER_W];
        if (verdict_valid[p]) begin
          count_port[p][0] += 1;
          count_port[p][4] += verdict[`ALK_VER_LEN];
          if (verdict[`ALK_VER_DROP]) begin
            count_port[p][6] += 1;
            count_port[p][7] += verdict[`ALK_VER_LEN];
            count_port[p][16+verdict[`ALK_VER_REASON]] += 1;
          end
        end
        // a runt is a received frame dropped for a receive error or as a runt, with no octets
        if (rx_runt[p]) begin
          count_port[p][0] += 1;
          count_port[p][6] += 1;
          count_port[p][16+(rx_runt_error[p] ? 1 : 2)] += 1;
        end
        if (commit_valid[p]) begin
          count_port[p][1] += 1;
          count_port[p][5] += commit_len[p*11+:11];
          count_class[p][commit_class[p*3+:3]][0] += 1;
        end
        if (ibuf_evt_drop[p]) begin
          count_port[p][2] += 1;
          count_class[p][ibuf_evt_class[p*3+:3]][1] += 1;
        end
        if (obuf_evt_discard[p]) begin
          count_port[p][3] += 1;
          count_class[p][obuf_evt_class[p*3+:3]][2] += 1;
        end
        if (ibuf_evt_pfc[p]) count_port[p][8] += 1;
        if (ibuf_evt_pause[p]) count_port[p][9] += 1;
        if (tsel_evt_hold[p]) count_class[p][tsel_evt_hold_class[p*3+:3]][3] += 1;
        if (tsel_evt_forced[p]) count_port[p][10] += 1;
      end
      if (fdb_evt_learn) count_global[0] += 1;
      if (fdb_evt_learn_drop) count_global[1] += 1;
      if (fdb_evt_age) count_global[2] += 1;
      if (pst_valid) begin
        int f;
        f = pst_data[`ALK_PST_FILTER];
        stream_used[f] = 1;
        count_stream[f][0] += 1;
        if (pst_data[`ALK_PST_PASS]) count_stream[f][1] += 1;
        else count_stream[f][2] += 1;
        if (pst_data[`ALK_PST_SDU_PASS]) count_stream[f][3] += 1;
        else count_stream[f][4] += 1;
        if (pst_data[`ALK_PST_RED]) count_stream[f][5] += 1;
        if (pst_data[`ALK_PST_METER_EN]) begin
          int m;
          m = pst_data[`ALK_PST_METER];
          meter_used[m] = 1;
          if (pst_data[`ALK_PST_COLOR] < 3) count_meter[m][pst_data[`ALK_PST_COLOR]] += 1;
        end
      end
    end
  end

  // schedule engines: each committed schedule raises pending after a few cycles and drops it later;
  // a schedule listed in mute_engines never raises it
  int        pending_hold_min = 40;
  int        pending_hold_max = 200;
  bit [S-1:0] mute_engines;
  bit [S-1:0] busy_engines;
  int        commit_pulses;
  bit [S-1:0] last_commit_mask;
  bit [63:0] last_commit_time;

  initial begin
    sch_pending      = '0;
    evt_change_error = '0;
    busy_engines     = '0;
    forever begin
      @(posedge clk_core);
      if (sch_commit_valid && !rst_core) begin
        commit_pulses++;
        last_commit_mask = sch_commit_mask;
        last_commit_time = sch_commit_time;
        for (int k = 0; k < S; k++) begin
          if (sch_commit_mask[k] && !mute_engines[k]) begin
            fork
              automatic int s = k;
              begin
                busy_engines[s] = 1'b1;
                repeat ($urandom_range(1, 6)) @(negedge clk_core);
                sch_pending[s] = 1'b1;
                repeat ($urandom_range(pending_hold_min, pending_hold_max)) @(negedge clk_core);
                sch_pending[s] = 1'b0;
                busy_engines[s] = 1'b0;
              end
            join_none
          end
        end
      end
    end
  end

  // schedule time and the step unit
  longint unsigned sched_hist[longint];
  int        step_delay = 300;
  int        step_requests;
  bit [63:0] step_offsets[$];

  always @(posedge clk_core) begin
    sched_hist[cycle] = sched_now;
    sched_now <= sched_now + 64'd7;
  end

  initial begin
    step_pending     = 1'b0;
    step_at          = '0;
    sched_epoch      = '0;
    evt_step_applied = 1'b0;
    evt_step_refused = 1'b0;
    forever begin
      @(posedge clk_core);
      if (step_req && !rst_core) begin
        step_requests++;
        step_offsets.push_back(step_req_offset);
        if (step_pending) begin
          @(negedge clk_core);
          evt_step_refused = 1'b1;
          @(negedge clk_core);
          evt_step_refused = 1'b0;
        end else begin
          @(negedge clk_core);
          step_pending = 1'b1;
          step_at      = sched_now + 64'd32768;
          fork
            begin
              repeat (step_delay) @(negedge clk_core);
              step_pending     = 1'b0;
              sched_epoch      = sched_epoch + 1;
              evt_step_applied = 1'b1;
              @(negedge clk_core);
              evt_step_applied = 1'b0;
            end
          join_none
        end
      end
    end
  end

  // time set stand-in: busy from the cycle after the set pulse, through the conversion and the lead
  int set_busy_cycles = 400;
  int set_pulses;
  int set_busy_left;

  always @(posedge clk_core) begin
    if (rst_core) begin
      set_busy_left <= 0;
      time_set_busy <= 1'b0;
    end else begin
      if (time_set_valid) begin
        set_pulses++;
        if (set_busy_left == 0) set_busy_left <= set_busy_cycles;
      end else if (set_busy_left != 0) begin
        set_busy_left <= set_busy_left - 1;
      end
      time_set_busy <= time_set_valid || set_busy_left > 1;
    end
  end

  // register model
  typedef enum {
    K_RW,
    K_RO
  } kind_t;

  bit [31:0] model_value[bit [15:0]];
  bit [31:0] model_mask[bit [15:0]];
  kind_t     model_kind[bit [15:0]];
  bit [15:0] rw_addrs[$];

  function automatic void add(input bit [15:0] addr, input kind_t kind, input bit [31:0] value,
                              input bit [31:0] mask);
    model_kind[addr]  = kind;
    model_value[addr] = value;
    model_mask[addr]  = mask;
    if (kind == K_RW) rw_addrs.push_back(addr);
  endfunction

  // reset values and writable bits of every plain register
  function automatic void model_reset();
    bit [31:0] pair_mask;
    model_value.delete();
    model_mask.delete();
    model_kind.delete();
    rw_addrs.delete();
    add(ID, K_RO, 32'h414C_4B54, 0);
    add(VERSION, K_RO, {16'h0001, 8'd8, 8'(N)}, 0);
    add(CTRL, K_RW, 32'h1, 32'h3);
    add(SCRATCH, K_RW, 0, '1);
    add(AGE_PERIOD, K_RW, 32'h04A8_1800, '1);
    add(MGMT_MASK, K_RW, 0, 32'hFFFF);
    add(LOSSLESS_MASK, K_RW, 0, 32'hFF);
    add(IBUF_SHARED, K_RW, (1 << 16) | 768, 32'h000F_07FF);
    add(IRQ_ENABLE, K_RW, 0, 32'h3FFF);
    add(TS_PENDING_EN, K_RW, 0, (64'd1 << (2 * N)) - 1);
    add(TS_OVERFLOW_EN, K_RW, 0, (64'd1 << (2 * N)) - 1);
    add(TIME_INCR_FRAC, K_RW, 32'hE000_0000, '1);
    add(TIME_INCR_NS, K_RW, 1, 32'hFF);
    add(TIME_SET_FRAC, K_RW, 0, '1);
    add(TIME_SET_NS, K_RW, 0, '1);
    add(TIME_SET_SEC_LO, K_RW, 0, '1);
    add(TIME_SET_SEC_HI, K_RW, 0, 32'hFFFF);
    for (int k = 0; k < 4; k++) add(TBL_DATA0 + 4 * k, K_RW, 0, '1);
    add(TBL_INDEX, K_RW, 0, 32'hFFFF);
    add(COMMIT_MASK, K_RW, 0, ((64'd1 << N) - 1) << 16 | 32'h3);
    add(STEP_OFFSET_LO, K_RW, 0, '1);
    add(STEP_OFFSET_HI, K_RW, 0, '1);
    add(REPLICA_UNLOCK_EN, K_RW, 0, (64'd1 << N) - 1);
    add(CNT_SEL, K_RW, 0, 32'h071F_03FF);
    for (int b = 0; b < S; b++) begin
      if (b == 1) continue;
      add(SCH_BASE + 64 * b + 16'h00, K_RW, 0, '1);
      add(SCH_BASE + 64 * b + 16'h04, K_RW, 0, '1);
      add(SCH_BASE + 64 * b + 16'h08, K_RW, 0, '1);
      add(SCH_BASE + 64 * b + 16'h0C, K_RW, 0, '1);
      add(SCH_BASE + 64 * b + 16'h10, K_RW, 0, 32'h7FF);
      add(SCH_BASE + 64 * b + 16'h14, K_RW, 0, 32'h1FF);
    end
    for (int p = 0; p < N; p++) begin
      for (int w = 0; w < 12; w++) add(TSEL_BASE + 64 * p + 4 * w, K_RW, 0, '1);
    end
    for (int p = 0; p < N; p++) begin
      add(PORT_BASE + 32 * p + 0, K_RW, 1, 32'h7FFF);
      add(PORT_BASE + 32 * p + 4, K_RW, 2000, 32'h7FF);
      add(PORT_BASE + 32 * p + 8, K_RW, 32'h00FA_C688, 32'hFF_FFFF);
      add(PORT_BASE + 32 * p + 12, K_RW, 32'h200, 32'h3FF);
    end
    for (int c = 0; c < NC; c++) begin
      add(CLASS_BASE + 16 * c + 0, K_RW, (1024 << 16) | 32, 32'h07FF_07FF);
      add(CLASS_BASE + 16 * c + 4, K_RW, (128 << 16) | 256, 32'h07FF_07FF);
      add(CLASS_BASE + 16 * c + 8, K_RW, (2048 << 16) | 64, 32'h0FFF_0FFF);
      add(CLASS_BASE + 16 * c + 12, K_RW, (96 << 16) | 224, 32'h0FFF_0FFF);
      add(OBUF_MIN + 4 * c, K_RW, 32, 32'h3FF);
    end
  endfunction

  function automatic bit [31:0] strobe_mask(input bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic void model_write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb);
    bit [31:0] mask;
    if (model_kind.exists(addr) && model_kind[addr] == K_RW) begin
      mask = model_mask[addr] & strobe_mask(strb);
      model_value[addr] = (model_value[addr] & ~mask) | (data & mask);
    end
  endfunction

  // addresses that no register answers, for this build
  function automatic void unmapped_list(ref bit [15:0] list[$]);
    list = '{16'h003C, 16'h005C, 16'h007C, 16'h0114, 16'h011C, 16'h03A0, 16'h041C, 16'h0514,
             16'h051C, 16'h0538, 16'h0554, 16'h05FC, 16'h0600, 16'h0700, 16'h0800, 16'h0FFC,
             16'h102C, 16'h1030, 16'h103C, 16'h180C, 16'h2010, 16'h3FFC, 16'h4018, 16'h401C,
             16'h4040, 16'h4054, 16'h4078, 16'h4834, 16'h483C, 16'h8000, 16'hFFFC};
    list.push_back(SCH_BASE + 64 * S);
    list.push_back(TSEL_BASE + 64 * N);
    if (N < 16) begin
      list.push_back(PORT_BASE + 32 * N);
      list.push_back(TS_POP + 8 * N);
      list.push_back(CNT_BASE + 128 * N);
    end
  endfunction

  // configuration outputs against the model, field by field
  task automatic check_outputs(input string when);
    for (int p = 0; p < N; p++) begin
      bit [31:0] vlan, len, map;
      vlan = model_value[PORT_BASE+32*p];
      len  = model_value[PORT_BASE+32*p+4];
      map  = model_value[PORT_BASE+32*p+8];
      check(cfg_default_vid[p*12+:12] == vlan[11:0], $sformatf("%s: port %0d default vid", when, p));
      check(cfg_default_pcp[p*3+:3] == vlan[14:12], $sformatf("%s: port %0d default pcp", when, p));
      check(cfg_max_len[p*11+:11] == len[10:0], $sformatf("%s: port %0d max length", when, p));
      check(cfg_pcp_map[p*24+:24] == map[23:0], $sformatf("%s: port %0d pcp map", when, p));
    end
    for (int c = 0; c < NC; c++) begin
      bit [31:0] cells, cell_pfc, descs, desc_pfc, omin;
      cells    = model_value[CLASS_BASE+16*c];
      cell_pfc = model_value[CLASS_BASE+16*c+4];
      descs    = model_value[CLASS_BASE+16*c+8];
      desc_pfc = model_value[CLASS_BASE+16*c+12];
      omin     = model_value[OBUF_MIN+4*c];
      check(cfg_cell_min[c*11+:11] == cells[10:0] && cfg_cell_max[c*11+:11] == cells[26:16],
            $sformatf("%s: class %0d cell limits", when, c));
      check(cfg_cell_xoff[c*11+:11] == cell_pfc[10:0] && cfg_cell_xon[c*11+:11] == cell_pfc[26:16],
            $sformatf("%s: class %0d cell pfc levels", when, c));
      check(cfg_desc_min[c*12+:12] == descs[11:0] && cfg_desc_max[c*12+:12] == descs[27:16],
            $sformatf("%s: class %0d descriptor limits", when, c));
      check(cfg_desc_xoff[c*12+:12] == desc_pfc[11:0] && cfg_desc_xon[c*12+:12] == desc_pfc[27:16],
            $sformatf("%s: class %0d descriptor pfc levels", when, c));
      check(cfg_obuf_min[c*10+:10] == omin[9:0], $sformatf("%s: class %0d obuf minimum", when, c));
    end
    check(cfg_age_enable == model_value[CTRL][0], {when, ": age enable"});
    check(cfg_pause_mode == model_value[CTRL][1], {when, ": pause mode"});
    check(cfg_age_period == model_value[AGE_PERIOD], {when, ": age period"});
    check(cfg_mgmt_mask == model_value[MGMT_MASK][15:0], {when, ": management mask"});
    check(cfg_lossless_mask == model_value[LOSSLESS_MASK][7:0], {when, ": lossless mask"});
    check(cfg_de_limit == model_value[IBUF_SHARED][10:0], {when, ": drop eligible limit"});
    check(cfg_voq_alpha == model_value[IBUF_SHARED][19:16], {when, ": voq alpha"});
    check(cfg_time_incr == {model_value[TIME_INCR_NS][7:0], model_value[TIME_INCR_FRAC]},
          {when, ": time increment"});
    for (int b = 0; b < S; b++) begin
      bit [63:0] base;
      bit [31:0] cyc, ext, len, ctl;
      if (b == 1) begin
        base = 0;
        cyc = 0;
        ext = 0;
        len = 0;
        ctl = 0;
      end else begin
        base = {model_value[SCH_BASE+64*b+4], model_value[SCH_BASE+64*b]};
        cyc  = model_value[SCH_BASE+64*b+8];
        ext  = model_value[SCH_BASE+64*b+12];
        len  = model_value[SCH_BASE+64*b+16];
        ctl  = model_value[SCH_BASE+64*b+20];
      end
      check(adm_base[b*64+:64] == base && adm_cycle[b*32+:32] == cyc && adm_ext[b*32+:32] == ext &&
            adm_len[b*11+:11] == len[10:0] && adm_ctrl[b*9+:9] == ctl[8:0],
            $sformatf("%s: admin parameters of schedule %0d", when, b));
    end
    for (int p = 0; p < N; p++) begin
      for (int w = 0; w < 12; w++) begin
        check(cfg_tsel[(p*12+w)*32+:32] == model_value[TSEL_BASE+64*p+4*w],
              $sformatf("%s: port %0d transmission selection word %0d", when, p, w));
      end
    end
  endtask
