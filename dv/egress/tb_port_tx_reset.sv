`timescale 1ns / 1ps
`include "alk_defs.vh"

module tb_port_tx_reset;

  localparam int FRAME_BYTES = 400;
  localparam int BEATS = FRAME_BYTES / 8;
  localparam int CUTS = 10;
  localparam int PTP_BYTES = 80;
  localparam int PTP_BEATS = PTP_BYTES / 8;
  localparam logic [79:0] MAC_TIME = {48'd1, 32'd700};

  logic clk_core = 1'b0;
  logic mac_clk = 1'b0;
  logic rst_core;
  logic mac_rst;

  always #0.9375 clk_core = ~clk_core;
  initial begin
    #($urandom_range(0, 3200) / 1000.0);
    forever #3.2 mac_clk = ~mac_clk;
  end

  // reset trees and output hold-off as at the top
  logic port_rst_core;
  logic port_rst_mac_in;
  logic port_rst_mac;
  logic port_rst_mac_shadow;
  logic mac_busy;

  alk_port_reset u_port_reset (
      .clk_core     (clk_core),
      .rst_core     (rst_core),
      .mac_clk      (mac_clk),
      .mac_rst      (mac_rst),
      .port_rst_core(port_rst_core),
      .port_rst_mac (port_rst_mac_in)
  );

  alk_reset_stage u_mac_top (
      .clk    (mac_clk),
      .rst_in (port_rst_mac_in),
      .rst_out(port_rst_mac)
  );

  alk_reset_stage u_mac_shadow (
      .clk    (mac_clk),
      .rst_in (port_rst_mac),
      .rst_out(port_rst_mac_shadow)
  );

  assign mac_busy = port_rst_mac_in || port_rst_mac || port_rst_mac_shadow;

  logic                        tx_valid;
  logic [                 1:0] tx_ready;
  logic [     `ALK_DATA_W-1:0] tx_data;
  logic [     `ALK_KEEP_W-1:0] tx_keep;
  logic                        tx_last;
  logic [      `ALK_TXU_W-1:0] tx_user;
  logic                        commit_valid;
  logic [    `ALK_CLASS_W-1:0] commit_class;
  logic                        commit_channel;
  logic [      `ALK_LEN_W-1:0] commit_len;
  logic                        flush_valid;
  logic                        flush_channel;
  logic [                 1:0] flush_count;
  logic                        launch;
  logic [      `ALK_LEN_W-1:0] launch_bytes;
  logic [                 1:0] head_ready;
  logic [                 1:0] frame_done;
  logic [                 1:0] busy;
  logic [                 1:0] first_waiting;
  logic                        txe_tvalid;
  logic                        txe_tready;
  logic [     `ALK_DATA_W-1:0] txe_tdata;
  logic [     `ALK_KEEP_W-1:0] txe_tkeep;
  logic                        txe_tlast;
  logic                        txp_tvalid;
  logic [     `ALK_DATA_W-1:0] txp_tdata;
  logic [     `ALK_KEEP_W-1:0] txp_tkeep;
  logic                        txp_tlast;
  logic                        txts_valid;
  logic [    `ALK_TSREC_W-1:0] txts_data;

  alk_port_tx dut (
      .clk_core          (clk_core),
      .port_rst_core     (port_rst_core),
      .mac_clk           (mac_clk),
      .port_rst_mac      (port_rst_mac),
      .mac_reset_busy    (mac_busy),
      .mac_time          (MAC_TIME),
      .s_tx_valid        (tx_valid),
      .s_tx_ready        (tx_ready),
      .s_tx_channel      (1'b0),
      .s_tx_data         (tx_data),
      .s_tx_keep         (tx_keep),
      .s_tx_last         (tx_last),
      .s_tx_user         (tx_user),
      .m_commit_valid    (commit_valid),
      .m_commit_class    (commit_class),
      .m_commit_channel  (commit_channel),
      .m_commit_len      (commit_len),
      .m_flush_valid     (flush_valid),
      .m_flush_channel   (flush_channel),
      .m_flush_frames    (flush_count),
      .launch            ({1'b0, launch}),
      .launch_len        ({11'd0, launch_bytes}),
      .flush             (2'b00),
      .flush_frames      (4'd0),
      .chan_head_ready   (head_ready),
      .chan_frame_done   (frame_done),
      .chan_busy         (busy),
      .chan_first_waiting(first_waiting),
      .m_txe_tvalid      (txe_tvalid),
      .m_txe_tready      (txe_tready),
      .m_txe_tdata       (txe_tdata),
      .m_txe_tkeep       (txe_tkeep),
      .m_txe_tlast       (txe_tlast),
      .m_txp_tvalid      (txp_tvalid),
      .m_txp_tready      (1'b0),
      .m_txp_tdata       (txp_tdata),
      .m_txp_tkeep       (txp_tkeep),
      .m_txp_tlast       (txp_tlast),
      .m_txts_valid      (txts_valid),
      .m_txts_data       (txts_data)
  );

  int errors;

  // what the output buffer sees
  int commits;
  int flushes;
  int commit_len_seen;
  int commit_class_seen;
  int commit_channel_seen;

  always @(posedge clk_core) begin
    if (commit_valid) begin
      commits++;
      commit_len_seen = commit_len;
      commit_class_seen = commit_class;
      commit_channel_seen = commit_channel;
    end
    if (flush_valid) flushes++;
  end

  // frame contents: a count per beat, or a PTP Delay_Req over layer 2 with the serial number as
  // its sequence ID
  function automatic logic [63:0] beat_of(input int serial, input int index, input bit ptp);
    logic [7:0] frame_byte;
    if (!ptp) return {8{8'(index)}};
    for (int j = 0; j < 8; j++) begin
      case (8 * index + j)
        12: frame_byte = 8'h88;
        13: frame_byte = 8'hF7;
        14: frame_byte = 8'h01;
        44: frame_byte = 8'(serial >> 8);
        45: frame_byte = 8'(serial);
        default: frame_byte = 8'(8 * index + j + 1);
      endcase
      beat_of[8*j+:8] = frame_byte;
    end
  endfunction

  // the MAC side of the port: transfers, the launched frame and the reset hold
  bit                      port_checks;
  int                      accepted;
  int                      frame_serial;
  bit                      frame_ptp;
  bit                      launched;
  int                      launched_beats;
  logic [`ALK_TSREC_W-1:0] records[$];

  always @(posedge mac_clk) begin : port_side
    if (port_checks && (mac_rst || mac_busy) && (txe_tvalid || txp_tvalid)) begin
      $error("tvalid offered in a cycle of the reset (express %0b, preemptable %0b)", txe_tvalid,
             txp_tvalid);
      errors++;
    end

    if (txe_tvalid && txe_tready) begin
      accepted++;
      if (!launched) begin
        $error("beat transferred with no launched frame");
        errors++;
      end else if (txe_tdata != beat_of(frame_serial, launched_beats, frame_ptp)) begin
        $error("beat %0d of frame %0d transferred as %h", launched_beats, frame_serial, txe_tdata);
        errors++;
      end
      launched_beats++;
      if (txe_tlast) launched = 1'b0;
    end

    if (mac_rst) launched = 1'b0;
    if (launch) begin
      launched = 1'b1;
      launched_beats = 0;
    end

    if (txts_valid) records.push_back(txts_data);
  end

  // the output buffer's side: one frame of class 5 on the express channel, given up when the
  // port's core half enters reset, as the output buffer does
  task automatic write_frame(input int serial, input int beats, input bit ptp);
    for (int b = 0; b < beats && !port_rst_core; b++) begin
      @(posedge clk_core);
      #0.1;
      tx_valid = 1'b1;
      tx_data  = beat_of(serial, b, ptp);
      tx_keep  = 8'hff;
      tx_last  = (b == beats - 1);
      tx_user  = {(b == 0), ptp, 3'd5};
      @(negedge clk_core);
      while (!tx_ready[0] && !port_rst_core) @(negedge clk_core);
    end
    @(posedge clk_core);
    #0.1 tx_valid = 1'b0;
  endtask

  int serial;

  // counts cleared, then the next frame written and launched on the express channel
  task automatic launch_frame(input int beats, input bit ptp, input int bytes);
    commits = 0;
    flushes = 0;
    commit_len_seen = -1;
    commit_class_seen = -1;
    commit_channel_seen = -1;
    accepted = 0;
    records.delete();
    serial++;
    frame_serial = serial;
    frame_ptp = ptp;
    launch_bytes = 11'(bytes);
    fork
      write_frame(serial, beats, ptp);
    join_none
    wait (head_ready[0]);
    @(posedge mac_clk);
    #0.1 launch = 1'b1;
    @(posedge mac_clk);
    #0.1 launch = 1'b0;
  endtask

  // mac_rst held for three cycles, then the frame written and both halves running again
  task automatic pulse_mac_rst();
    mac_rst = 1'b1;
    repeat (3) @(posedge mac_clk);
    #0.1 mac_rst = 1'b0;
    wait fork;
    wait (!port_rst_core && !mac_busy);
    repeat (40) @(posedge clk_core);
  endtask

  // launch the frame and raise mac_rst right after the edge at which the MAC accepts beat k,
  // held for three cycles; CNT_TX_FRAMES counts every commit
  task automatic cut_after(input int k);
    launch_frame(BEATS, 1'b0, FRAME_BYTES);
    txe_tready = 1'b1;
    wait (accepted == k);
    #0.2;
    txe_tready = 1'b0;
    pulse_mac_rst();

    if (commits != 1 || commit_len_seen != FRAME_BYTES) begin
      $error("k=%0d: %0d commits (length %0d), expected one of %0d bytes", k, commits,
             commit_len_seen, FRAME_BYTES);
      errors++;
    end
    if (flushes != 0) begin
      $error("k=%0d: %0d flushes", k, flushes);
      errors++;
    end
  endtask

  // an 80-byte PTP frame, with tready high throughout and mac_rst raised in the cycle of the first
  // offered beat (k = 0) or right after the edge at which the MAC accepts beat k, held for three
  // cycles
  task automatic offer_through(input int k);
    logic [`ALK_TSREC_W-1:0] record;
    launch_frame(PTP_BEATS, 1'b1, PTP_BYTES);
    if (k > 0) begin
      wait (accepted == k);
      #0.2;
    end
    pulse_mac_rst();

    if (accepted != k) begin
      $error("k=%0d: %0d beats transferred at the port", k, accepted);
      errors++;
    end
    if (k == 0 && commits != 0) begin
      $error("k=0: %0d commits for a frame whose first beat was not transferred", commits);
      errors++;
    end
    if (k > 0 && (commits != 1 || commit_len_seen != PTP_BYTES || commit_class_seen != 5 ||
                  commit_channel_seen != 0)) begin
      $error("k=%0d: %0d commits (length %0d, class %0d, channel %0d), expected one of %0d bytes",
             k, commits, commit_len_seen, commit_class_seen, commit_channel_seen, PTP_BYTES);
      errors++;
    end
    if (flushes != 0) begin
      $error("k=%0d: %0d flushes", k, flushes);
      errors++;
    end

    // a record only for a frame whose last beat was transferred
    if (records.size() != ((k == PTP_BEATS) ? 1 : 0)) begin
      $error("k=%0d: %0d egress time stamp records", k, records.size());
      errors++;
    end else if (k == PTP_BEATS) begin
      record = records[0];
      if (record[`ALK_TSREC_SEQID] != 16'(serial) || record[`ALK_TSREC_MSGTYPE] != 4'd1 ||
          record[`ALK_TSREC_TIME] != MAC_TIME) begin
        $error("k=%0d: record %h, expected sequence ID %0d, type 1, time %h", k, record, serial,
               MAC_TIME);
        errors++;
      end
    end
  endtask

  string test_name;
  int    checked;

  initial begin
    rst_core   = 1'b1;
    mac_rst    = 1'b1;
    tx_valid   = 1'b0;
    tx_data    = '0;
    tx_keep    = '0;
    tx_last    = 1'b0;
    tx_user    = '0;
    launch     = 1'b0;
    launch_bytes = 11'(FRAME_BYTES);
    txe_tready = 1'b0;
    repeat (6) @(posedge mac_clk);
    rst_core = 1'b0;
    mac_rst  = 1'b0;
    wait (!port_rst_core && !mac_busy);
    repeat (20) @(posedge clk_core);

    port_checks = 1'b1;

    if (!$value$plusargs("test=%s", test_name)) test_name = "commit";
    if (test_name == "commit") begin
      for (int round = 0; round < 3; round++) begin
        for (int k = 1; k <= CUTS; k++) begin
          cut_after(k);
          checked++;
          repeat ($urandom_range(0, 7)) @(posedge clk_core);
        end
      end
    end else if (test_name == "offer") begin
      txe_tready = 1'b1;
      for (int round = 0; round < 3; round++) begin
        for (int k = 0; k <= PTP_BEATS; k++) begin
          offer_through(k);
          checked++;
          repeat ($urandom_range(0, 7)) @(posedge clk_core);
        end
      end
    end else begin
      $error("unknown test %s", test_name);
      errors++;
    end

    if (errors == 0 && checked > 0) begin
      $display("%0d cut points checked", checked);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog");
  end

endmodule
