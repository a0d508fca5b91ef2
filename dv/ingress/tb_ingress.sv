`timescale 1ns / 1fs
`include "alk_defs.vh"

module tb_ingress;

  import ingress_model_pkg::*;

  localparam int N = 4;
  localparam int TW = `ALK_TIME_W;
  localparam int HW = `ALK_HDR_W;
  localparam int RW = `ALK_RES_W;
  localparam int TLW = `ALK_TAIL_W;
  localparam int VW = `ALK_VER_W;
  localparam int SW = `ALK_TSREC_W;
  localparam int LW = `ALK_LEN_W;
  localparam int WATCHDOG_NS = 400000;
  // lengths as the interface specification reports them, longer frames as this many bytes
  localparam int REPORTED_LEN_MAX = 65535;

  string test_name;
  int    errors;
  int    frames_per_port;

  // clocks
  logic  clk_core = 1'b0;
  logic [N-1:0] mac_clk = '0;
  real   mac_half[N];

  always #0.9375 clk_core = ~clk_core;

  // resets
  logic                rst_core;
  logic    [    N-1:0] mac_rst;
  wire     [    N-1:0] port_rst_core;
  wire     [    N-1:0] port_rst_mac;

  // MAC side
  logic    [    N-1:0] rx_tvalid;
  wire     [    N-1:0] rx_tready;
  logic    [     63:0] rx_tdata           [          N];
  logic    [      7:0] rx_tkeep           [          N];
  logic    [    N-1:0] rx_tlast;
  logic    [      1:0] rx_tuser           [          N];
  logic    [   TW-1:0] mac_time           [          N];
  logic    [    N-1:0] mac_time_valid;
  logic    [     63:0] mac_sched_ns       [          N];
  logic    [      3:0] mac_epoch          [          N];
  wire     [    N-1:0] evt_runt;
  wire     [    N-1:0] evt_runt_error;

  // configuration
  logic    [     11:0] cfg_default_vid    [          N];
  logic    [      2:0] cfg_default_pcp    [          N];
  logic    [   LW-1:0] cfg_max_len        [          N];
  logic    [ N*24-1:0] cfg_pcp_map;

  // core side
  wire     [    N-1:0] beat_valid;
  wire     [     63:0] beat_data          [          N];
  wire     [      7:0] beat_keep          [          N];
  wire     [    N-1:0] beat_last;
  wire     [    N-1:0] beat_error;
  wire     [    N-1:0] hdr_valid;
  logic    [    N-1:0] hdr_ready;
  wire     [   HW-1:0] hdr_data           [          N];
  wire     [    N-1:0] tail_valid;
  wire     [    N-1:0] tail_ready;
  wire     [N*TLW-1:0] tail_data;
  wire     [    N-1:0] rxts_valid;
  wire     [   SW-1:0] rxts_data          [          N];
  logic                res_valid;
  logic    [   RW-1:0] res_data;
  wire     [    N-1:0] verdict_valid;
  wire     [ N*VW-1:0] verdict_data;
  wire                 learn_valid;
  logic                learn_ready;
  wire     [     63:0] learn_data;
  wire                 init_done;

  // table access
  logic                tbl_cmd_valid;
  logic    [      3:0] tbl_cmd_table;
  logic    [      2:0] tbl_cmd_op;
  logic    [     15:0] tbl_cmd_index;
  logic    [    127:0] tbl_cmd_data;
  wire                 tbl_done;
  wire     [      1:0] tbl_status;
  wire     [     15:0] tbl_index;
  wire     [    127:0] tbl_rdata;

  // scoreboard queues, per port
  rx_frame             beat_q             [          N] [       $];
  rx_frame             hdr_q              [          N] [       $];
  rx_frame             tail_q             [          N] [       $];
  rx_frame             verdict_q          [          N] [       $];
  rx_frame             rxts_q             [          N] [       $];
  bit      [     63:0] learn_q            [          N] [       $];

  // models of the tables
  bit                  sid_valid_m        [   NUM_SETS] [NUM_WAYS];
  bit      [     47:0] sid_da_m           [   NUM_SETS] [NUM_WAYS];
  bit      [     11:0] sid_vid_m          [   NUM_SETS] [NUM_WAYS];
  bit      [      9:0] sid_handle_m       [   NUM_SETS] [NUM_WAYS];
  bit      [     35:0] filter_m           [NUM_FILTERS];
  bit                  blocked_m          [NUM_FILTERS];

  // traffic control
  int                  send_budget        [          N];
  int                  idle_cycles        [          N];
  int                  cur_beat           [          N];
  int                  cur_beats          [          N];
  rx_frame             cur_frame          [          N];
  rx_frame             forced_q           [          N] [       $];
  bit                  allow_long;
  bit                  line_rate;
  bit                  fdb_stalls;
  int                  runt_share;
  bit                  in_core_reset;
  int                  n_core_resets;
  bit                  learn_backpressure;
  int                  stream_share;
  bit      [     47:0] stream_da          [          N] [       $];
  bit      [     11:0] stream_vid         [          N] [       $];
  int                  next_id;

  // statistics
  int n_frames, n_ptp, n_udp_ptp, n_runt, n_long, n_err, n_two_tags, n_prio_tag, n_short;
  int n_sdu, n_blocked, n_applied, n_learn, n_learn_dropped, n_aborts, n_rxts, n_verdicts;
  int n_fdb_drop, n_beyond_2047, n_saturated, n_stag;
  int runts_expected[N];
  int runts_seen[N];
  int runt_errors_expected[N];
  int runt_errors_seen[N];
  int worst_ready_gap;
  int n_first_access;
  int n_access_due;
  int max_hdr_fill, max_tail_fill;
  int verdict_run, max_verdict_run;

  // verdicts in consecutive cycles show the join rate, reported only
  always @(posedge clk_core) begin
    if (|verdict_valid) begin
      verdict_run++;
      if (verdict_run > max_verdict_run) max_verdict_run = verdict_run;
    end else begin
      verdict_run = 0;
    end
  end

  // units under test
  genvar gp;
  generate
    for (gp = 0; gp < N; gp++) begin : g_port
      alk_port_reset u_port_reset (
          .clk_core     (clk_core),
          .rst_core     (rst_core),
          .mac_clk      (mac_clk[gp]),
          .mac_rst      (mac_rst[gp]),
          .port_rst_core(port_rst_core[gp]),
          .port_rst_mac (port_rst_mac[gp])
      );

      alk_port_rx u_port_rx (
          .clk_core       (clk_core),
          .rst_core       (rst_core),
          .port_rst_core  (port_rst_core[gp]),
          .mac_clk        (mac_clk[gp]),
          .port_rst_mac   (port_rst_mac[gp]),
          .mac_reset_busy (port_rst_mac[gp]),
          .mac_time       (mac_time[gp]),
          .mac_time_valid (mac_time_valid[gp]),
          .mac_sched_ns   (mac_sched_ns[gp]),
          .mac_epoch      (mac_epoch[gp]),
          .core_ready     (init_done),
          .s_rx_tvalid    (rx_tvalid[gp]),
          .s_rx_tready    (rx_tready[gp]),
          .s_rx_tdata     (rx_tdata[gp]),
          .s_rx_tkeep     (rx_tkeep[gp]),
          .s_rx_tlast     (rx_tlast[gp]),
          .s_rx_tuser     (rx_tuser[gp]),
          .cfg_default_vid(cfg_default_vid[gp]),
          .cfg_default_pcp(cfg_default_pcp[gp]),
          .cfg_max_len    (cfg_max_len[gp]),
          .m_beat_valid   (beat_valid[gp]),
          .m_beat_data    (beat_data[gp]),
          .m_beat_keep    (beat_keep[gp]),
          .m_beat_last    (beat_last[gp]),
          .m_beat_error   (beat_error[gp]),
          .m_hdr_valid    (hdr_valid[gp]),
          .m_hdr_ready    (hdr_ready[gp]),
          .m_hdr_data     (hdr_data[gp]),
          .m_tail_valid   (tail_valid[gp]),
          .m_tail_ready   (tail_ready[gp]),
          .m_tail_data    (tail_data[gp*TLW+:TLW]),
          .m_rxts_valid   (rxts_valid[gp]),
          .m_rxts_data    (rxts_data[gp]),
          .evt_runt       (evt_runt[gp]),
          .evt_runt_error (evt_runt_error[gp])
      );
    end
  endgenerate

  alk_psfp #(
      .NUM_PORTS(N)
  ) u_psfp (
      .clk            (clk_core),
      .rst            (rst_core),
      .s_res_valid    (res_valid),
      .s_res_data     (res_data),
      .s_tail_valid   (tail_valid),
      .s_tail_ready   (tail_ready),
      .s_tail_data    (tail_data),
      .m_verdict_valid(verdict_valid),
      .m_verdict_data (verdict_data),
      .m_learn_valid  (learn_valid),
      .m_learn_ready  (learn_ready),
      .m_learn_data   (learn_data),
      .cfg_pcp_map    (cfg_pcp_map),
      .tbl_cmd_valid  (tbl_cmd_valid),
      .tbl_cmd_table  (tbl_cmd_table),
      .tbl_cmd_op     (tbl_cmd_op),
      .tbl_cmd_index  (tbl_cmd_index),
      .tbl_cmd_data   (tbl_cmd_data),
      .tbl_done       (tbl_done),
      .tbl_status     (tbl_status),
      .tbl_index      (tbl_index),
      .tbl_rdata      (tbl_rdata),
      .init_done      (init_done),
      .sched_now      (64'd0),
      .step_pending   (1'b0),
      .step_at        (64'd0),
      .step_apply     (1'b0),
      .step_offset    (64'd0),
      .sched_epoch    (4'd0),
      .step_epoch     (4'd0),
      .commit_valid   (1'b0),
      .commit_mask    ('0),
      .commit_time    (64'd0),
      .calc_req_valid (),
      .calc_req_ready (1'b0),
      .calc_req_base  (),
      .calc_req_cycle (),
      .calc_req_now   (),
      .calc_resp_valid(1'b0),
      .calc_resp_future(1'b0),
      .calc_resp_start(64'd0),
      .sch_pending    (),
      .evt_change_error(),
      .pst_valid      (),
      .pst_data       (),
      .psfp_evt_blocked()
  );

  function automatic void fail(string msg);
    $error("%s", msg);
    errors++;
  endfunction

  function automatic bit [2:0] class_of(int port, bit [2:0] pcp);
    return cfg_pcp_map[(port*8+pcp)*3+:3];
  endfunction

  // frame generation
  function automatic void put16(ref byte unsigned q[$], input bit [15:0] v);
    q.push_back(v[15:8]);
    q.push_back(v[7:0]);
  endfunction

  function automatic bit [11:0] pick_vid();
    int r;
    r = $urandom_range(99);
    if (r < 6) return 12'd0;
    if (r < 9) return 12'd13;
    if (r < 11) return 12'd14;
    if (r < 14) return 12'd15;
    return 12'($urandom_range(4094, 16));
  endfunction

  function automatic rx_frame make_frame(int port);
    rx_frame f;
    byte unsigned q[$];
    int r;
    int len;
    int ntags;
    int kind;
    int ihl;
    bit [47:0] da;
    bit [47:0] sa;
    bit [11:0] vid;
    bit use_stream;
    int s;

    f = new();
    f.port = port;
    f.id = next_id++;
    f.express = $urandom_range(1);
    f.mac_err = ($urandom_range(99) < 4);

    // addresses and tags
    use_stream = stream_da[port].size() > 0 && $urandom_range(99) < stream_share;
    s = use_stream ? $urandom_range(stream_da[port].size() - 1) : 0;
    da = use_stream ? stream_da[port][s] : {$urandom_range(7) == 0 ? 8'h01 : 8'h02, 24'h0,
                                            8'($urandom_range(255)), 8'($urandom_range(7))};
    sa = {8'($urandom_range(1) ? 8'h00 : 8'h01), 8'h11, 32'($urandom)};
    vid = use_stream ? stream_vid[port][s] : pick_vid();
    r = $urandom_range(99);
    ntags = (r < 40) ? 0 : ((r < 80) ? 1 : 2);
    if (use_stream && vid == cfg_default_vid[port] && $urandom_range(1)) ntags = 0;
    if (use_stream && vid != cfg_default_vid[port] && ntags == 0) ntags = 1;
    for (int i = 5; i >= 0; i--) q.push_back(da[8*i+:8]);
    for (int i = 5; i >= 0; i--) q.push_back(sa[8*i+:8]);
    if (ntags > 0) begin
      put16(q, ($urandom_range(3) == 0) ? 16'h88A8 : 16'h8100);
      put16(q, {3'($urandom_range(7)), 1'($urandom_range(1)), vid});
    end
    if (ntags > 1) begin
      put16(q, ($urandom_range(4) == 0) ? 16'h88A8 : 16'h8100);
      put16(q, {4'h0, 12'($urandom_range(4095))});
    end

    // payload
    kind = $urandom_range(99);
    if (kind < 25) begin
      put16(q, 16'h88F7);
      q.push_back({
                  4'($urandom_range(15)),
                  ($urandom_range(2) == 0) ? 4'($urandom_range(15)) : 4'($urandom_range(3))
                  });
      for (int i = 1; i < 30; i++) q.push_back(8'($urandom));
      put16(q, 16'($urandom));
    end else if (kind < 50) begin
      ihl = $urandom_range(7, 5);
      put16(q, 16'h0800);
      q.push_back({4'h4, 4'(ihl)});
      for (int i = 1; i < 6; i++) q.push_back(8'($urandom));
      put16(q, ($urandom_range(9) == 0) ? 16'h2001 : {3'($urandom_range(2)), 13'h0});
      q.push_back(8'd64);
      q.push_back(($urandom_range(9) == 0) ? 8'd6 : 8'd17);
      for (int i = 10; i < 4 * ihl; i++) q.push_back(8'($urandom));
      put16(q, 16'($urandom));
      put16(q, ($urandom_range(3) == 0) ? 16'd320 : 16'd319);
      put16(q, 16'($urandom));
      put16(q, 16'($urandom));
      q.push_back({4'($urandom_range(15)), 4'($urandom_range(15))});
      for (int i = 1; i < 30; i++) q.push_back(8'($urandom));
      put16(q, 16'($urandom));
    end else begin
      put16(q, 16'($urandom_range(99) < 10 ? 16'h0800 : 16'h86DD));
    end

    // length
    r = $urandom_range(99);
    if (line_rate) r = (r < 10) ? r : 99;
    if (line_rate && r == 99) len = $urandom_range(72, 64);
    else if (r < 5) len = $urandom_range(63, 1);
    else if (r < 7) len = 64;
    else if (allow_long && r < 10) len = cfg_max_len[port] + $urandom_range(1);
    else if (allow_long && r < 13) len = cfg_max_len[port] + $urandom_range(80, 2);
    else if (allow_long && r < 14 && cfg_max_len[port] > 1990) len = $urandom_range(2100, 2040);
    else if (r < 22) len = $urandom_range(1000, 257);
    else len = $urandom_range(256, 65);
    if (!allow_long && len > cfg_max_len[port]) len = cfg_max_len[port];
    if ($urandom_range(99) < runt_share) len = $urandom_range(63, 1);
    while (q.size() < len) q.push_back(8'($urandom));
    f.b = new[len];
    foreach (f.b[i]) f.b[i] = q[i];
    return f;
  endfunction

  // MAC side drivers and per-port time
  generate
    for (gp = 0; gp < N; gp++) begin : g_mac
      initial begin
        int ppm;
        ppm = $urandom_range(200) - 100;
        mac_half[gp] = 3.2 * (1.0 + ppm * 1.0e-6);
        #($urandom_range(6400) * 1.0e-3);
        forever #(mac_half[gp]) mac_clk[gp] = ~mac_clk[gp];
      end

      always @(posedge mac_clk[gp]) begin
        mac_time[gp] <= mac_time[gp] + 80'd6;
        begin
          automatic logic [63:0] next_ns = mac_sched_ns[gp] + 64'd6 + 64'($urandom_range(1));
          // a new epoch every 4,096 ns, so the stamp's epoch is seen to cross with its time
          if (next_ns[12] != mac_sched_ns[gp][12]) mac_epoch[gp] <= mac_epoch[gp] + 4'd1;
          mac_sched_ns[gp] <= next_ns;
        end
      end

      // ready must return within a bound once every reset behind the port has ended
      int ready_wait;

      always @(negedge mac_clk[gp]) begin
        if (mac_rst[gp] || rst_core || !init_done) begin
          ready_wait = 0;
        end else if (ready_wait >= 0) begin
          if (rx_tready[gp]) begin
            if (ready_wait > worst_ready_gap) worst_ready_gap = ready_wait;
            ready_wait = -1;
          end else begin
            ready_wait++;
            if (ready_wait == 24) fail($sformatf("port %0d not ready 24 cycles after reset", gp));
          end
        end
      end

      always @(posedge clk_core) begin
        if (!rst_core) begin
          if (g_port[gp].u_port_rx.hdr_fifo_count > max_hdr_fill)
            max_hdr_fill = g_port[gp].u_port_rx.hdr_fifo_count;
          if (g_port[gp].u_port_rx.tail_fifo_count > max_tail_fill)
            max_tail_fill = g_port[gp].u_port_rx.tail_fifo_count;
        end
      end

      // the first beat offered during a reset goes in the first cycle that ready is back, and
      // nothing goes in while the sweeps run
      bit waiting_access;
      int init_low;

      always @(posedge mac_clk[gp]) begin
        if (mac_rst[gp] || rst_core || !init_done) begin
          waiting_access = 1;
        end else if (waiting_access && rx_tready[gp]) begin
          waiting_access = 0;
          if (rx_tvalid[gp]) n_first_access++;
        end
        init_low = init_done ? 0 : init_low + 1;
        if (init_low >= 3 && rx_tready[gp])
          fail($sformatf("port %0d ready before the init sweep ended", gp));
      end

      // no handshake may happen while the port is in reset
      always @(posedge mac_clk[gp]) begin
        if (port_rst_mac[gp] && rx_tready[gp]) fail($sformatf("port %0d ready in reset", gp));
      end

      initial begin
        rx_frame f;
        int beats;
        int k;
        int gap;
        bit [63:0] word;
        bit [7:0] keep;
        rx_tvalid[gp] = 1'b0;
        rx_tlast[gp] = 1'b0;
        rx_tdata[gp] = '0;
        rx_tkeep[gp] = '0;
        rx_tuser[gp] = '0;
        mac_time[gp] = {48'(gp), 32'd1000};
        mac_sched_ns[gp] = {$urandom, $urandom};
        mac_epoch[gp] = 4'(5 * gp);
        idle_cycles[gp] = 0;
        cur_beat[gp] = 0;
        cur_beats[gp] = 0;
        forever begin
          @(negedge mac_clk[gp]);
          if (mac_rst[gp]) begin
            idle_cycles[gp] = 0;
            continue;
          end
          if (send_budget[gp] == 0) begin
            idle_cycles[gp]++;
            continue;
          end
          send_budget[gp]--;
          f = (forced_q[gp].size() > 0) ? forced_q[gp].pop_front() : make_frame(gp);
          beats = (f.b.size() + 7) / 8;
          cur_beats[gp] = beats;
          cur_frame[gp] = f;
          k = 0;
          while (k < beats) begin
            // A MAC cannot hold a frame, so it loses the rest of one it cannot deliver. Ready only
            // drops in mid-frame with a reset.
            if (mac_rst[gp] || (k > 0 && rx_tready[gp] !== 1'b1)) begin
              f.aborted = 1;
              break;
            end
            word = '0;
            keep = '0;
            for (int j = 0; j < 8; j++) begin
              if (8 * k + j < f.b.size()) begin
                word[8*j+:8] = f.b[8*k+j];
                keep[j] = 1'b1;
              end
            end
            rx_tvalid[gp] = 1'b1;
            rx_tdata[gp] = word;
            rx_tkeep[gp] = keep;
            rx_tlast[gp] = (k == beats - 1);
            // only the marker of the first beat counts
            rx_tuser[gp] = {
              (k == 0) ? f.express : 1'($urandom_range(1)), (k == beats - 1) && f.mac_err
            };
            idle_cycles[gp] = 0;
            if (rx_tready[gp] === 1'b1) begin
              if (k == 0) begin
                f.ts  = mac_time[gp];
                f.tsns = mac_sched_ns[gp];
                f.epoch = mac_epoch[gp];
                f.tsv = mac_time_valid[gp];
                accept_frame(f);
              end
              f.accepted_beats = k + 1;
              k++;
              cur_beat[gp] = k;
            end
            @(negedge mac_clk[gp]);
          end
          rx_tvalid[gp] = 1'b0;
          rx_tlast[gp]  = 1'b0;
          cur_beat[gp]  = 0;
          cur_beats[gp] = 0;
          if (f.aborted) continue;
          gap = 1 + ((!line_rate && $urandom_range(3) == 0) ? $urandom_range(6) : 0);
          repeat (gap) begin
            @(negedge mac_clk[gp]);
            idle_cycles[gp]++;
          end
        end
      end
    end
  endgenerate

  // a frame whose first beat was taken enters every expectation queue of its port
  function automatic void accept_frame(rx_frame f);
    parsed_t r;
    int p;
    p = f.port;
    // a runt leaves no header, tail or verdict; one cut before byte 64 is marked at its end
    f.runt = f.b.size() < 64;
    beat_q[p].push_back(f);
    hdr_q[p].push_back(f);
    tail_q[p].push_back(f);
    verdict_q[p].push_back(f);
    r = parse(f.b, f.b.size(), cfg_default_vid[p], cfg_default_pcp[p]);
    if (r.ptp && !f.mac_err && f.b.size() >= 64 && f.b.size() <= cfg_max_len[p] && f.tsv)
      rxts_q[p].push_back(f);
  endfunction

  // frames that ended as runts are passed over in the header, tail and verdict queues
  function automatic void skip_runts(ref rx_frame q[$]);
    while (q.size() > 0 && q[0].runt) void'(q.pop_front());
  endfunction

  always @(posedge clk_core) begin
    if (!rst_core) begin
      for (int p = 0; p < N; p++) begin
        if (evt_runt[p]) runts_seen[p]++;
        if (evt_runt[p] && evt_runt_error[p]) runt_errors_seen[p]++;
      end
    end
  end

  // stand-in fdb: one header per cycle with random back-pressure, results in order after a delay
  bit     [RW-1:0] res_line     [$];
  longint          res_due      [$];
  longint          cycle;
  longint          last_due;
  int              rr;
  int              stall_cycles;

  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    if (rst_core) begin
      hdr_ready <= '0;
      res_valid <= 1'b0;
      rr = 0;
    end else begin
      for (int p = 0; p < N; p++) begin
        if (hdr_valid[p] && hdr_ready[p]) take_header(p, hdr_data[p]);
      end
      if (res_due.size() > 0 && res_due[0] <= cycle) begin
        res_valid <= 1'b1;
        res_data  <= res_line.pop_front();
        void'(res_due.pop_front());
      end else begin
        res_valid <= 1'b0;
      end
      hdr_ready <= '0;
      if (fdb_stalls && stall_cycles == 0 && $urandom_range(999) == 0)
        stall_cycles = $urandom_range(120, 20);
      if (stall_cycles > 0) stall_cycles--;
      else if ($urandom_range(99) < 75) begin
        for (int i = 0; i < N; i++) begin
          int p;
          p = (rr + i) % N;
          if (hdr_valid[p]) begin
            hdr_ready[p] <= 1'b1;
            rr = (p + 1) % N;
            break;
          end
        end
      end
    end
  end

  task automatic take_header(int p, bit [HW-1:0] h);
    rx_frame f;
    parsed_t r;
    lookup_t l;
    bit [RW-1:0] res;
    longint due;
    int avail;
    skip_runts(hdr_q[p]);
    if (hdr_q[p].size() == 0) begin
      fail($sformatf("port %0d: header with no frame", p));
      return;
    end
    f = hdr_q[p].pop_front();
    avail = f.aborted ? 8 * f.accepted_beats : f.b.size();
    r = parse(f.b, avail, cfg_default_vid[p], cfg_default_pcp[p]);
    f.hdr_short = h[`ALK_HDR_SHORT];
    f.hdr_checked = 1;
    if (h[`ALK_HDR_TS] !== f.ts)
      fail($sformatf("port %0d frame %0d: ts %h, expected %h", p, f.id, h[`ALK_HDR_TS], f.ts));
    if (h[`ALK_HDR_TSNS] !== f.tsns)
      fail($sformatf("port %0d frame %0d: schedule time %h, expected %h", p, f.id,
                     h[`ALK_HDR_TSNS], f.tsns));
    if (h[`ALK_HDR_EPOCH] !== f.epoch)
      fail($sformatf("port %0d frame %0d: epoch %0d, expected %0d", p, f.id, h[`ALK_HDR_EPOCH],
                     f.epoch));
    if (h[`ALK_HDR_EXPRESS] !== f.express) fail($sformatf("port %0d frame %0d: express", p, f.id));
    if (f.aborted && h[`ALK_HDR_SHORT]) begin
      // the frame may have been cut before its header was complete
    end else if (h[`ALK_HDR_SHORT] !== !r.complete) begin
      fail($sformatf(
           "port %0d frame %0d: short %0b, expected %0b", p, f.id, h[`ALK_HDR_SHORT], !r.complete));
    end else if (r.complete) begin
      if (h[`ALK_HDR_DA] !== r.da)
        fail($sformatf("port %0d frame %0d: da %h, expected %h", p, f.id, h[`ALK_HDR_DA], r.da));
      if (h[`ALK_HDR_SA] !== r.sa)
        fail($sformatf("port %0d frame %0d: sa %h, expected %h", p, f.id, h[`ALK_HDR_SA], r.sa));
      if (h[`ALK_HDR_VID] !== r.vid)
        fail($sformatf("port %0d frame %0d: vid %0d, expected %0d", p, f.id, h[`ALK_HDR_VID], r.vid
             ));
      if (h[`ALK_HDR_PCP] !== r.pcp)
        fail($sformatf("port %0d frame %0d: pcp %0d, expected %0d", p, f.id, h[`ALK_HDR_PCP], r.pcp
             ));
      if (h[`ALK_HDR_DEI] !== r.dei) fail($sformatf("port %0d frame %0d: dei", p, f.id));
      if (h[`ALK_HDR_TAGGED] !== r.has_tag) fail($sformatf("port %0d frame %0d: has_tag", p, f.id));
      if (h[`ALK_HDR_ETYPE] !== r.etype)
        fail($sformatf(
             "port %0d frame %0d: etype %h, expected %h", p, f.id, h[`ALK_HDR_ETYPE], r.etype));
    end
    if (h[`ALK_HDR_SHORT]) n_short++;

    // the stand-in answers from the header it received
    l = lookup_rule(p, N, h[`ALK_HDR_DA], h[`ALK_HDR_SA], h[`ALK_HDR_VID]);
    res = '0;
    res[`ALK_RES_PORT] = p;
    res[`ALK_RES_DROP] = l.drop;
    res[`ALK_RES_REASON] = l.reason;
    res[`ALK_RES_MASK] = l.mask;
    res[`ALK_RES_LEARN] = l.learn;
    res[`ALK_RES_DA] = h[`ALK_HDR_DA];
    res[`ALK_RES_SA] = h[`ALK_HDR_SA];
    res[`ALK_RES_VID] = h[`ALK_HDR_VID];
    res[`ALK_RES_PCP] = h[`ALK_HDR_PCP];
    res[`ALK_RES_DEI] = h[`ALK_HDR_DEI];
    res[`ALK_RES_EXPRESS] = h[`ALK_HDR_EXPRESS];
    res[`ALK_RES_TS] = h[`ALK_HDR_TS];
    res[`ALK_RES_TSNS] = h[`ALK_HDR_TSNS];
    res[`ALK_RES_EPOCH] = h[`ALK_HDR_EPOCH];
    due = cycle + 2 + $urandom_range(5);
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    res_line.push_back(res);
    res_due.push_back(due);
  endtask

  // beat stream
  beat_t seen_beats[N][$];

  task automatic check_frame_beats(int p);
    rx_frame f;
    beat_t   want[$];
    if (beat_q[p].size() == 0) begin
      fail($sformatf("port %0d: frame with nothing sent", p));
      return;
    end
    f = beat_q[p].pop_front();
    if (f.aborted) begin
      int data_beats;
      data_beats = seen_beats[p].size() - 1;
      if (data_beats > f.accepted_beats || data_beats < 1)
        fail($sformatf(
             "port %0d frame %0d: %0d beats of an aborted frame, %0d accepted",
             p,
             f.id,
             data_beats,
             f.accepted_beats
             ));
      for (int k = 0; k < data_beats; k++) begin
        bit [63:0] d;
        for (int j = 0; j < 8; j++) d[8*j+:8] = f.b[8*k+j];
        if (seen_beats[p][k].data !== d || seen_beats[p][k].keep !== 8'hff || seen_beats[p][k].last)
          fail($sformatf("port %0d frame %0d: aborted beat %0d differs", p, f.id, k));
      end
      if (!seen_beats[p][data_beats].error || seen_beats[p][data_beats].keep !== 8'h00)
        fail($sformatf(
             "port %0d frame %0d: aborted frame not closed by an errored empty beat", p, f.id));
      f.seen_bytes = 8 * data_beats;
      if (f.seen_bytes < 64) begin
        f.runt = 1;
        runts_expected[p]++;
        runt_errors_expected[p]++;
      end
      return;
    end
    if (f.runt) runts_expected[p]++;
    if (f.runt && f.mac_err) runt_errors_expected[p]++;
    expect_beats(f.b, f.mac_err, cfg_max_len[p], want);
    if (want.size() != seen_beats[p].size()) begin
      fail($sformatf(
           "port %0d frame %0d (len %0d): %0d beats, expected %0d",
           p,
           f.id,
           f.b.size(),
           seen_beats[p].size(),
           want.size()
           ));
      return;
    end
    foreach (want[k]) begin
      if (want[k].last !== seen_beats[p][k].last || want[k].error !== seen_beats[p][k].error)
        fail($sformatf(
             "port %0d frame %0d beat %0d: last %0b error %0b, expected %0b %0b",
             p,
             f.id,
             k,
             seen_beats[p][k].last,
             seen_beats[p][k].error,
             want[k].last,
             want[k].error
             ));
      if (!want[k].closing && (want[k].keep !== seen_beats[p][k].keep || want[k].data !== seen_beats[p][k].data))
        fail($sformatf("port %0d frame %0d beat %0d: data differs", p, f.id, k));
    end
  endtask

  function automatic int reported_len(int len);
    return (len > REPORTED_LEN_MAX) ? REPORTED_LEN_MAX : len;
  endfunction

  // tail reports, as psfp takes them
  task automatic check_tail(int p, bit [TLW-1:0] t);
    rx_frame f;
    parsed_t r;
    int len;
    bit runt;
    bit long_frame;
    skip_runts(tail_q[p]);
    if (tail_q[p].size() == 0) begin
      fail($sformatf("port %0d: tail with no frame", p));
      return;
    end
    f = tail_q[p].pop_front();
    len = f.aborted ? f.seen_bytes : f.b.size();
    r = parse(f.b, len, cfg_default_vid[p], cfg_default_pcp[p]);
    runt = len < 64;
    long_frame = len > cfg_max_len[p];
    if (t[`ALK_TAIL_LEN] !== reported_len(len))
      fail($sformatf(
           "port %0d frame %0d: tail len %0d, expected %0d", p, f.id, t[`ALK_TAIL_LEN],
           reported_len(len)));
    if (t[`ALK_TAIL_ERR] !== (f.mac_err || f.aborted))
      fail($sformatf("port %0d frame %0d: tail err", p, f.id));
    if (t[`ALK_TAIL_RUNT] !== runt) fail($sformatf("port %0d frame %0d: tail runt", p, f.id));
    if (t[`ALK_TAIL_LONG] !== long_frame) fail($sformatf("port %0d frame %0d: tail long", p, f.id));
    if (t[`ALK_TAIL_PTP] !== r.ptp)
      fail($sformatf(
           "port %0d frame %0d: tail ptp %0b, expected %0b", p, f.id, t[`ALK_TAIL_PTP], r.ptp));
    if (r.ptp && (t[`ALK_TAIL_MSGTYPE] !== r.msgtype || t[`ALK_TAIL_SEQID] !== r.seqid))
      fail($sformatf(
           "port %0d frame %0d: ptp fields %0d %h, expected %0d %h",
           p,
           f.id,
           t[`ALK_TAIL_MSGTYPE],
           t[`ALK_TAIL_SEQID],
           r.msgtype,
           r.seqid
           ));
    n_frames++;
    if (r.ptp) n_ptp++;
    if (r.ptp && r.etype == 16'h0800) n_udp_ptp++;
    if (long_frame) n_long++;
    if (len > 2047) n_beyond_2047++;
    if (len > REPORTED_LEN_MAX) n_saturated++;
    if (f.mac_err) n_err++;
    if (r.complete && get16(f.b, len, 16) == 16'h8100 && r.has_tag) n_two_tags++;
    if (r.complete && get16(f.b, len, 12) == 16'h88A8) n_stag++;
    if (r.complete && r.has_tag && get16(f.b, len, 14) % 4096 == 0) n_prio_tag++;
  endtask

  // psfp model at verdict time
  task automatic check_verdict(int p, bit [VW-1:0] v);
    rx_frame f;
    parsed_t r;
    lookup_t l;
    int len;
    bit err;
    bit runt;
    bit long_frame;
    bit hit;
    int handle;
    bit apply;
    bit blocked;
    bit sdu_over;
    bit [3:0] reason;
    bit [35:0] flt;
    int set;
    skip_runts(verdict_q[p]);
    if (verdict_q[p].size() == 0) begin
      fail($sformatf("port %0d: verdict with no frame", p));
      return;
    end
    f = verdict_q[p].pop_front();
    len = f.aborted ? f.seen_bytes : f.b.size();
    r = parse(f.b, len, cfg_default_vid[p], cfg_default_pcp[p]);
    err = f.mac_err || f.aborted;
    runt = len < 64;
    long_frame = len > cfg_max_len[p];
    l = lookup_rule(p, N, r.da, r.sa, r.vid);
    hit = 0;
    handle = 0;
    set = sid_hash(r.da, r.vid);
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (sid_valid_m[set][w] && sid_da_m[set][w] == r.da && sid_vid_m[set][w] == r.vid) begin
        hit = 1;
        handle = sid_handle_m[set][w];
      end
    end
    flt = filter_m[handle];
    apply = r.complete && hit && flt[`ALK_SFE_VALID] && (!flt[`ALK_SFE_PRIO_EN] || flt[`ALK_SFE_PRIO] == r.pcp);
    blocked = apply && blocked_m[handle];
    sdu_over = apply && flt[`ALK_SFE_SDU] != 0 && len > flt[`ALK_SFE_SDU];
    if (err) reason = `ALK_DROP_RX_ERR;
    else if (runt) reason = `ALK_DROP_RUNT;
    else if (long_frame) reason = `ALK_DROP_TOO_LONG;
    else if (l.drop) reason = l.reason;
    else if (blocked) reason = `ALK_DROP_BLOCKED;
    else if (sdu_over) reason = `ALK_DROP_SDU;
    else reason = `ALK_DROP_NONE;
    if (apply && flt[`ALK_SFE_BLOCK_EN] && sdu_over && !(err || runt || long_frame))
      blocked_m[handle] = 1;
    if (apply) n_applied++;
    if (reason == `ALK_DROP_SDU) n_sdu++;
    if (reason == `ALK_DROP_BLOCKED) n_blocked++;
    if (l.drop && reason == l.reason) n_fdb_drop++;
    n_verdicts++;

    if (v[`ALK_VER_DROP] !== (reason != 0) || v[`ALK_VER_REASON] !== reason)
      fail($sformatf(
           "port %0d frame %0d: verdict drop %0b reason %0d, expected reason %0d",
           p,
           f.id,
           v[`ALK_VER_DROP],
           v[`ALK_VER_REASON],
           reason
           ));
    if (v[`ALK_VER_LEN] !== reported_len(len))
      fail($sformatf(
           "port %0d frame %0d: verdict len %0d, expected %0d", p, f.id, v[`ALK_VER_LEN],
           reported_len(len)));
    if (v[`ALK_VER_PTP] !== r.ptp) fail($sformatf("port %0d frame %0d: verdict ptp", p, f.id));
    if (r.complete && !f.hdr_short) begin
      if (v[`ALK_VER_CLASS] !== class_of(p, r.pcp))
        fail($sformatf(
             "port %0d frame %0d: class %0d, expected %0d",
             p,
             f.id,
             v[`ALK_VER_CLASS],
             class_of(
                 p, r.pcp
             )
             ));
      if (v[`ALK_VER_DE] !== r.dei) fail($sformatf("port %0d frame %0d: de", p, f.id));
      if (v[`ALK_VER_MASK] !== l.mask)
        fail($sformatf("port %0d frame %0d: mask %h, expected %h", p, f.id, v[`ALK_VER_MASK], l.mask
             ));
    end
    if (reason == `ALK_DROP_NONE && l.learn) learn_q[p].push_back({4'(p), r.vid, r.sa});
  endtask

  task automatic check_learn(bit [63:0] d);
    int p;
    bit found;
    p = d[`ALK_LEARN_PORT];
    found = 0;
    while (learn_q[p].size() > 0) begin
      bit [63:0] x;
      x = learn_q[p].pop_front();
      if (x == d) begin
        found = 1;
        break;
      end
      if (!learn_backpressure) fail($sformatf("port %0d: learn %h missing", p, x));
      n_learn_dropped++;
    end
    if (!found) fail($sformatf("port %0d: unexpected learn %h", p, d));
    n_learn++;
  endtask

  task automatic check_rxts(int p, bit [SW-1:0] d);
    rx_frame f;
    parsed_t r;
    while (rxts_q[p].size() > 0 && rxts_q[p][0].aborted) void'(rxts_q[p].pop_front());
    if (rxts_q[p].size() == 0) begin
      fail($sformatf("port %0d: unexpected rx time stamp", p));
      return;
    end
    f = rxts_q[p].pop_front();
    r = parse(f.b, f.b.size(), cfg_default_vid[p], cfg_default_pcp[p]);
    if (d[`ALK_TSREC_TIME] !== f.ts || d[`ALK_TSREC_MSGTYPE] !== r.msgtype || d[`ALK_TSREC_SEQID] !== r.seqid)
      fail($sformatf(
           "port %0d frame %0d: rx time stamp %h, expected %h %h %h",
           p,
           f.id,
           d,
           f.ts,
           r.msgtype,
           r.seqid
           ));
    n_rxts++;
  endtask

  // core-side monitors
  always @(posedge clk_core) begin
    if (!rst_core) begin
      for (int p = 0; p < N; p++) begin
        if (beat_valid[p]) begin
          beat_t x;
          x = '{
              data: beat_data[p],
              keep: beat_keep[p],
              last: beat_last[p],
              error: beat_error[p],
              closing: 0
          };
          seen_beats[p].push_back(x);
          if (beat_last[p]) begin
            check_frame_beats(p);
            seen_beats[p].delete();
          end
        end
      end
      for (int p = 0; p < N; p++) begin
        if (tail_valid[p] && tail_ready[p]) check_tail(p, tail_data[p*TLW+:TLW]);
      end
      for (int p = 0; p < N; p++) begin
        if (verdict_valid[p]) check_verdict(p, verdict_data[p*VW+:VW]);
      end
      if (learn_valid && learn_ready) check_learn(learn_data);
      for (int p = 0; p < N; p++) begin
        if (rxts_valid[p]) check_rxts(p, rxts_data[p]);
      end
      learn_ready <= learn_backpressure ? ($urandom_range(99) < 10) : 1'b1;
    end
  end

  // table access
  logic tbl_outstanding;
  int   tbl_dones;

  always @(posedge clk_core) begin
    if (!rst_core && tbl_done) begin
      tbl_dones++;
      if (!tbl_outstanding) fail("table answer with no command");
    end
  end

  task automatic tbl_cmd(input bit [3:0] table_id, input bit [2:0] op, input bit [15:0] index,
                         input bit [127:0] data, output bit [1:0] status,
                         output bit [15:0] index_out, output bit [127:0] rdata,
                         input bit issue_now = 0);
    int waited;
    if (!issue_now) @(posedge clk_core);
    tbl_cmd_valid <= 1'b1;
    tbl_cmd_table <= table_id;
    tbl_cmd_op <= op;
    tbl_cmd_index <= index;
    tbl_cmd_data <= data;
    tbl_outstanding = 1;
    @(posedge clk_core);
    tbl_cmd_valid <= 1'b0;
    waited = 0;
    while (!tbl_done) begin
      @(posedge clk_core);
      waited++;
      if (waited > 2000) begin
        fail("table command never answered");
        break;
      end
    end
    status = tbl_status;
    index_out = tbl_index;
    rdata = tbl_rdata;
    @(posedge clk_core);
    tbl_outstanding = 0;
    repeat (2) @(posedge clk_core);
  endtask

  function automatic bit [127:0] side_data(bit [47:0] da, bit [11:0] vid, bit [9:0] handle,
                                           bit valid);
    bit [127:0] d;
    d = '0;
    d[`ALK_SIDE_DA] = da;
    d[`ALK_SIDE_VID] = vid;
    d[`ALK_SIDE_HANDLE] = handle;
    d[`ALK_SIDE_VALID] = valid;
    return d;
  endfunction

  // model of one stream identification command, checked against the answer
  task automatic sid_op_now(input bit [2:0] op, input bit [47:0] da, input bit [11:0] vid);
    sid_op(op, da, vid, 0, 0, 1);
  endtask

  task automatic sid_op(input bit [2:0] op, input bit [47:0] da, input bit [11:0] vid,
                        input bit [9:0] handle, input int index = 0, input bit issue_now = 0);
    bit [1:0] st;
    bit [15:0] idx;
    bit [127:0] rd;
    bit [1:0] want_st;
    int want_idx;
    bit [127:0] want_rd;
    int set;
    int way;
    int hit_way;
    int free_way;
    set = (op == `ALK_TBL_OP_READ || op == `ALK_TBL_OP_WRITE) ? index / 4 : sid_hash(da, vid);
    hit_way = -1;
    free_way = -1;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (sid_valid_m[set][w] && sid_da_m[set][w] == da && sid_vid_m[set][w] == vid) hit_way = w;
      if (!sid_valid_m[set][w]) free_way = w;
    end
    tbl_cmd(`ALK_TBL_STREAM_ID, op, 16'(index), side_data(da, vid, handle, 1'b1), st, idx, rd,
            issue_now);
    want_rd  = '0;
    want_idx = -1;
    case (op)
      `ALK_TBL_OP_READ: begin
        way = index % 4;
        want_st = `ALK_TBL_ST_OK;
        want_idx = index;
        want_rd = side_data(sid_da_m[set][way], sid_vid_m[set][way], sid_handle_m[set][way],
                            sid_valid_m[set][way]);
      end
      `ALK_TBL_OP_WRITE: begin
        way = index % 4;
        want_st = `ALK_TBL_ST_OK;
        want_idx = index;
        want_rd = side_data(da, vid, handle, 1'b1);
        sid_valid_m[set][way] = 1;
        sid_da_m[set][way] = da;
        sid_vid_m[set][way] = vid;
        sid_handle_m[set][way] = handle;
      end
      `ALK_TBL_OP_LOOKUP: begin
        want_st = (hit_way >= 0) ? `ALK_TBL_ST_OK : `ALK_TBL_ST_NOTFOUND;
        if (hit_way >= 0) begin
          want_idx = set * 4 + hit_way;
          want_rd  = side_data(da, vid, sid_handle_m[set][hit_way], 1'b1);
        end
      end
      `ALK_TBL_OP_INSERT: begin
        way = (hit_way >= 0) ? hit_way : free_way;
        want_st = (way >= 0) ? `ALK_TBL_ST_OK : `ALK_TBL_ST_FULL;
        if (way >= 0) begin
          want_idx = set * 4 + way;
          want_rd = side_data(da, vid, handle, 1'b1);
          sid_valid_m[set][way] = 1;
          sid_da_m[set][way] = da;
          sid_vid_m[set][way] = vid;
          sid_handle_m[set][way] = handle;
        end
      end
      default: begin
        want_st = (hit_way >= 0) ? `ALK_TBL_ST_OK : `ALK_TBL_ST_NOTFOUND;
        if (hit_way >= 0) begin
          want_idx = set * 4 + hit_way;
          sid_valid_m[set][hit_way] = 0;
        end
      end
    endcase
    if (st !== want_st)
      fail($sformatf(
           "stream id op %0d key %h/%0d: status %0d, expected %0d", op, da, vid, st, want_st));
    if (want_idx >= 0 && idx !== 16'(want_idx))
      fail($sformatf(
           "stream id op %0d key %h/%0d: index %0d, expected %0d", op, da, vid, idx, want_idx));
    if (want_st == `ALK_TBL_ST_OK && op != `ALK_TBL_OP_DELETE && rd !== want_rd)
      fail($sformatf("stream id op %0d key %h/%0d: data %h, expected %h", op, da, vid, rd, want_rd
           ));
  endtask

  task automatic filter_write(int index, bit [35:0] value);
    bit [  1:0] st;
    bit [ 15:0] idx;
    bit [127:0] rd;
    tbl_cmd(`ALK_TBL_FILTER, `ALK_TBL_OP_WRITE, 16'(index), {92'd0, value}, st, idx, rd);
    if (st !== `ALK_TBL_ST_OK) fail($sformatf("filter write %0d: status %0d", index, st));
    filter_m[index] = value;
    filter_m[index][`ALK_SFE_BLOCKED] = 1'b0;
    blocked_m[index] = value[`ALK_SFE_BLOCKED];
  endtask

  task automatic filter_check(int index);
    bit [  1:0] st;
    bit [ 15:0] idx;
    bit [127:0] rd;
    bit [ 35:0] want;
    tbl_cmd(`ALK_TBL_FILTER, `ALK_TBL_OP_READ, 16'(index), '0, st, idx, rd);
    want = filter_m[index];
    want[`ALK_SFE_BLOCKED] = blocked_m[index];
    if (st !== `ALK_TBL_ST_OK || rd !== {92'd0, want})
      fail($sformatf("filter read %0d: status %0d data %h, expected %h", index, st, rd, want));
  endtask

  task automatic expect_refused(bit [3:0] table_id, bit [2:0] op, bit [15:0] index);
    bit [  1:0] st;
    bit [ 15:0] idx;
    bit [127:0] rd;
    tbl_cmd(table_id, op, index, '0, st, idx, rd);
    if (st !== `ALK_TBL_ST_REFUSED)
      fail($sformatf(
           "table %0d op %0d index %0d: status %0d, expected refused", table_id, op, index, st));
  endtask

  function automatic bit [35:0] make_filter(bit prio_en, bit [2:0] prio, int sdu, bit block_en);
    bit [35:0] v;
    v = '0;
    v[`ALK_SFE_VALID] = 1;
    v[`ALK_SFE_PRIO_EN] = prio_en;
    v[`ALK_SFE_PRIO] = prio;
    v[`ALK_SFE_SDU] = sdu;
    v[`ALK_SFE_BLOCK_EN] = block_en;
    v[`ALK_SFE_GATE_EN] = $urandom_range(1);
    v[`ALK_SFE_GATE] = $urandom;
    v[`ALK_SFE_METER_EN] = $urandom_range(1);
    v[`ALK_SFE_METER] = $urandom;
    return v;
  endfunction

  // a frame of one stream with a chosen length and error flag
  function automatic rx_frame stream_frame(int p, int s, int len, bit mac_err);
    rx_frame f;
    byte unsigned q[$];
    f = new();
    f.port = p;
    f.id = next_id++;
    f.mac_err = mac_err;
    f.express = 0;
    for (int i = 5; i >= 0; i--) q.push_back(stream_da[p][s][8*i+:8]);
    for (int i = 5; i >= 0; i--) q.push_back(8'(i));
    put16(q, 16'h8100);
    put16(q, {3'd1, 1'b0, stream_vid[p][s]});
    put16(q, 16'h86DD);
    while (q.size() < len) q.push_back(8'($urandom));
    f.b = new[len];
    foreach (f.b[i]) f.b[i] = q[i];
    return f;
  endfunction

  task automatic send_directed(int p, rx_frame f);
    forced_q[p].push_back(f);
    send_budget[p] = 1;
    drain();
  endtask

  // traffic phases
  task automatic run_traffic(int frames);
    for (int p = 0; p < N; p++) send_budget[p] = frames;
    drain();
  endtask

  task automatic drain();
    int waited;
    bit busy;
    waited = 0;
    do begin
      #100;
      waited++;
      busy = 0;
      for (int p = 0; p < N; p++) begin
        if (send_budget[p] != 0 || idle_cycles[p] < 4) busy = 1;
        if (beat_q[p].size() == 0) begin
          skip_runts(hdr_q[p]);
          skip_runts(tail_q[p]);
          skip_runts(verdict_q[p]);
        end
        if (beat_q[p].size() || hdr_q[p].size() || tail_q[p].size() || verdict_q[p].size())
          busy = 1;
      end
      if (res_line.size() != 0) busy = 1;
    end while (busy && waited < 3000);
    if (busy) fail("traffic did not drain");
  endtask

  // MAC domain resets in mid-frame and between frames
  task automatic reset_port(int p, bit mid_frame);
    int hold;
    if (mid_frame) begin
      while (!(cur_beat[p] >= 6 && cur_beats[p] - cur_beat[p] >= 2) && send_budget[p] > 0) begin
        @(posedge mac_clk[p]);
      end
    end else begin
      while (idle_cycles[p] < 4) begin
        @(posedge mac_clk[p]);
      end
    end
    #0.1;
    mac_rst[p] = 1'b1;

    // the frame in progress is lost with the reset; the core side may close it before the driver sees the reset
    if (cur_beat[p] > 0) begin
      cur_frame[p].aborted = 1;
      n_aborts++;
    end
    hold = $urandom_range(4, 1);
    repeat (hold) @(posedge mac_clk[p]);
    #0.1;
    mac_rst[p] = 1'b0;
    if (send_budget[p] > 0) n_access_due++;
  endtask

  // core reset in mid-traffic: frames in flight are lost and the tables come back empty
  task automatic core_reset();
    bit [47:0] da;
    da = {8'h02, 40'($urandom)};
    sid_op(`ALK_TBL_OP_INSERT, da, 12'd5, 10'd9);
    sid_op(`ALK_TBL_OP_LOOKUP, da, 12'd5, 0);
    @(posedge clk_core);
    #0.1;
    rst_core = 1'b1;
    in_core_reset = 1;
    n_core_resets++;
    repeat ($urandom_range(30, 4)) @(posedge clk_core);
    #0.1;
    rst_core = 1'b0;
    for (int p = 0; p < N; p++) begin
      beat_q[p].delete();
      hdr_q[p].delete();
      tail_q[p].delete();
      verdict_q[p].delete();
      rxts_q[p].delete();
      learn_q[p].delete();
      seen_beats[p].delete();
    end
    res_line.delete();
    res_due.delete();
    for (int i = 0; i < NUM_SETS; i++) begin
      for (int w = 0; w < NUM_WAYS; w++) sid_valid_m[i][w] = 0;
    end
    for (int i = 0; i < NUM_FILTERS; i++) begin
      filter_m[i]  = '0;
      blocked_m[i] = 0;
    end
    in_core_reset = 0;

    // a command in the first cycle after the sweep ends
    @(posedge clk_core iff init_done);
    sid_op_now(`ALK_TBL_OP_LOOKUP, da, 12'd5);
  endtask

  // stream identification and filter table checks
  task automatic table_tests();
    bit [47:0] base_da;
    bit [11:0] base_vid;
    bit [47:0] same_da[$];
    bit [11:0] same_vid[$];
    int set;
    bit [47:0] da;
    bit [11:0] vid;

    // empty after the init sweep
    sid_op(`ALK_TBL_OP_READ, 0, 0, 0, 0);
    sid_op(`ALK_TBL_OP_READ, 0, 0, 0, 2047);
    filter_check(0);
    filter_check(1023);

    // insert, lookup, overwrite
    base_da  = 48'h0200_0000_1234;
    base_vid = 12'd100;
    sid_op(`ALK_TBL_OP_INSERT, base_da, base_vid, 10'd5);
    sid_op(`ALK_TBL_OP_LOOKUP, base_da, base_vid, 0);
    sid_op(`ALK_TBL_OP_INSERT, base_da, base_vid, 10'd7);
    sid_op(`ALK_TBL_OP_LOOKUP, base_da, base_vid, 0);

    // fill the set and overflow it
    set = sid_hash(base_da, base_vid);
    while (same_da.size() < 4) begin
      da  = {8'h02, 8'h00, 32'($urandom)};
      vid = 12'($urandom_range(4094, 1));
      if (sid_hash(da, vid) == set) begin
        same_da.push_back(da);
        same_vid.push_back(vid);
      end
    end
    for (int i = 0; i < 3; i++) sid_op(`ALK_TBL_OP_INSERT, same_da[i], same_vid[i], 10'(20 + i));
    sid_op(`ALK_TBL_OP_INSERT, same_da[3], same_vid[3], 10'd23);
    sid_op(`ALK_TBL_OP_DELETE, same_da[1], same_vid[1], 0);
    sid_op(`ALK_TBL_OP_LOOKUP, same_da[1], same_vid[1], 0);
    sid_op(`ALK_TBL_OP_DELETE, same_da[1], same_vid[1], 0);
    sid_op(`ALK_TBL_OP_INSERT, same_da[3], same_vid[3], 10'd23);
    sid_op(`ALK_TBL_OP_LOOKUP, same_da[3], same_vid[3], 0);
    for (int w = 0; w < 4; w++) sid_op(`ALK_TBL_OP_READ, 0, 0, 0, set * 4 + w);

    // write and read by index
    sid_op(`ALK_TBL_OP_WRITE, 48'h0200_00ab_cdef, 12'd77, 10'd300, 17);
    sid_op(`ALK_TBL_OP_READ, 0, 0, 0, 17);

    // random operations on a small key pool, with collisions
    for (int i = 0; i < 120; i++) begin
      int k;
      k   = $urandom_range(11);
      da  = (k < 4) ? same_da[k] : {8'h02, 8'h00, 24'h0, 8'(k)};
      vid = (k < 4) ? same_vid[k] : 12'd200;
      case ($urandom_range(
          3
      ))
        0: sid_op(`ALK_TBL_OP_INSERT, da, vid, 10'($urandom));
        1: sid_op(`ALK_TBL_OP_DELETE, da, vid, 0);
        2: sid_op(`ALK_TBL_OP_LOOKUP, da, vid, 0);
        default: sid_op(`ALK_TBL_OP_READ, 0, 0, 0, $urandom_range(2047));
      endcase
    end

    // refused operations
    expect_refused(`ALK_TBL_STREAM_ID, `ALK_TBL_OP_READ, 16'd2048);
    expect_refused(`ALK_TBL_STREAM_ID, `ALK_TBL_OP_WRITE, 16'hffff);
    expect_refused(`ALK_TBL_STREAM_ID, 3'd5, 16'd0);
    expect_refused(`ALK_TBL_FILTER, `ALK_TBL_OP_LOOKUP, 16'd0);
    expect_refused(`ALK_TBL_FILTER, `ALK_TBL_OP_INSERT, 16'd0);
    expect_refused(`ALK_TBL_FILTER, `ALK_TBL_OP_READ, 16'd1024);

    // another unit's table gets no answer here
    @(posedge clk_core);
    tbl_cmd_valid <= 1'b1;
    tbl_cmd_table <= `ALK_TBL_MAC;
    tbl_cmd_op <= `ALK_TBL_OP_READ;
    @(posedge clk_core);
    tbl_cmd_valid <= 1'b0;
    repeat (60) @(posedge clk_core);

    // filters
    for (int i = 0; i < 40; i++) begin
      int index;
      bit [35:0] value;
      index = $urandom_range(1023);
      value = 36'({$urandom, $urandom});
      filter_write(index, value);
      filter_check(index);
    end
    for (int i = 0; i < NUM_FILTERS; i++) begin
      if (filter_m[i] != 0 || blocked_m[i]) begin
        filter_write(i, '0);
      end
    end
  endtask

  // streams used by traffic, each port with its own handles so blocking stays per port
  task automatic install_streams();
    for (int p = 0; p < N; p++) begin
      for (int s = 0; s < 4; s++) begin
        bit [47:0] da;
        bit [11:0] vid;
        int handle;
        da = {8'h02, 8'h5e, 8'(p), 8'(s), 16'h0};
        vid = (s == 0) ? cfg_default_vid[p] : 12'(100 + 10 * p + s);
        handle = 64 * p + s;
        sid_op(`ALK_TBL_OP_INSERT, da, vid, 10'(handle));
        stream_da[p].push_back(da);
        stream_vid[p].push_back(vid);
        case (s)
          0: filter_write(handle, make_filter(0, 0, 200, 0));
          1: filter_write(handle, make_filter(0, 0, 150, 1));
          2: filter_write(handle, make_filter(1, 3'd5, 100, 0));
          default: filter_write(handle, make_filter(0, 0, 0, 0));
        endcase
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "parse";
    if (!$value$plusargs("frames=%d", frames_per_port)) frames_per_port = 150;
    errors = 0;
    next_id = 1;
    allow_long = 1;
    line_rate = 0;
    fdb_stalls = 0;
    in_core_reset = 0;
    n_core_resets = 0;
    stall_cycles = 0;
    learn_backpressure = 0;
    stream_share = 0;
    worst_ready_gap = 0;
    tbl_outstanding = 0;
    tbl_cmd_valid = 0;
    tbl_cmd_table = 0;
    tbl_cmd_op = 0;
    tbl_cmd_index = 0;
    tbl_cmd_data = 0;
    learn_ready = 1;
    for (int p = 0; p < N; p++) begin
      send_budget[p] = 0;
      cfg_default_vid[p] = 12'($urandom_range(4000, 16));
      cfg_default_pcp[p] = 3'($urandom_range(7));
      cfg_max_len[p] = (p == N - 1) ? 11'd2000 : 11'($urandom_range(1518, 100));
      for (int c = 0; c < 8; c++) cfg_pcp_map[(p*8+c)*3+:3] = 3'($urandom_range(7));
    end
    mac_time_valid = '1;
    for (int p = 0; p < N; p++) mac_rst[p] = 1'b1;
    rst_core = 1'b1;
    repeat (20) @(posedge clk_core);
    #0.1;
    rst_core = 1'b0;
    for (int p = 0; p < N; p++) mac_rst[p] = 1'b0;
    wait (init_done);
    repeat (40) @(posedge clk_core);

    case (test_name)
      "parse": begin
        mac_time_valid[1] = 1'b0;
        run_traffic(frames_per_port);
      end
      "learn": begin
        learn_backpressure = 1;
        run_traffic(frames_per_port);
      end
      "stream": begin
        table_tests();
        install_streams();
        stream_share = 70;
        allow_long   = 0;
        fork
          run_traffic(frames_per_port);
          begin
            // lookups compete with traffic for the memories
            for (int i = 0; i < 30; i++) begin
              int p;
              p = $urandom_range(N - 1);
              sid_op(`ALK_TBL_OP_LOOKUP, stream_da[p][i%4], stream_vid[p][i%4], 0);
              filter_check(64 * p + i % 4);
            end
          end
        join
        for (int p = 0; p < N; p++) filter_check(64 * p + 1);

        // software clears one flag, blocks another stream by hand
        for (int p = 0; p < N; p++) begin
          bit [35:0] value;
          value = filter_m[64*p+1];
          filter_write(64 * p + 1, value);
          value = filter_m[64*p+3];
          value[`ALK_SFE_BLOCKED] = (p % 2 == 0);
          filter_write(64 * p + 3, value);
          filter_check(64 * p + 3);
        end
        run_traffic(frames_per_port / 2);
        for (int p = 0; p < N; p++) begin
          filter_check(64 * p + 1);
          filter_check(64 * p + 3);
        end

        // an errored frame over the SDU drops for its error and leaves the stream open
        filter_write(64 * (N - 1) + 1, filter_m[64*(N-1)+1]);
        send_directed(N - 1, stream_frame(N - 1, 1, 300, 1));
        filter_check(64 * (N - 1) + 1);
        send_directed(N - 1, stream_frame(N - 1, 1, 150, 0));
        filter_check(64 * (N - 1) + 1);
        send_directed(N - 1, stream_frame(N - 1, 1, 151, 0));
        filter_check(64 * (N - 1) + 1);
        send_directed(N - 1, stream_frame(N - 1, 1, 64, 0));
        if (!blocked_m[64*(N-1)+1]) fail("directed oversize frame did not block its stream");
      end
      "long": begin
        // frames past the longest forwarded length on every port, plain and on streams with a
        // maximum SDU, with good frames between them; a stream never blocks on a too-long frame
        install_streams();
        for (int p = 0; p < N; p++) begin
          int lengths[$] = '{2048, 2100, 4096, 9000};
          lengths.shuffle();
          foreach (lengths[i]) begin
            rx_frame f;
            if (i % 2 == 0) f = stream_frame(p, i % 4, lengths[i], p == i);
            else begin
              f = make_frame(p);
              f.b = new[lengths[i]] (f.b);
            end
            forced_q[p].push_back(f);
          end
        end
        // the edge of the reported range and a frame beyond it
        forced_q[0].push_back(stream_frame(0, 1, REPORTED_LEN_MAX, 0));
        forced_q[1].push_back(stream_frame(1, 0, REPORTED_LEN_MAX + 1, 0));
        forced_q[2].push_back(stream_frame(2, 3, 70000, 0));
        for (int p = 0; p < N; p++) send_budget[p] = forced_q[p].size() + frames_per_port;
        drain();
        for (int p = 0; p < N; p++) filter_check(64 * p + 1);
      end
      "line": begin
        line_rate  = 1;
        fdb_stalls = 1;
        run_traffic(frames_per_port);
      end
      "runts": begin
        // runts back to back at line rate on every port, with good frames among them
        line_rate  = 1;
        fdb_stalls = 1;
        runt_share = 70;
        run_traffic(frames_per_port);
      end
      "core_reset": begin
        for (int p = 0; p < N; p++) send_budget[p] = frames_per_port;
        for (int i = 0; i < 3; i++) begin
          #($urandom_range(6000, 2000));
          core_reset();
        end
        drain();
      end
      "reset": begin
        allow_long = 0;
        for (int p = 0; p < N; p++) send_budget[p] = frames_per_port;
        for (int i = 0; i < 12; i++) begin
          int p;
          p = $urandom_range(N - 1);
          reset_port(p, (i % 3) != 2);
          #($urandom_range(600, 50));
        end
        drain();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (200) @(posedge clk_core);
    finish_test();
  end

  task automatic finish_test();
    for (int p = 0; p < N; p++) begin
      skip_runts(hdr_q[p]);
      skip_runts(tail_q[p]);
      skip_runts(verdict_q[p]);
      n_runt += runts_seen[p];
      if (n_core_resets == 0 && runts_seen[p] != runts_expected[p])
        fail($sformatf("port %0d: %0d runt events, expected %0d", p, runts_seen[p],
                       runts_expected[p]));
      if (n_core_resets == 0 && runt_errors_seen[p] != runt_errors_expected[p])
        fail($sformatf("port %0d: %0d errored runt events, expected %0d", p,
                       runt_errors_seen[p], runt_errors_expected[p]));
      if (beat_q[p].size() || hdr_q[p].size() || tail_q[p].size() || verdict_q[p].size())
        fail($sformatf("port %0d: frames left unanswered", p));
      while (rxts_q[p].size() > 0 && rxts_q[p][0].aborted) void'(rxts_q[p].pop_front());
      if (rxts_q[p].size())
        fail($sformatf("port %0d: %0d rx time stamps missing", p, rxts_q[p].size()));
      if (!learn_backpressure && learn_q[p].size())
        fail($sformatf("port %0d: %0d learns missing", p, learn_q[p].size()));
      if (learn_backpressure) n_learn_dropped += learn_q[p].size();
    end
    $display(
        "frames %0d ptp %0d (udp %0d) rxts %0d runt %0d long %0d beyond 2047 %0d saturated %0d err %0d short %0d two-tag %0d s-tag %0d prio-tag %0d",
        n_frames, n_ptp, n_udp_ptp, n_rxts, n_runt, n_long, n_beyond_2047, n_saturated, n_err, n_short,
        n_two_tags, n_stag, n_prio_tag);
    $display(
        "verdicts %0d fdb drops %0d filtered %0d sdu %0d blocked %0d learns %0d dropped learns %0d aborts %0d table answers %0d worst ready gap %0d",
        n_verdicts, n_fdb_drop, n_applied, n_sdu, n_blocked, n_learn, n_learn_dropped, n_aborts,
        tbl_dones, worst_ready_gap);
    $display("first-cycle accesses after a reset %0d", n_first_access);
    $display("largest header queue %0d, largest tail queue %0d, verdicts in consecutive cycles %0d",
             max_hdr_fill, max_tail_fill, max_verdict_run);
    if (n_frames == 0 || n_verdicts == 0) fail("no traffic checked");
    if (n_core_resets == 0 && n_verdicts != n_frames) fail("verdicts and tails differ in number");
    case (test_name)
      "parse":
      if (n_ptp == 0 || n_udp_ptp == 0 || n_rxts == 0 || n_runt == 0 || n_long == 0 || n_err == 0 || n_short != 0 || n_two_tags == 0 || n_prio_tag == 0)
        fail("parse test missed a case");
      "learn": if (n_learn_dropped == 0 || n_learn == 0) fail("learn test saw no dropped learn");
      "runts": if (n_runt < frames_per_port * N / 2 || n_verdicts == 0) fail("runt test sent too few runts");
      "long":
      if (n_beyond_2047 < 4 * N + 3 || n_saturated != 2 || n_long < 4 * N + 3)
        fail("long frame test missed a case");
      "stream":
      if (n_sdu == 0 || n_blocked == 0 || n_applied == 0 || tbl_dones == 0)
        fail("stream test missed a case");
      "reset":
      if (n_aborts == 0 || n_first_access < n_access_due)
        fail("reset test aborted no frame or missed an access");
      "core_reset":
      if (n_core_resets != 3 || n_first_access < 3 * N)
        fail("core reset test missed a reset or an access");
      default: ;
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  endtask

  initial begin
    #(WATCHDOG_NS);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
