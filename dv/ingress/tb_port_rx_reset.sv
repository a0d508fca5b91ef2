`timescale 1ns / 1ps
`include "alk_defs.vh"

module tb_port_rx_reset;

  localparam int FRAME_BYTES = 200;
  localparam int BEATS = (FRAME_BYTES + 7) / 8;
  localparam int ROUNDS = 3;

  logic clk_core = 1'b0;
  logic mac_clk = 1'b0;
  logic rst_core;
  logic mac_rst;
  real  mac_phase;

  always #0.9375 clk_core = ~clk_core;
  initial begin
    mac_phase = $urandom_range(0, 3200) / 1000.0;
    #(mac_phase);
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

  logic                       rx_tvalid;
  logic                       rx_tready;
  logic [    `ALK_DATA_W-1:0] rx_tdata;
  logic [    `ALK_KEEP_W-1:0] rx_tkeep;
  logic                       rx_tlast;
  logic                       beat_valid;
  logic [    `ALK_DATA_W-1:0] beat_data;
  logic [    `ALK_KEEP_W-1:0] beat_keep;
  logic                       beat_last;
  logic                       beat_error;
  logic                       hdr_valid;
  logic [     `ALK_HDR_W-1:0] hdr_data;
  logic                       tail_valid;
  logic [    `ALK_TAIL_W-1:0] tail_data;
  logic                       rxts_valid;
  logic [   `ALK_TSREC_W-1:0] rxts_data;
  logic                       runt;
  logic                       runt_error;

  alk_port_rx dut (
      .clk_core       (clk_core),
      .rst_core       (rst_core),
      .port_rst_core  (port_rst_core),
      .mac_clk        (mac_clk),
      .port_rst_mac   (port_rst_mac),
      .mac_reset_busy (mac_busy),
      .mac_time       ({48'd1, 32'd500}),
      .mac_time_valid (1'b1),
      .mac_sched_ns   (64'd1500),
      .mac_epoch      (4'd0),
      .core_ready     (1'b1),
      .s_rx_tvalid    (rx_tvalid),
      .s_rx_tready    (rx_tready),
      .s_rx_tdata     (rx_tdata),
      .s_rx_tkeep     (rx_tkeep),
      .s_rx_tlast     (rx_tlast),
      .s_rx_tuser     (2'b00),
      .cfg_default_vid(12'd1),
      .cfg_default_pcp(3'd0),
      .cfg_max_len    (11'd1518),
      .m_beat_valid   (beat_valid),
      .m_beat_data    (beat_data),
      .m_beat_keep    (beat_keep),
      .m_beat_last    (beat_last),
      .m_beat_error   (beat_error),
      .m_hdr_valid    (hdr_valid),
      .m_hdr_ready    (1'b1),
      .m_hdr_data     (hdr_data),
      .m_tail_valid   (tail_valid),
      .m_tail_ready   (1'b1),
      .m_tail_data    (tail_data),
      .m_rxts_valid   (rxts_valid),
      .m_rxts_data    (rxts_data),
      .evt_runt       (runt),
      .evt_runt_error (runt_error)
  );

  int errors;

  // beats transferred at the port, in order
  typedef struct packed {
    logic [`ALK_DATA_W-1:0] data;
    logic [`ALK_KEEP_W-1:0] keep;
    logic                   last;
  } port_beat_t;

  port_beat_t taken[$];
  int         taken_count;

  // port handshake around a reset
  bit         port_checks;
  logic       port_rst_mac_last;
  int         mac_edges;
  int         release_edge;
  int         ready_edge;
  int         first_taken_edge;
  bit         reset_seen;

  always @(posedge mac_clk) begin : port_side
    bit ready_expected;
    ready_expected = !mac_rst && !mac_busy && !port_rst_mac && !port_rst_mac_last;
    mac_edges++;

    if (port_checks && rx_tready && !ready_expected) begin
      $error("s_rx_tready high in a cycle of the reset (mac_rst %0b, busy %0b, port_rst_mac %0b)",
             mac_rst, mac_busy, port_rst_mac);
      errors++;
    end
    if (port_checks && !rx_tready && ready_expected) begin
      $error("s_rx_tready low outside the reset");
      errors++;
    end

    if (rx_tvalid && rx_tready) begin
      taken.push_back('{data: rx_tdata, keep: rx_tkeep, last: rx_tlast});
      taken_count++;
    end

    // release timing of the last reset
    if (mac_rst) begin
      reset_seen = 1'b1;
      release_edge = -1;
      ready_edge = -1;
      first_taken_edge = -1;
    end else if (reset_seen) begin
      if (release_edge < 0) release_edge = mac_edges;
      if (ready_expected && ready_edge < 0) ready_edge = mac_edges;
      if (rx_tvalid && rx_tready && first_taken_edge < 0) first_taken_edge = mac_edges;
    end

    port_rst_mac_last = port_rst_mac;
  end

  // what the core side shows of the frames
  typedef struct packed {
    bit runt;
    bit error;
    int length;
  } frame_end_t;

  int         frame_beats;
  int         frame_ends;
  int         frame_end_errors;
  int         tails;
  int         tail_len;
  bit         tail_err;
  int         runts;
  int         runt_errors;
  int         records;
  bit         frame_open;
  frame_end_t endings[$];
  int         record_seqids[$];

  always @(posedge clk_core) begin : core_side
    port_beat_t expected;
    if (beat_valid) begin
      frame_beats++;
      if (beat_keep == '0) begin
        // closing beat of a cut frame
        if (!beat_last || !beat_error || !frame_open) begin
          $error("beat with an empty keep (last %0b, error %0b) outside a cut frame", beat_last,
                 beat_error);
          errors++;
        end
        if (taken.size() != 0) begin
          $error("frame closed with %0d transferred beats not yet written", taken.size());
          errors++;
        end
        frame_open = 1'b0;
      end else if (taken.size() == 0) begin
        $error("beat written that the port did not transfer");
        errors++;
      end else begin
        expected = taken.pop_front();
        if (beat_data != expected.data || beat_keep != expected.keep ||
            beat_last != expected.last) begin
          $error("beat %h/%h/%0b written, %h/%h/%0b transferred", beat_data, beat_keep, beat_last,
                 expected.data, expected.keep, expected.last);
          errors++;
        end
        frame_open = !beat_last;
      end
      if (beat_last) begin
        frame_ends++;
        if (beat_error) frame_end_errors++;
      end
    end
    if (tail_valid) begin
      tails++;
      tail_len = tail_data[`ALK_TAIL_LEN];
      tail_err = tail_data[`ALK_TAIL_ERR];
      endings.push_back('{runt: 1'b0, error: tail_data[`ALK_TAIL_ERR],
                          length: tail_data[`ALK_TAIL_LEN]});
    end
    if (rxts_valid) begin
      records++;
      record_seqids.push_back(rxts_data[`ALK_TSREC_SEQID]);
    end
    if (runt) begin
      runts++;
      if (runt_error) runt_errors++;
      endings.push_back('{runt: 1'b1, error: runt_error, length: 0});
    end
  end

  // a PTP Sync frame over layer 2 with the serial number as its sequence ID, so that a frame
  // received whole gives a receive time stamp record
  function automatic logic [63:0] beat_of(input int serial, input int index);
    logic [7:0] frame_byte;
    for (int j = 0; j < 8; j++) begin
      case (8 * index + j)
        12: frame_byte = 8'h88;
        13: frame_byte = 8'hF7;
        14: frame_byte = 8'h00;
        44: frame_byte = 8'(serial >> 8);
        45: frame_byte = 8'(serial);
        default: frame_byte = 8'(8 * index + j + 1);
      endcase
      beat_of[8*j+:8] = frame_byte;
    end
  endfunction

  task automatic drive_beat(input int serial, input int index);
    rx_tvalid = 1'b1;
    rx_tdata  = beat_of(serial, index);
    rx_tkeep  = (index == BEATS - 1 && FRAME_BYTES % 8 != 0) ? 8'((1 << (FRAME_BYTES % 8)) - 1) :
        8'hff;
    rx_tlast  = (index == BEATS - 1);
  endtask

  task automatic clear_counts();
    frame_beats = 0;
    frame_ends = 0;
    frame_end_errors = 0;
    tails = 0;
    runts = 0;
    runt_errors = 0;
    records = 0;
    tail_len = -1;
    tail_err = 0;
    endings.delete();
    record_seqids.delete();
  endtask

  int serial;

  // one 200-byte frame, with mac_rst raised in the MAC cycle after the edge that transfers
  // beat k and held for three cycles; k = BEATS cuts nothing
  task automatic cut_after(input int k);
    int sent;
    int accepted;
    int expect_len;
    clear_counts();
    serial++;

    @(posedge mac_clk);
    #0.1;
    sent = 0;
    while (sent < k) begin
      drive_beat(serial, sent);
      @(posedge mac_clk);
      if (rx_tready) sent++;
      #0.1;
    end
    rx_tvalid = 1'b0;
    rx_tlast  = 1'b0;
    accepted  = (k == BEATS) ? FRAME_BYTES : 8 * k;

    mac_rst = 1'b1;
    repeat (3) @(posedge mac_clk);
    #0.1 mac_rst = 1'b0;
    wait (!port_rst_core && !mac_busy);
    repeat (40) @(posedge clk_core);

    // expected outcome from the bytes the MAC handed over
    expect_len = accepted;
    if (frame_ends != 1) begin
      $error("k=%0d: the frame ended %0d times on the beat stream", k, frame_ends);
      errors++;
    end
    if (k < BEATS && frame_end_errors != 1) begin
      $error("k=%0d: the cut frame did not end with an error", k);
      errors++;
    end
    if (k == BEATS && frame_end_errors != 0) begin
      $error("k=%0d: a frame received whole ended with an error", k);
      errors++;
    end
    if (records != ((k == BEATS) ? 1 : 0)) begin
      $error("k=%0d: %0d receive time stamp records", k, records);
      errors++;
    end
    if (expect_len < 64) begin
      if (runts != 1 || runt_errors != 1 || tails != 0) begin
        $error("k=%0d: %0d runt events (%0d with error) and %0d tails, expected one errored runt",
               k, runts, runt_errors, tails);
        errors++;
      end
    end else begin
      if (tails != 1 || runts != 0) begin
        $error("k=%0d: %0d tails and %0d runts, expected one tail", k, tails, runts);
        errors++;
      end else begin
        if (tail_len != expect_len) begin
          $error("k=%0d: tail length %0d, expected %0d", k, tail_len, expect_len);
          errors++;
        end
        if (tail_err != (k < BEATS)) begin
          $error("k=%0d: tail error flag %0d", k, tail_err);
          errors++;
        end
      end
    end
  endtask

  localparam int OFFER_NEXT = 0;
  localparam int OFFER_LAST = 1;
  localparam int OFFER_FRAME = 2;
  localparam int OFFER_ROUNDS = 2;
  localparam int RELEASE_CYCLES = 15;

  string offer_names[3] = '{"next beat", "last beat", "next frame"};
  int    slowest_release;

  // frame serial sent up to beat k, then mac_rst with the partner still offering: the next beat
  // or the last beat until the port logic runs again, or the first beat of the next frame until
  // it is taken, followed by the rest of that frame
  task automatic offer_through(input int k, input int offer);
    int         start;
    int         expect_taken;
    frame_end_t expected[$];
    int         expected_seqids[$];
    int         expected_errors;
    int         release_cycles;
    string      where;
    clear_counts();
    serial += 2;
    $sformat(where, "k=%0d, %s", k, offer_names[offer]);
    start = taken_count;

    @(posedge mac_clk);
    #0.1;
    while (taken_count - start < k) begin
      drive_beat(serial, taken_count - start);
      @(posedge mac_clk);
      #0.1;
    end

    case (offer)
      OFFER_NEXT: drive_beat(serial, k);
      OFFER_LAST: drive_beat(serial, BEATS - 1);
      default: drive_beat(serial + 1, 0);
    endcase
    mac_rst = 1'b1;
    repeat (3) @(posedge mac_clk);
    #0.1 mac_rst = 1'b0;

    if (offer == OFFER_FRAME) begin
      while (taken_count - start == k) begin
        @(posedge mac_clk);
        #0.1;
      end
      while (taken_count - start - k < BEATS) begin
        drive_beat(serial + 1, taken_count - start - k);
        @(posedge mac_clk);
        #0.1;
      end
    end else begin
      while (mac_busy) begin
        @(posedge mac_clk);
        #0.1;
      end
    end
    rx_tvalid = 1'b0;
    rx_tlast  = 1'b0;
    wait (!port_rst_core && !mac_busy);
    repeat (60) @(posedge clk_core);

    // expected from the beats transferred before the reset and the frame offered across it
    if (k == BEATS) begin
      expected.push_back('{runt: 1'b0, error: 1'b0, length: FRAME_BYTES});
      expected_seqids.push_back(serial);
    end else if (k > 0 && 8 * k < 64) begin
      expected.push_back('{runt: 1'b1, error: 1'b1, length: 0});
    end else if (k > 0) begin
      expected.push_back('{runt: 1'b0, error: 1'b1, length: 8 * k});
    end
    if (offer == OFFER_FRAME) begin
      expected.push_back('{runt: 1'b0, error: 1'b0, length: FRAME_BYTES});
      expected_seqids.push_back(serial + 1);
    end
    expected_errors = 0;
    foreach (expected[i]) if (expected[i].error) expected_errors++;
    expect_taken = k + ((offer == OFFER_FRAME) ? BEATS : 0);

    if (taken_count - start != expect_taken) begin
      $error("%s: %0d beats transferred at the port, expected %0d", where, taken_count - start,
             expect_taken);
      errors++;
    end
    if (taken.size() != 0 || frame_open) begin
      $error("%s: %0d transferred beats not written, frame open %0b", where, taken.size(),
             frame_open);
      errors++;
    end
    if (frame_ends != expected.size() || frame_end_errors != expected_errors) begin
      $error("%s: %0d frame ends (%0d with error) on the beat stream, expected %0d (%0d)", where,
             frame_ends, frame_end_errors, expected.size(), expected_errors);
      errors++;
    end
    if (endings != expected) begin
      $error("%s: %0d tails and runts, expected %0d", where, endings.size(), expected.size());
      foreach (endings[i])
        $display("  got %s error %0b length %0d", endings[i].runt ? "runt" : "tail",
                 endings[i].error, endings[i].length);
      foreach (expected[i])
        $display("  expected %s error %0b length %0d", expected[i].runt ? "runt" : "tail",
                 expected[i].error, expected[i].length);
      errors++;
    end
    if (record_seqids != expected_seqids) begin
      $error("%s: %0d receive time stamp records, expected %0d", where, record_seqids.size(),
             expected_seqids.size());
      errors++;
    end

    // first beat after the release in the first cycle with the unit ready
    release_cycles = ready_edge - 1 - release_edge;
    if (ready_edge < 0 || release_cycles > RELEASE_CYCLES) begin
      $error("%s: s_rx_tready rose %0d MAC cycles after the release", where, release_cycles);
      errors++;
    end
    if (release_cycles > slowest_release) slowest_release = release_cycles;
    if (offer == OFFER_FRAME && first_taken_edge != ready_edge) begin
      $error("%s: first beat after the release taken at MAC edge %0d, expected %0d", where,
             first_taken_edge, ready_edge);
      errors++;
    end
  endtask

  string test_name;
  int    checked;

  initial begin
    rst_core  = 1'b1;
    mac_rst   = 1'b1;
    rx_tvalid = 1'b0;
    rx_tdata  = '0;
    rx_tkeep  = '0;
    rx_tlast  = 1'b0;
    repeat (6) @(posedge mac_clk);
    rst_core = 1'b0;
    mac_rst  = 1'b0;
    wait (!port_rst_core && !mac_busy);
    repeat (20) @(posedge clk_core);

    port_checks = 1'b1;

    if (!$value$plusargs("test=%s", test_name)) test_name = "cut";
    if (test_name == "cut") begin
      for (int round = 0; round < ROUNDS; round++) begin
        for (int k = 1; k <= BEATS; k++) begin
          cut_after(k);
          checked++;
          repeat ($urandom_range(0, 7)) @(posedge clk_core);
        end
      end
    end else if (test_name == "offer") begin
      for (int round = 0; round < OFFER_ROUNDS; round++) begin
        for (int k = 0; k <= BEATS; k++) begin
          for (int offer = OFFER_NEXT; offer <= OFFER_FRAME; offer++) begin
            if (k == BEATS && offer != OFFER_FRAME) continue;
            offer_through(k, offer);
            checked++;
            repeat ($urandom_range(0, 7)) @(posedge clk_core);
          end
        end
      end
      $display("s_rx_tready rose at most %0d MAC cycles after the release", slowest_release);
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
