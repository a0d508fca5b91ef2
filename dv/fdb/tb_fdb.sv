`timescale 1ns / 1ps
`include "alk_defs.vh"

module tb_fdb;

  localparam int N = 16;
  localparam int HW = `ALK_HDR_W;
  localparam bit [47:0] BROADCAST = 48'hFFFF_FFFF_FFFF;

  // clock and reset
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #0.9375 clk = ~clk;

  // unit under test
  logic [N-1:0] s_hdr_valid;
  logic [N-1:0] s_hdr_ready;
  logic [N*HW-1:0] s_hdr_data;
  logic m_res_valid;
  logic [`ALK_RES_W-1:0] m_res_data;
  logic s_learn_valid;
  logic s_learn_ready;
  logic [`ALK_LEARN_W-1:0] s_learn_data;
  logic cfg_age_enable;
  logic [31:0] cfg_age_period;
  logic [15:0] cfg_mgmt_mask;
  logic tbl_cmd_valid;
  logic [`ALK_TBL_ID_W-1:0] tbl_cmd_table;
  logic [`ALK_TBL_OP_W-1:0] tbl_cmd_op;
  logic [`ALK_TBL_INDEX_W-1:0] tbl_cmd_index;
  logic [`ALK_TBL_DATA_W-1:0] tbl_cmd_data;
  logic tbl_done;
  logic [`ALK_TBL_ST_W-1:0] tbl_status;
  logic [`ALK_TBL_INDEX_W-1:0] tbl_index;
  logic [`ALK_TBL_DATA_W-1:0] tbl_rdata;
  logic evt_learn;
  logic evt_learn_drop;
  logic evt_age;
  logic init_done;

  alk_fdb #(
      .NUM_PORTS(N)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .s_hdr_valid   (s_hdr_valid),
      .s_hdr_ready   (s_hdr_ready),
      .s_hdr_data    (s_hdr_data),
      .m_res_valid   (m_res_valid),
      .m_res_data    (m_res_data),
      .s_learn_valid (s_learn_valid),
      .s_learn_ready (s_learn_ready),
      .s_learn_data  (s_learn_data),
      .cfg_age_enable(cfg_age_enable),
      .cfg_age_period(cfg_age_period),
      .cfg_mgmt_mask (cfg_mgmt_mask),
      .tbl_cmd_valid (tbl_cmd_valid),
      .tbl_cmd_table (tbl_cmd_table),
      .tbl_cmd_op    (tbl_cmd_op),
      .tbl_cmd_index (tbl_cmd_index),
      .tbl_cmd_data  (tbl_cmd_data),
      .tbl_done      (tbl_done),
      .tbl_status    (tbl_status),
      .tbl_index     (tbl_index),
      .tbl_rdata     (tbl_rdata),
      .evt_learn     (evt_learn),
      .evt_learn_drop(evt_learn_drop),
      .evt_age       (evt_age),
      .init_done     (init_done)
  );

  // bookkeeping
  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // model: the MAC table as an associative array keyed by {VID, MAC}, with the way each key
  // occupies, and the VLAN table
  typedef struct {
    bit is_static;
    bit [15:0] mask;
    bit [12:0] index;
  } mentry_t;

  typedef struct {
    bit valid;
    bit learn;
    bit [15:0] members;
  } vlan_t;

  mentry_t model_fdb[bit [59:0]];
  bit [3:0] way_used[2048];
  vlan_t model_vlan[int];
  int model_learns = 0;
  int model_learn_drops = 0;

  // bit i of the key folds onto hash bit i mod 11
  function automatic bit [10:0] model_hash(bit [47:0] mac, bit [11:0] vid);
    bit [59:0] k = {vid, mac};
    bit [10:0] h = '0;
    for (int i = 0; i < 60; i++) h[i%11] ^= k[i];
    return h;
  endfunction

  function automatic int model_free_way(bit [10:0] set_id);
    for (int w = 0; w < 4; w++) if (!way_used[set_id][w]) return w;
    return -1;
  endfunction

  function automatic void model_reset();
    model_fdb.delete();
    for (int s = 0; s < 2048; s++) way_used[s] = '0;
    model_vlan.delete();
    model_vlan[1] = '{valid: 1'b1, learn: 1'b1, members: 16'hFFFF};
  endfunction

  function automatic void model_learn(bit [47:0] mac, bit [11:0] vid, int port);
    bit [59:0] k = {vid, mac};
    bit [10:0] h;
    int w;
    if (model_fdb.exists(k)) begin
      if (model_fdb[k].is_static) return;
      if (model_fdb[k].mask != (16'd1 << port)) begin
        model_fdb[k].mask = 16'd1 << port;
        model_learns++;
      end
      return;
    end
    h = model_hash(mac, vid);
    w = model_free_way(h);
    if (w < 0) begin
      model_learn_drops++;
      return;
    end
    way_used[h][w] = 1'b1;
    model_fdb[k]   = '{is_static: 1'b0, mask: 16'd1 << port, index: {h, w[1:0]}};
    model_learns++;
  endfunction

  function automatic bit [1:0] model_insert(bit [47:0] mac, bit [11:0] vid, bit [15:0] mask,
                                            bit is_static, output bit [12:0] index);
    bit [59:0] k = {vid, mac};
    bit [10:0] h;
    int w;
    if (model_fdb.exists(k)) begin
      model_fdb[k].mask = mask;
      model_fdb[k].is_static = is_static;
      index = model_fdb[k].index;
      return `ALK_TBL_ST_OK;
    end
    h = model_hash(mac, vid);
    w = model_free_way(h);
    index = '0;
    if (w < 0) return `ALK_TBL_ST_FULL;
    way_used[h][w] = 1'b1;
    index = {h, w[1:0]};
    model_fdb[k] = '{is_static: is_static, mask: mask, index: index};
    return `ALK_TBL_ST_OK;
  endfunction

  function automatic bit [1:0] model_delete(bit [47:0] mac, bit [11:0] vid,
                                            output bit [12:0] index);
    bit [59:0] k = {vid, mac};
    index = '0;
    if (!model_fdb.exists(k)) return `ALK_TBL_ST_NOTFOUND;
    index = model_fdb[k].index;
    way_used[index[12:2]][index[1:0]] = 1'b0;
    model_fdb.delete(k);
    return `ALK_TBL_ST_OK;
  endfunction

  function automatic bit is_link_local(bit [47:0] mac);
    return mac[47:4] == 44'h0180C20000_0;
  endfunction

  // expected result of one header against the model
  function automatic void model_result(int port, bit [47:0] da, bit [47:0] sa, bit [11:0] vid,
                                       bit short_frame, output bit drop, output bit [3:0] reason,
                                       output bit [15:0] mask, output bit learn);
    vlan_t v;
    bit [15:0] base;
    bit [15:0] limit;
    bit [59:0] k = {vid, da};
    drop  = 1'b1;
    mask  = '0;
    learn = 1'b0;
    if (!model_vlan.exists(vid) || !model_vlan[vid].valid) begin
      reason = `ALK_DROP_VLAN_UNK;
      return;
    end
    v = model_vlan[vid];
    // only a new station or one heard on another port asks for a learn
    learn = v.learn && !sa[40] && !short_frame &&
        !(model_fdb.exists({vid, sa}) &&
          (model_fdb[{vid, sa}].is_static || model_fdb[{vid, sa}].mask == (16'd1 << port)));
    if (!v.members[port]) begin
      reason = `ALK_DROP_NOT_MEMBER;
      return;
    end
    limit = v.members & ~(16'd1 << port);
    if (is_link_local(da)) base = cfg_mgmt_mask;
    else if (model_fdb.exists(k)) base = model_fdb[k].mask;
    else base = v.members;
    mask = base & limit;
    if (mask == 0) begin
      reason = `ALK_DROP_EMPTY_MASK;
      return;
    end
    drop   = 1'b0;
    reason = `ALK_DROP_NONE;
  endfunction

  function automatic bit [47:0] random_unicast();
    bit [47:0] mac = {$urandom, $urandom};
    mac[40] = 1'b0;
    return mac;
  endfunction

  // a unicast MAC whose key hashes to the given bank and set
  function automatic bit [47:0] mac_at(bit [10:0] target, bit [11:0] vid);
    bit [47:0] mac = random_unicast();
    bit [10:0] h;
    mac[10:0] = '0;
    h = model_hash(mac, vid);
    mac[10:0] = h ^ target;
    return mac;
  endfunction

  // header driver, one queue per port, each header released at a given cycle
  typedef struct {
    int port;
    bit [47:0] da;
    bit [47:0] sa;
    bit [11:0] vid;
    bit [2:0] pcp;
    bit dei;
    bit express;
    bit short_frame;
    bit [79:0] ts;
    bit [63:0] tsns;
    bit [3:0] epoch;
    bit [15:0] etype;
    bit is_tagged;
    longint release_at;
    longint taken_at;
  } hdr_t;

  hdr_t hdr_q[N][$];
  hdr_t taken_q[$];
  int headers_taken = 0;
  int results_seen = 0;
  longint max_wait = 0;
  longint first_take = -1;
  longint last_take = 0;

  function automatic bit [HW-1:0] pack_hdr(hdr_t h);
    bit [HW-1:0] d = '0;
    d[`ALK_HDR_DA] = h.da;
    d[`ALK_HDR_SA] = h.sa;
    d[`ALK_HDR_VID] = h.vid;
    d[`ALK_HDR_PCP] = h.pcp;
    d[`ALK_HDR_DEI] = h.dei;
    d[`ALK_HDR_TAGGED] = h.is_tagged;
    d[`ALK_HDR_ETYPE] = h.etype;
    d[`ALK_HDR_EXPRESS] = h.express;
    d[`ALK_HDR_SHORT] = h.short_frame;
    d[`ALK_HDR_TS] = h.ts;
    d[`ALK_HDR_TSNS] = h.tsns;
    d[`ALK_HDR_EPOCH] = h.epoch;
    return d;
  endfunction

  function automatic void send(int port, bit [47:0] da, bit [47:0] sa, bit [11:0] vid,
                               longint release_at, bit short_frame = 1'b0);
    hdr_t h;
    h.port = port;
    h.da = da;
    h.sa = sa;
    h.vid = vid;
    h.pcp = $urandom;
    h.dei = $urandom;
    h.express = $urandom;
    h.short_frame = short_frame;
    h.ts = {$urandom, $urandom, $urandom};
    h.tsns = {$urandom, $urandom};
    h.epoch = h.tsns[3:0] ^ h.tsns[35:32];
    h.etype = $urandom;
    h.is_tagged = $urandom;
    h.release_at = release_at;
    h.taken_at = 0;
    hdr_q[port].push_back(h);
  endfunction

  always @(posedge clk) begin
    hdr_t h;
    if (rst) begin
      s_hdr_valid <= '0;
    end else begin
      for (int p = 0; p < N; p++) begin
        if (s_hdr_valid[p] && s_hdr_ready[p]) begin
          h = hdr_q[p].pop_front();
          h.taken_at = cycle;
          if (cycle - h.release_at > max_wait) max_wait = cycle - h.release_at;
          if (first_take < 0) first_take = cycle;
          last_take = cycle;
          headers_taken++;
          taken_q.push_back(h);
        end
      end
      for (int p = 0; p < N; p++) begin
        if (hdr_q[p].size() != 0 && hdr_q[p][0].release_at <= cycle + 1) begin
          s_hdr_valid[p] <= 1'b1;
          s_hdr_data[p*HW+:HW] <= pack_hdr(hdr_q[p][0]);
        end else begin
          s_hdr_valid[p] <= 1'b0;
          s_hdr_data[p*HW+:HW] <= {
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          };
        end
      end
    end
  end

  // learn requests, standing in for the end of each forwarded frame
  typedef struct {
    bit [`ALK_LEARN_W-1:0] data;
    longint release_at;
  } learn_t;

  learn_t learn_q[$];
  bit auto_learn = 1'b0;
  bit model_learning = 1'b0;
  int learn_delay_min = 8;
  int learn_delay_max = 40;
  int learn_gap = 2;
  int learns_sent = 0;

  function automatic void queue_learn(bit [47:0] mac, bit [11:0] vid, int port, longint release_at);
    learn_t l;
    l.data = '0;
    l.data[`ALK_LEARN_MAC] = mac;
    l.data[`ALK_LEARN_VID] = vid;
    l.data[`ALK_LEARN_PORT] = port;
    l.release_at = release_at;
    learn_q.push_back(l);
  endfunction

  always @(posedge clk) begin
    learn_t l;
    if (rst) begin
      s_learn_valid <= 1'b0;
    end else begin
      if (s_learn_valid && s_learn_ready) begin
        l = learn_q.pop_front();
        learns_sent++;
        if (model_learning) begin
          model_learn(l.data[`ALK_LEARN_MAC], l.data[`ALK_LEARN_VID], l.data[`ALK_LEARN_PORT]);
        end
      end
      if (learn_q.size() != 0 && learn_q[0].release_at <= cycle + 1) begin
        s_learn_valid <= 1'b1;
        s_learn_data  <= learn_q[0].data;
      end else begin
        s_learn_valid <= 1'b0;
        s_learn_data  <= {$urandom, $urandom};
      end
    end
  end

  // result checker
  bit check_results = 1'b1;
  int result_errors = 0;

  // Without model learning the model does not know which learns landed, so a station it
  // takes as new may already be known; the tests count those flags per round instead.
  function automatic bit learn_wrong(logic got, bit expected);
    if (model_learning) return got !== expected;
    return got === 1'bx || (got && !expected);
  endfunction
  int learn_flags = 0;

  always @(posedge clk) begin
    hdr_t h;
    bit drop;
    bit [3:0] reason;
    bit [15:0] mask;
    bit learn;
    longint when;
    if (!rst && m_res_valid) begin
      if (taken_q.size() == 0) begin
        fail("result without a header");
      end else begin
        h = taken_q.pop_front();
        results_seen++;
        if (m_res_data[`ALK_RES_LEARN]) learn_flags++;
        model_result(h.port, h.da, h.sa, h.vid, h.short_frame, drop, reason, mask, learn);
        if (check_results) begin
          checks++;
          if (m_res_data[`ALK_RES_PORT] !== h.port[3:0] || m_res_data[`ALK_RES_DA] !== h.da ||
              m_res_data[`ALK_RES_SA] !== h.sa || m_res_data[`ALK_RES_VID] !== h.vid ||
              m_res_data[`ALK_RES_PCP] !== h.pcp || m_res_data[`ALK_RES_DEI] !== h.dei ||
              m_res_data[`ALK_RES_EXPRESS] !== h.express || m_res_data[`ALK_RES_TS] !== h.ts ||
              m_res_data[`ALK_RES_TSNS] !== h.tsns || m_res_data[`ALK_RES_EPOCH] !== h.epoch ||
              m_res_data[`ALK_RES_DROP] !== drop || m_res_data[`ALK_RES_REASON] !== reason ||
              m_res_data[`ALK_RES_MASK] !== mask || learn_wrong(m_res_data[`ALK_RES_LEARN], learn)) begin
            result_errors++;
            fail($sformatf(
                 "result port %0d da %h sa %h vid %0d: got drop %0d reason %0d mask %h learn %0d, expected drop %0d reason %0d mask %h learn %0d",
                 h.port,
                 h.da,
                 h.sa,
                 h.vid,
                 m_res_data[`ALK_RES_DROP],
                 m_res_data[`ALK_RES_REASON],
                 m_res_data[`ALK_RES_MASK],
                 m_res_data[`ALK_RES_LEARN],
                 drop,
                 reason,
                 mask,
                 learn
                 ));
          end
        end
        if (auto_learn && m_res_data[`ALK_RES_LEARN] && !m_res_data[`ALK_RES_DROP]) begin
          when = cycle + learn_delay_min + ($urandom % (learn_delay_max - learn_delay_min + 1));
          if (learn_q.size() != 0 && learn_q[$].release_at + learn_gap > when) begin
            when = learn_q[$].release_at + learn_gap;
          end
          queue_learn(m_res_data[`ALK_RES_SA], m_res_data[`ALK_RES_VID], m_res_data[`ALK_RES_PORT],
                      when);
        end
      end
    end
  end

  // events and table access
  int n_learn = 0;
  int n_learn_drop = 0;
  int n_age = 0;
  int n_done = 0;
  int n_cmd = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (evt_learn) n_learn++;
      if (evt_learn_drop) n_learn_drop++;
      if (evt_age) n_age++;
      if (tbl_done) n_done++;
    end
  end

  function automatic bit [127:0] mac_entry(bit [47:0] mac, bit [11:0] vid, bit [15:0] mask,
                                           bit is_static, bit valid = 1'b1, bit active = 1'b0);
    bit [127:0] d = '0;
    d[`ALK_MACE_MAC] = mac;
    d[`ALK_MACE_VID] = vid;
    d[`ALK_MACE_MASK] = mask;
    d[`ALK_MACE_STATIC] = is_static;
    d[`ALK_MACE_VALID] = valid;
    d[`ALK_MACE_ACTIVE] = active;
    return d;
  endfunction

  task automatic tbl_access(input bit [3:0] table_id, input bit [2:0] op, input bit [15:0] index,
                            input bit [127:0] data, output bit [1:0] status,
                            output bit [15:0] index_out, output bit [127:0] rdata);
    int waited = 0;
    @(posedge clk);
    tbl_cmd_valid <= 1'b1;
    tbl_cmd_table <= table_id;
    tbl_cmd_op <= op;
    tbl_cmd_index <= index;
    tbl_cmd_data <= data;
    @(posedge clk);
    tbl_cmd_valid <= 1'b0;
    tbl_cmd_data  <= {$urandom, $urandom, $urandom, $urandom};
    n_cmd++;
    while (!tbl_done) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail("table command got no answer");
        status = 2'bxx;
        return;
      end
    end
    status = tbl_status;
    index_out = tbl_index;
    rdata = tbl_rdata;
  endtask

  task automatic csr_insert(bit [47:0] mac, bit [11:0] vid, bit [15:0] mask, bit is_static);
    bit [  1:0] st;
    bit [  1:0] exp_st;
    bit [ 15:0] idx;
    bit [ 12:0] exp_idx;
    bit [127:0] rd;
    tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_INSERT, 16'd0, mac_entry(mac, vid, mask, is_static), st,
               idx, rd);
    exp_st = model_insert(mac, vid, mask, is_static, exp_idx);
    check(st == exp_st, $sformatf("insert %h/%0d status %0d, expected %0d", mac, vid, st, exp_st));
    if (exp_st == `ALK_TBL_ST_OK) begin
      check(idx == {3'd0, exp_idx}, $sformatf("insert %h index %h, expected %h", mac, idx, exp_idx
            ));
    end
  endtask

  task automatic csr_lookup_check(bit [47:0] mac, bit [11:0] vid);
    bit [  1:0] st;
    bit [ 15:0] idx;
    bit [127:0] rd;
    bit [ 59:0] k = {vid, mac};
    tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_LOOKUP, 16'd0, mac_entry(mac, vid, 16'd0, 1'b0), st, idx,
               rd);
    if (model_fdb.exists(k)) begin
      check(st == `ALK_TBL_ST_OK, $sformatf("lookup %h/%0d not found", mac, vid));
      check(idx == {3'd0, model_fdb[k].index}, $sformatf(
            "lookup %h index %h, expected %h", mac, idx, model_fdb[k].index));
      check(
          rd[`ALK_MACE_MASK] == model_fdb[k].mask && rd[`ALK_MACE_STATIC] == model_fdb[k].is_static &&
                rd[`ALK_MACE_VALID] && rd[`ALK_MACE_MAC] == mac && rd[`ALK_MACE_VID] == vid,
          $sformatf("lookup %h entry %h wrong", mac, rd[78:0]));
    end else begin
      check(st == `ALK_TBL_ST_NOTFOUND, $sformatf("lookup %h/%0d found, expected absent", mac, vid
            ));
    end
  endtask

  task automatic vlan_write(int vid, bit valid, bit [15:0] members, bit learn);
    bit [  1:0] st;
    bit [ 15:0] idx;
    bit [127:0] rd;
    bit [127:0] d = '0;
    d[`ALK_VLANE_MEMBERS] = members;
    d[`ALK_VLANE_LEARN]   = learn;
    d[`ALK_VLANE_VALID]   = valid;
    tbl_access(`ALK_TBL_VLAN, `ALK_TBL_OP_WRITE, vid[15:0], d, st, idx, rd);
    check(st == `ALK_TBL_ST_OK, "VLAN write refused");
    model_vlan[vid] = '{valid: valid, learn: learn, members: members};
  endtask

  task automatic quiesce(int extra = 80);
    int guard = 0;
    bit busy = 1'b1;
    while (busy) begin
      busy = taken_q.size() != 0 || learn_q.size() != 0 || s_learn_valid;
      for (int p = 0; p < N; p++) busy |= hdr_q[p].size() != 0;
      @(posedge clk);
      guard++;
      if (guard > 400000) begin
        fail("traffic did not drain");
        busy = 1'b0;
      end
    end
    repeat (extra) @(posedge clk);
  endtask

  // reads every way of both banks and checks them against the model
  task automatic read_whole_table(output int entries, input bit exact_index = 1'b1);
    bit [1:0] st;
    bit [15:0] idx;
    bit [127:0] rd;
    bit [59:0] k;
    bit seen[bit [59:0]];
    entries = 0;
    for (int i = 0; i < 8192; i++) begin
      tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_READ, i[15:0], 128'd0, st, idx, rd);
      if (st != `ALK_TBL_ST_OK || idx != i[15:0]) fail($sformatf("read of index %0d failed", i));
      if (rd[`ALK_MACE_VALID]) begin
        entries++;
        k = {rd[`ALK_MACE_VID], rd[`ALK_MACE_MAC]};
        check(!seen.exists(k), $sformatf("key %h stored twice", k));
        seen[k] = 1'b1;
        if (!model_fdb.exists(k)) begin
          fail($sformatf("index %0d holds unexpected key %h", i, k));
        end else begin
          check(
              (model_fdb[k].index == i[12:0] || !exact_index) && model_fdb[k].mask == rd[`ALK_MACE_MASK] &&
                    model_hash(
              rd[`ALK_MACE_MAC], rd[`ALK_MACE_VID]
              ) == i[12:2] && model_fdb[k].is_static == rd[`ALK_MACE_STATIC], $sformatf(
              "index %0d entry %h differs from the model", i, rd[78:0]));
        end
      end
    end
    check(entries == model_fdb.num(), $sformatf(
          "table holds %0d entries, model %0d", entries, model_fdb.num()));
  endtask

  // tests

  function automatic bit [47:0] pick_da(bit [47:0] statics[$], bit [47:0] mstatics[$]);
    int r = $urandom % 100;
    bit [47:0] m;
    if (r < 40 && statics.size() != 0) return statics[$urandom%statics.size()];
    if (r < 55) return random_unicast();
    if (r < 65) return BROADCAST;
    if (r < 75 && mstatics.size() != 0) return mstatics[$urandom%mstatics.size()];
    if (r < 85) begin
      m = random_unicast();
      m[40] = 1'b1;
      return m;
    end
    return {44'h0180C20000_0, 4'($urandom)};
  endfunction

  task automatic test_forward();
    bit [47:0] statics[$];
    bit [47:0] mstatics[$];
    int vids[$] = '{1, 1, 10, 20, 30, 40, 4095};
    bit [47:0] m;
    bit [47:0] sa;
    longint t;

    cfg_mgmt_mask <= 16'h0003;
    vlan_write(10, 1'b1, 16'h00FF, 1'b1);
    vlan_write(20, 1'b1, 16'h0100, 1'b0);
    vlan_write(30, 1'b1, 16'hF0F0, 1'b1);
    vlan_write(4095, 1'b1, 16'hFFFF, 1'b1);
    vlan_write(4095, 1'b0, 16'hFFFF, 1'b1);

    for (int i = 0; i < 24; i++) begin
      m = random_unicast();
      statics.push_back(m);
      foreach (vids[j]) if (j < 5) csr_insert(m, vids[j][11:0], 16'($urandom) | 16'h1, 1'b1);
    end
    for (int i = 0; i < 6; i++) begin
      m = random_unicast();
      m[40] = 1'b1;
      mstatics.push_back(m);
      csr_insert(m, 12'd1, 16'($urandom), 1'b1);
      csr_insert(m, 12'd30, 16'($urandom), 1'b1);
    end

    for (int pass = 0; pass < 2; pass++) begin
      t = cycle + 10;
      for (int i = 0; i < 1500; i++) begin
        sa = random_unicast();
        if ($urandom % 10 == 0) sa[40] = 1'b1;
        t += $urandom % 3;
        send($urandom % N, pick_da(statics, mstatics), sa, vids[$urandom%vids.size()][11:0], t,
             ($urandom % 20) == 0);
      end
      quiesce();
      cfg_mgmt_mask <= (pass == 0) ? 16'h0000 : 16'h0003;
      repeat (4) @(posedge clk);
    end
    check(results_seen == 3000, $sformatf("%0d results for 3000 headers", results_seen));
  endtask

  task automatic test_learn();
    bit [47:0] station[$];
    int home[$];
    bit [47:0] m;
    bit [47:0] fixed;
    int a;
    int d;
    longint t;
    bit [10:0] full_set;

    auto_learn = 1'b1;
    model_learning = 1'b1;

    for (int i = 0; i < 64; i++) begin
      station.push_back(random_unicast());
      home.push_back($urandom % N);
    end

    for (int phase = 0; phase < 4; phase++) begin
      // first frames and moves learn, the others look up learned stations
      t = cycle + 4;
      if (phase == 0 || phase == 2) begin
        foreach (station[i]) begin
          if (phase == 2 && i % 4 != 0) continue;
          if (phase == 2) home[i] = (home[i] + 1 + $urandom % (N - 1)) % N;
          t += 4 + $urandom % 4;
          send(home[i], BROADCAST, station[i], 12'd1, t);
        end
      end else begin
        // 238 Mpps from stations already learned on their ports, so no learn is asked for
        for (int i = 0; i < 500; i++) begin
          a = $urandom % station.size();
          d = $urandom % station.size();
          send(home[a], station[d], station[a], 12'd1, t + (i * 56) / 25);
        end
      end
      quiesce();
      check(n_learn_drop == 0, $sformatf("phase %0d: %0d learns dropped", phase, n_learn_drop));
    end

    // a static entry is never learned over
    fixed = random_unicast();
    csr_insert(fixed, 12'd1, 16'h0F00, 1'b1);
    send(2, BROADCAST, fixed, 12'd1, cycle + 4);
    quiesce();
    csr_lookup_check(fixed, 12'd1);
    for (int i = 0; i < 20; i++) send(i % N, fixed, station[i], 12'd1, cycle + 4 + i);
    quiesce();

    // a fifth station in a full set is dropped
    full_set = 11'($urandom);
    t = cycle + 4;
    for (int i = 0; i < 5; i++) begin
      m = mac_at(full_set, 12'd1);
      t += 30;
      send(i, BROADCAST, m, 12'd1, t);
    end
    quiesce();

    // one new station heard on two ports at once is stored once, on the later port
    learn_delay_min = 20;
    learn_delay_max = 20;
    learn_gap = 1;
    t = cycle + 4;
    for (int i = 0; i < 16; i++) begin
      m = random_unicast();
      station.push_back(m);
      home.push_back((i + 5) % N);
      send(i, BROADCAST, m, 12'd1, t + 8 * i);
      send((i + 5) % N, BROADCAST, m, 12'd1, t + 8 * i + 1 + i % 4);
    end
    quiesce();

    check(model_learn_drops >= 1, "model saw no full set");
    check(n_learn == model_learns, $sformatf("%0d learn events, model %0d", n_learn, model_learns));
    check(n_learn_drop == model_learn_drops, $sformatf(
          "%0d learn drops, model %0d", n_learn_drop, model_learn_drops));
    foreach (station[i]) csr_lookup_check(station[i], 12'd1);
    read_whole_table(d);
  endtask

  task automatic test_age();
    bit [47:0] busy_sa[$];
    bit [47:0] busy_da[$];
    bit [47:0] idle[$];
    bit [47:0] statics[$];
    bit [47:0] m;
    longint t0;
    longint t;
    int sweep = 16384;

    auto_learn = 1'b1;
    model_learning = 1'b1;
    for (int i = 0; i < 4; i++) begin
      m = random_unicast();
      statics.push_back(m);
      csr_insert(m, 12'd1, 16'h0001 << i, 1'b1);
    end
    cfg_age_period <= sweep;
    cfg_age_enable <= 1'b1;

    t0 = cycle;
    t  = cycle + 4;
    for (int i = 0; i < 36; i++) begin
      m = random_unicast();
      if (i < 12) busy_sa.push_back(m);
      else if (i < 24) busy_da.push_back(m);
      else idle.push_back(m);
      t += 6;
      send(4 + i % 12, BROADCAST, m, 12'd1, t);
    end
    quiesce(20);
    check(n_learn == 36, $sformatf("%0d stations learned, expected 36", n_learn));

    // keep half of them active, as sources or as destinations
    while (cycle < t0 + 2 * sweep + 4000) begin
      t = cycle + 4;
      foreach (busy_sa[i]) send(4 + i, BROADCAST, busy_sa[i], 12'd1, t + i);
      foreach (busy_da[i]) send(0, busy_da[i], statics[0], 12'd1, t + 20 + i);
      quiesce(0);
      if (cycle > t0 + 12000 && cycle < t0 + 12000 + 4096) begin
        foreach (idle[i]) csr_lookup_check(idle[i], 12'd1);
        check(n_age == 0, "entries aged before a full sweep");
      end
      repeat (2500) @(posedge clk);
    end

    bit_remove_idle(idle);
    check(n_age == idle.size(), $sformatf("%0d entries aged, expected %0d", n_age, idle.size()));
    foreach (idle[i]) csr_lookup_check(idle[i], 12'd1);
    foreach (busy_sa[i]) csr_lookup_check(busy_sa[i], 12'd1);
    foreach (busy_da[i]) csr_lookup_check(busy_da[i], 12'd1);
    foreach (statics[i]) csr_lookup_check(statics[i], 12'd1);
  endtask

  function automatic void bit_remove_idle(bit [47:0] idle[$]);
    bit [12:0] idx;
    foreach (idle[i]) void'(model_delete(idle[i], 12'd1, idx));
  endfunction

  task automatic test_learn_known();
    bit [47:0] station[$];
    int home[$];
    int flags_before;
    int learns_before;
    int expected;
    int a;
    longint t;

    auto_learn = 1'b1;
    model_learning = 1'b1;

    for (int i = 0; i < 48; i++) begin
      station.push_back(random_unicast());
      home.push_back($urandom % N);
    end
    t = cycle + 4;
    foreach (station[i]) begin
      t += 4 + $urandom % 4;
      send(home[i], BROADCAST, station[i], 12'd1, t);
    end
    quiesce();
    check(learn_flags == 48 && n_learn == 48, $sformatf(
          "first frames: %0d learn flags, %0d learns, expected 48", learn_flags, n_learn));

    // known stations on their own ports at full rate ask for nothing
    flags_before = learn_flags;
    learns_before = n_learn;
    t = cycle + 4;
    for (int i = 0; i < 600; i++) begin
      a = $urandom % station.size();
      send(home[a], station[$urandom % station.size()], station[a], 12'd1, t + (i * 56) / 25);
    end
    quiesce();
    check(learn_flags == flags_before && n_learn == learns_before, $sformatf(
          "known stations: %0d learn flags, %0d learns", learn_flags - flags_before,
          n_learn - learns_before));

    // each moved or new station asks once, the known ones around it still not
    flags_before = learn_flags;
    learns_before = n_learn;
    expected = 0;
    t = cycle + 4;
    for (int i = 0; i < 96; i++) begin
      t += 6 + $urandom % 4;
      a = $urandom % station.size();
      case (i % 4)
        0: begin
          home[a] = (home[a] + 1 + $urandom % (N - 1)) % N;
          send(home[a], BROADCAST, station[a], 12'd1, t);
          expected++;
          quiesce(20);
          t = cycle + 4;
        end
        1: begin
          station.push_back(random_unicast());
          home.push_back($urandom % N);
          send(home[$], BROADCAST, station[$], 12'd1, t);
          expected++;
          quiesce(20);
          t = cycle + 4;
        end
        default: send(home[a], BROADCAST, station[a], 12'd1, t);
      endcase
    end
    quiesce();
    check(learn_flags - flags_before == expected, $sformatf(
          "moves and new stations: %0d learn flags, expected %0d", learn_flags - flags_before,
          expected));
    check(n_learn - learns_before == expected, $sformatf(
          "moves and new stations: %0d learns, expected %0d", n_learn - learns_before, expected));
    check(n_learn_drop == 0, $sformatf("%0d learns dropped", n_learn_drop));
    foreach (station[i]) csr_lookup_check(station[i], 12'd1);
  endtask

  task automatic test_csr();
    bit [1:0] st;
    bit [15:0] idx;
    bit [127:0] rd;
    bit [47:0] keys[$];
    bit [47:0] m;
    bit [47:0] other;
    bit [10:0] set_id;
    bit [12:0] exp_idx;
    int done_before;
    longint t;

    // insert, overwrite and read back
    m = random_unicast();
    csr_insert(m, 12'd1, 16'h0022, 1'b1);
    csr_lookup_check(m, 12'd1);
    csr_insert(m, 12'd1, 16'h0400, 1'b1);
    csr_lookup_check(m, 12'd1);
    tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_READ, {3'd0, model_fdb[{12'd1, m}].index}, 128'd0, st, idx,
               rd);
    check(
        st == `ALK_TBL_ST_OK && rd[`ALK_MACE_MAC] == m && rd[`ALK_MACE_MASK] == 16'h0400 &&
              rd[`ALK_MACE_ACTIVE],
        "read by index differs");

    // fill one set, then free a way
    set_id = 11'($urandom);
    for (int i = 0; i < 5; i++) begin
      keys.push_back(mac_at(set_id, 12'd7));
      csr_insert(keys[i], 12'd7, 16'h0001 << i, i[0]);
    end
    csr_lookup_check(keys[4], 12'd7);
    tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_DELETE, 16'd0, mac_entry(keys[1], 12'd7, 0, 0), st, idx,
               rd);
    check(st == model_delete(keys[1], 12'd7, exp_idx) && idx == {3'd0, exp_idx}, "delete");
    tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_DELETE, 16'd0, mac_entry(keys[1], 12'd7, 0, 0), st, idx,
               rd);
    check(st == `ALK_TBL_ST_NOTFOUND, "second delete found the key");
    csr_lookup_check(keys[1], 12'd7);
    csr_insert(keys[4], 12'd7, 16'h8000, 1'b1);
    csr_lookup_check(keys[4], 12'd7);

    // write by index, and a refused second copy
    other   = mac_at(set_id, 12'd7);
    exp_idx = model_fdb[{12'd7, keys[0]}].index;
    tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_WRITE, {3'd0, exp_idx[12:2], 2'd3}, mac_entry(
               keys[0], 12'd7, 16'h1, 1), st, idx, rd);
    check(st == `ALK_TBL_ST_REFUSED, "write of a second copy accepted");
    void'(model_delete(keys[3], 12'd7, exp_idx));
    way_used[exp_idx[12:2]][exp_idx[1:0]] = 1'b1;
    model_fdb[{12'd7, other}] = '{is_static: 1'b0, mask: 16'h0040, index: exp_idx};
    tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_WRITE, {3'd0, exp_idx}, mac_entry(
               other, 12'd7, 16'h0040, 0, 1, 0), st, idx, rd);
    check(st == `ALK_TBL_ST_OK, "write by index refused");
    tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_READ, {3'd0, exp_idx}, 128'd0, st, idx, rd);
    check(st == `ALK_TBL_ST_OK && rd[78:0] == mac_entry(other, 12'd7, 16'h0040, 0, 1, 0),
          "read after write");
    csr_lookup_check(other, 12'd7);
    csr_lookup_check(keys[3], 12'd7);

    // refused commands
    tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_READ, 16'h2000, 128'd0, st, idx, rd);
    check(st == `ALK_TBL_ST_REFUSED, "index out of range accepted");
    for (int op = 5; op < 8; op++) begin
      tbl_access(`ALK_TBL_MAC, op[2:0], 16'd0, 128'd0, st, idx, rd);
      check(st == `ALK_TBL_ST_REFUSED, "unknown op accepted");
    end
    tbl_access(`ALK_TBL_VLAN, `ALK_TBL_OP_LOOKUP, 16'd1, 128'd0, st, idx, rd);
    check(st == `ALK_TBL_ST_REFUSED, "VLAN lookup accepted");
    tbl_access(`ALK_TBL_VLAN, `ALK_TBL_OP_READ, 16'h1000, 128'd0, st, idx, rd);
    check(st == `ALK_TBL_ST_REFUSED, "VLAN 4096 accepted");

    // VLAN table
    tbl_access(`ALK_TBL_VLAN, `ALK_TBL_OP_READ, 16'd1, 128'd0, st, idx, rd);
    check(st == `ALK_TBL_ST_OK && rd == 128'h3FFFF, $sformatf("VLAN 1 default %h", rd));
    tbl_access(`ALK_TBL_VLAN, `ALK_TBL_OP_READ, 16'd2, 128'd0, st, idx, rd);
    check(st == `ALK_TBL_ST_OK && rd == 128'h0, "VLAN 2 not invalid");
    vlan_write(100, 1'b1, 16'h1234, 1'b0);
    tbl_access(`ALK_TBL_VLAN, `ALK_TBL_OP_READ, 16'd100, 128'd0, st, idx, rd);
    check(st == `ALK_TBL_ST_OK && rd == 128'h21234 && idx == 16'd100, $sformatf(
          "VLAN 100 read %h", rd));

    // another unit's table gets no answer from this one
    repeat (2) @(posedge clk);
    done_before = n_done;
    @(posedge clk);
    tbl_cmd_valid <= 1'b1;
    tbl_cmd_table <= `ALK_TBL_STREAM_ID;
    tbl_cmd_op <= `ALK_TBL_OP_READ;
    @(posedge clk);
    tbl_cmd_valid <= 1'b0;
    repeat (100) @(posedge clk);
    check(n_done == done_before, "answered a command for another table");

    // table access beside lookups at line rate
    t = cycle + 4;
    for (int i = 0; i < 600; i++) begin
      send(i % N, (i % 3 == 0) ? keys[0] : random_unicast(), random_unicast(),
           (i % 2) ? 12'd7 : 12'd1, t + (i * 56) / 25);
    end
    for (int i = 0; i < 30; i++) begin
      m = random_unicast();
      csr_insert(m, 12'd100, 16'h0003, 1'b0);
      csr_lookup_check(m, 12'd100);
    end
    vlan_write(200, 1'b1, 16'hFFFF, 1'b1);
    quiesce();
    check(max_wait <= 2, $sformatf("a header waited %0d cycles beside table access", max_wait));
    check(n_done == n_cmd, $sformatf("%0d answers for %0d commands", n_done, n_cmd));
  endtask

  task automatic test_race();
    bit [1:0] st;
    bit [15:0] idx;
    bit [127:0] rd;
    bit [47:0] m;
    bit [12:0] exp_idx;
    int copies;
    int lead;
    bit [15:0] csr_mask;
    bit make_static;
    bit [59:0] k;

    for (int i = 0; i < 24; i++) begin
      m = random_unicast();
      k = {12'd1, m};
      lead = int'($urandom % 9) - 4;
      make_static = (i % 3) != 2;
      csr_mask = 16'h0100 << (i % 4);
      queue_learn(m, 12'd1, 3, cycle + 6 + lead);
      repeat (4) @(posedge clk);
      tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_INSERT, 16'd0, mac_entry(m, 12'd1, csr_mask, make_static
                 ), st, idx, rd);
      check(st == `ALK_TBL_ST_OK, "racing insert failed");
      repeat (40) @(posedge clk);
      tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_LOOKUP, 16'd0, mac_entry(m, 12'd1, 0, 0), st, idx, rd);
      check(st == `ALK_TBL_ST_OK && idx == {3'd0, model_hash(m, 12'd1), idx[1:0]},
            "raced key not found");
      if (make_static) begin
        check(rd[`ALK_MACE_STATIC] && rd[`ALK_MACE_MASK] == csr_mask, $sformatf(
              "static insert lost to a learn: %h", rd[78:0]));
      end else begin
        check(
            !rd[`ALK_MACE_STATIC] && (rd[`ALK_MACE_MASK] == csr_mask || rd[`ALK_MACE_MASK] == 16'h0008),
            $sformatf("dynamic race left %h", rd[78:0]));
      end
      copies = 0;
      for (int w = 0; w < 4; w++) begin
        tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_READ, {idx[15:2], w[1:0]}, 128'd0, st, idx, rd);
        if (rd[`ALK_MACE_VALID] && rd[`ALK_MACE_MAC] == m) copies++;
      end
      check(copies == 1, $sformatf("raced key stored %0d times", copies));
      void'(model_insert(m, 12'd1, rd[`ALK_MACE_MASK], rd[`ALK_MACE_STATIC], exp_idx));
    end
    check(n_learn <= 24, "more learn events than learns");
  endtask

  // learning storm, a new station in every frame at line rate and every key in bank 0
  task automatic test_storm();
    bit [47:0] station[$];
    bit used_set[int];
    bit [47:0] dest;
    bit [10:0] h;
    int stations = 256;
    int entries;
    bit [12:0] unused_index;
    int drops_round1;
    int learned_round1;
    longint t;
    longint start;

    dest = mac_at({1'b0, 10'd5}, 12'd1);
    csr_insert(dest, 12'd1, 16'h8001, 1'b1);
    used_set[5] = 1'b1;
    for (int i = 0; i < stations; i++) begin
      do begin
        h = {1'b0, 10'($urandom)};
      end while (used_set.exists(
          h
      ));
      used_set[h] = 1'b1;
      station.push_back(mac_at(h, 12'd1));
    end

    auto_learn = 1'b1;
    learn_delay_min = 20;
    learn_delay_max = 20;
    for (int round = 0; round < 3; round++) begin
      // two rounds at 238 Mpps, one frame every 2.24 cycles, then one at a gentle rate
      int flags_before = learn_flags;
      int unknown = stations - n_learn;
      max_wait = 0;
      start = cycle + 4;
      foreach (station[i]) begin
        t = (round < 2) ? start + (i * 56) / 25 : start + i * 16;
        send(i % N, dest, station[i], 12'd1, t);
      end
      quiesce();
      check(learn_flags - flags_before == unknown, $sformatf(
            "round %0d: %0d learn flags for %0d stations not yet learned", round,
            learn_flags - flags_before, unknown));
      if (round < 2) begin
        check(max_wait <= 2, $sformatf("round %0d: a header waited %0d cycles", round, max_wait));
        check(last_take - first_take <= (stations * 56) / 25 + 4, $sformatf(
              "round %0d: %0d headers took %0d cycles", round, stations, last_take - first_take));
      end
      if (round == 0) begin
        drops_round1   = n_learn_drop;
        learned_round1 = n_learn;
        check(n_learn_drop > 0, "no learn dropped in the storm");
        check(n_learn + n_learn_drop == stations, $sformatf(
              "round 1: %0d learned + %0d dropped of %0d", n_learn, n_learn_drop, stations));
        $display("storm round 1: %0d learned, %0d dropped", n_learn, n_learn_drop);
      end
      first_take = -1;
    end
    check(results_seen == 3 * stations, "results lost");
    check(n_learn == stations, $sformatf("%0d learn events for %0d stations", n_learn, stations));

    foreach (station[i])
      void'(model_insert(station[i], 12'd1, 16'd1 << (i % N), 1'b0, unused_index));
    read_whole_table(entries);
    check(entries == stations + 1, $sformatf("%0d entries after the storm", entries));
  endtask

  // a new station in every frame at 238 Mpps, keys spread over both banks, then each station
  // once more at a gentle rate
  task automatic test_balanced();
    bit [47:0] station[$];
    longint t;
    int stations = 600;
    int entries;
    int drops;
    bit [12:0] unused_index;

    auto_learn = 1'b1;
    learn_delay_min = 20;
    learn_delay_max = 20;
    for (int i = 0; i < stations; i++) station.push_back(random_unicast());
    for (int round = 0; round < 2; round++) begin
      int flags_before = learn_flags;
      int unknown = stations - n_learn;
      t = cycle + 4;
      foreach (station[i]) begin
        send(i % N, random_unicast(), station[i], 12'd1,
             (round == 0) ? t + (i * 56) / 25 : t + i * 16);
      end
      quiesce();
      check(learn_flags - flags_before == unknown, $sformatf(
            "round %0d: %0d learn flags for %0d stations not yet learned", round,
            learn_flags - flags_before, unknown));
      if (round == 0) begin
        drops = n_learn_drop;
        $display("balanced: %0d learned, %0d dropped at line rate", n_learn, n_learn_drop);
        check(max_wait <= 2, $sformatf("a header waited %0d cycles", max_wait));
        check(n_learn + n_learn_drop == stations, "learns neither written nor dropped");
        check(drops * 50 <= stations, $sformatf("%0d of %0d learns dropped", drops, stations));
      end
    end
    check(n_learn == stations, $sformatf("%0d learn events for %0d stations", n_learn, stations));
    check(n_learn_drop == drops, "learns dropped at the gentle rate");
    foreach (station[i])
      void'(model_insert(station[i], 12'd1, 16'd1 << (i % N), 1'b0, unused_index));
    read_whole_table(entries, 1'b0);
  endtask

  // one header offered per cycle on every port
  task automatic test_rate();
    bit [47:0] da;
    bit [47:0] sa;
    bit [10:0] h;
    longint t;
    longint span;
    int count = 1600;

    for (int same = 1; same >= 0; same--) begin
      t = cycle + 4;
      for (int i = 0; i < count; i++) begin
        h  = 11'($urandom);
        da = mac_at(h, 12'd1);
        sa = mac_at({same ? h[10] : !h[10], 10'(h[9:0] + 1 + $urandom % 1000)}, 12'd1);
        send(i % N, da, sa, 12'd1, t);
      end
      first_take = -1;
      quiesce();
      span = last_take - first_take + 1;
      $display("%s bank: %0d headers in %0d cycles", same ? "same" : "different", count, span);
      if (same)
        check(span <= count * 2 + 2 && span * 100 <= count * 224,
              "same-bank rate below one per 2.24 cycles");
      else check(span <= count + 2, "different-bank rate below one per cycle");
    end
  endtask

  // Aging while bursts of lookups with DA and SA in bank 0 take every cycle of that bank, each
  // for several ticks. Way 2 of both banks holds an inactive entry in every set that the sweep
  // reaches, so each visit counts two removals. Counted by the ticks since aging started, the
  // removals never run ahead of the sweep, and the visits held by a burst are caught up after it.
  task automatic test_age_held();
    localparam int Interval = 16;
    localparam int Bursts = 4;
    localparam int HeldTicks = 5;
    localparam int BurstSpacing = 25;
    localparam int Sets = Bursts * BurstSpacing + 4;
    localparam int Latency = 16;
    bit [1:0] st;
    bit [15:0] idx;
    bit [127:0] rd;
    bit [10:0] h;
    bit [47:0] da;
    bit [47:0] sa;
    longint start;
    longint t;
    int ticks;
    bit ahead = 1'b0;

    for (int s = 0; s < Sets; s++) begin
      for (int b = 0; b < 2; b++) begin
        tbl_access(`ALK_TBL_MAC, `ALK_TBL_OP_WRITE, 16'((b << 12) | (s << 2) | 2),
                   mac_entry({8'h02, 8'hA9, 8'(b), 8'h00, 16'(s)}, 12'd1, 16'h0001, 1'b0, 1'b1, 1'b0),
                   st, idx, rd);
        check(st == `ALK_TBL_ST_OK, $sformatf("write of bank %0d set %0d refused", b, s));
      end
    end
    check(n_age == 0, "removals before aging started");

    cfg_age_period <= Interval * 1024;
    repeat (4) @(posedge clk);
    cfg_age_enable <= 1'b1;
    start = cycle + 1;

    // two lookups per header in bank 0, one header every two cycles
    for (int burst = 0; burst < Bursts; burst++) begin
      t = start + (burst * BurstSpacing + 3) * Interval;
      for (int i = 0; i < HeldTicks * Interval / 2; i++) begin
        h = {1'b0, 10'($urandom)};
        da = mac_at(h, 12'd1);
        sa = mac_at({1'b0, 10'(h[9:0] + 1 + $urandom % 1000)}, 12'd1);
        send(i % N, da, sa, 12'd1, t);
      end
    end

    while (cycle < start + Sets * Interval + Latency) begin
      @(posedge clk);
      ticks = int'((cycle - start) / Interval);
      if (n_age > 2 * ticks && !ahead) begin
        fail($sformatf("%0d removals after %0d ticks", n_age, ticks));
        ahead = 1'b1;
      end
    end
    check(n_age == 2 * Sets, $sformatf("%0d of %0d entries aged out %0d cycles after aging started",
                                       n_age, 2 * Sets, cycle - start));
  endtask

  // core reset in mid-traffic, then a lookup and a table command in the first cycle after it
  task automatic test_reset();
    bit [1:0] st;
    bit [15:0] idx;
    bit [127:0] rd;
    bit [47:0] m;
    longint t;
    int taken_before;

    auto_learn = 1'b1;
    model_learning = 1'b1;
    m = random_unicast();
    csr_insert(m, 12'd1, 16'h0010, 1'b1);
    t = cycle + 4;
    for (int i = 0; i < 400; i++)
      send(i % N, (i % 2) ? m : BROADCAST, random_unicast(), 12'd1, t + i);
    repeat (150) @(posedge clk);

    rst <= 1'b1;
    repeat (5) @(posedge clk);
    for (int p = 0; p < N; p++) hdr_q[p].delete();
    taken_q.delete();
    learn_q.delete();
    model_reset();
    auto_learn = 1'b0;
    model_learning = 1'b0;
    send(3, m, random_unicast(), 12'd1, 0);
    taken_before = headers_taken;

    // the command is sent in the first cycle in which the unit's logic is out of reset, one cycle
    // after rst behind the unit's reset stage, and waits for the init sweep
    rst <= 1'b0;
    @(posedge clk);
    tbl_cmd_valid <= 1'b1;
    tbl_cmd_table <= `ALK_TBL_MAC;
    tbl_cmd_op <= `ALK_TBL_OP_LOOKUP;
    tbl_cmd_data <= mac_entry(m, 12'd1, 0, 0);
    @(posedge clk);
    tbl_cmd_valid <= 1'b0;
    n_cmd++;
    while (!tbl_done) @(posedge clk);
    st = tbl_status;
    check(st == `ALK_TBL_ST_NOTFOUND, "entry survived a reset");
    check(init_done, "table command answered during the init sweep");
    quiesce();
    check(headers_taken == taken_before + 1, "header after reset not taken");
  endtask

  initial begin
    string  test_name;
    longint watchdog;

    s_hdr_valid = '0;
    s_hdr_data = '0;
    s_learn_valid = 1'b0;
    s_learn_data = '0;
    cfg_age_enable = 1'b0;
    cfg_age_period = 32'd1 << 30;
    cfg_mgmt_mask = 16'h0000;
    tbl_cmd_valid = 1'b0;
    tbl_cmd_table = '0;
    tbl_cmd_op = '0;
    tbl_cmd_index = '0;
    tbl_cmd_data = '0;
    model_reset();

    if (!$value$plusargs("test=%s", test_name)) test_name = "forward";

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    check(!init_done, "init_done high before the sweep");
    while (!init_done) @(posedge clk);
    check(s_learn_ready, "learn input not ready after init");

    case (test_name)
      "forward": test_forward();
      "learn": test_learn();
      "learn_known": test_learn_known();
      "age": test_age();
      "csr": test_csr();
      "race": test_race();
      "storm": test_storm();
      "rate": test_rate();
      "balanced": test_balanced();
      "reset": test_reset();
      "age_held": test_age_held();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    quiesce(20);
    check(taken_q.size() == 0, "headers without results");
    check(results_seen > 0 || test_name == "race", "no results seen");
    $display("%0d headers, %0d results, %0d checks, %0d errors, %0d cycles", headers_taken,
             results_seen, checks, errors, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(1.875 * 1000000);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
