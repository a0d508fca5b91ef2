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

  // table owners
  typedef struct {
    bit [3:0]   table_id;
    bit [2:0]   op;
    bit [15:0]  index;
    bit [127:0] data;
  } tbl_cmd_t;

  bit [127:0] table_mem[4][int];
  tbl_cmd_t   seen_cmds[$];
  int         answer_delay_max = 20;
  bit         owners_silent;
  bit         stray_done;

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

  // each owner answers its own tables after a random delay; the other one may pulse done
  // at random, which the engine must ignore
  initial begin
    fdb_tbl_done  = 1'b0;
    psfp_tbl_done = 1'b0;
    forever begin
      @(posedge clk_core);
      if (tbl_cmd_valid && !rst_core) begin
        tbl_cmd_t   cmd;
        bit [1:0]   status;
        bit [15:0]  index;
        bit [127:0] data;
        bit         to_fdb;
        cmd.table_id = tbl_cmd_table;
        cmd.op       = tbl_cmd_op;
        cmd.index    = tbl_cmd_index;
        cmd.data     = tbl_cmd_data;
        seen_cmds.push_back(cmd);
        if (cmd.table_id > 3) begin
          errors++;
          $error("table command for table %0d, which no unit owns", cmd.table_id);
        end else if (!owners_silent) begin
          table_answer(cmd, status, index, data);
          to_fdb = (cmd.table_id <= 1);
          repeat ($urandom_range(0, answer_delay_max)) begin
            @(negedge clk_core);
            if (stray_done && $urandom_range(0, 3) == 0) begin
              if (to_fdb) begin
                psfp_tbl_done   = 1'b1;
                psfp_tbl_status = 2'd3;
                psfp_tbl_rdata  = {4{$urandom}};
              end else begin
                fdb_tbl_done   = 1'b1;
                fdb_tbl_status = 2'd3;
                fdb_tbl_rdata  = {4{$urandom}};
              end
            end
            @(posedge clk_core);
            @(negedge clk_core);
            fdb_tbl_done  = 1'b0;
            psfp_tbl_done = 1'b0;
          end
          @(negedge clk_core);
          if (to_fdb) begin
            fdb_tbl_done   = 1'b1;
            fdb_tbl_status = status;
            fdb_tbl_index  = index;
            fdb_tbl_rdata  = data;
          end else begin
            psfp_tbl_done   = 1'b1;
            psfp_tbl_status = status;
            psfp_tbl_index  = index;
            psfp_tbl_rdata  = data;
          end
          @(negedge clk_core);
          fdb_tbl_done  = 1'b0;
          psfp_tbl_done = 1'b0;
        end
      end
    end
  end

  // counted events
  bit          events_on;
  int unsigned count_rx[N];
  int unsigned count_tx[N];
  int unsigned count_ibuf[N];
  int unsigned count_obuf[N];
  int unsigned count_reason[N][16];
  int unsigned count_learn;
  int unsigned count_learn_drop;
  int unsigned count_age;

  task automatic clear_counts();
    foreach (count_rx[p]) begin
      count_rx[p]   = 0;
      count_tx[p]   = 0;
      count_ibuf[p] = 0;
      count_obuf[p] = 0;
      for (int r = 0; r < 16; r++) count_reason[p][r] = 0;
    end
    count_learn      = 0;
    count_learn_drop = 0;
    count_age        = 0;
  endtask

  always @(negedge clk_core) begin
    for (int p = 0; p < N; p++) begin
      verdict_valid[p]    = events_on && $urandom_range(0, 2) == 0;
      verdict_data[p*`ALK_VER_W+:`ALK_VER_W] = {$urandom, $urandom};
      ibuf_evt_drop[p]    = events_on && $urandom_range(0, 4) == 0;
      obuf_evt_discard[p] = events_on && $urandom_range(0, 6) == 0;
      commit_valid[p]     = events_on && $urandom_range(0, 1) == 0;
    end
    fdb_evt_learn      = events_on && $urandom_range(0, 3) == 0;
    fdb_evt_learn_drop = events_on && $urandom_range(0, 9) == 0;
    fdb_evt_age        = events_on && $urandom_range(0, 5) == 0;
  end

  always @(posedge clk_core) begin
    if (!rst_core) begin
      for (int p = 0; p < N; p++) begin
        if (verdict_valid[p]) begin
          count_rx[p]++;
          if (verdict_data[p*`ALK_VER_W+`ALK_VER_DROP]) begin
            count_reason[p][verdict_data[p*`ALK_VER_W+1+:4]]++;
          end
        end
        if (commit_valid[p]) count_tx[p]++;
        if (ibuf_evt_drop[p]) count_ibuf[p]++;
        if (obuf_evt_discard[p]) count_obuf[p]++;
      end
      if (fdb_evt_learn) count_learn++;
      if (fdb_evt_learn_drop) count_learn_drop++;
      if (fdb_evt_age) count_age++;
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
    add(IRQ_ENABLE, K_RW, 0, 32'hF);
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
    for (int p = 0; p < N; p++) begin
      add(PORT_BASE + 32 * p + 0, K_RW, 1, 32'h7FFF);
      add(PORT_BASE + 32 * p + 4, K_RW, 2000, 32'h7FF);
      add(PORT_BASE + 32 * p + 8, K_RW, 32'h00FA_C688, 32'hFF_FFFF);
      add(PORT_BASE + 32 * p + 12, K_RW, 32'h200, 32'h3FF);
    end
    for (int c = 0; c < NC; c++) begin
      add(CLASS_BASE + 16 * c + 0, K_RW, (1024 << 16) | 32, 32'h07FF_07FF);
      add(CLASS_BASE + 16 * c + 4, K_RW, (640 << 16) | 768, 32'h07FF_07FF);
      add(CLASS_BASE + 16 * c + 8, K_RW, (2048 << 16) | 64, 32'h0FFF_0FFF);
      add(CLASS_BASE + 16 * c + 12, K_RW, (1280 << 16) | 1536, 32'h0FFF_0FFF);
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
    list = '{16'h003C, 16'h005C, 16'h007C, 16'h0114, 16'h011C, 16'h03A0, 16'h041C, 16'h0500,
             16'h0600, 16'h0700, 16'h0800, 16'h0FFC, 16'h1010, 16'h1030, 16'h180C, 16'h2000,
             16'h4000, 16'h8000, 16'hFFFC};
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
  endtask
