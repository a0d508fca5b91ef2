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

  // what the core side shows of the frame
  int frame_beats;
  int frame_ends;
  int frame_end_errors;
  int tails;
  int tail_len;
  bit tail_err;
  int runts;
  int runt_errors;
  int records;

  always @(posedge clk_core) begin
    if (beat_valid) begin
      frame_beats++;
      if (beat_last) begin
        frame_ends++;
        if (beat_error) frame_end_errors++;
      end
    end
    if (tail_valid) begin
      tails++;
      tail_len = tail_data[`ALK_TAIL_LEN];
      tail_err = tail_data[`ALK_TAIL_ERR];
    end
    if (rxts_valid) records++;
    if (runt) begin
      runts++;
      if (runt_error) runt_errors++;
    end
  end

  int errors;

  // a PTP Sync frame over layer 2, so that a frame received whole gives a receive time stamp record
  function automatic logic [63:0] beat_of(input int index);
    logic [7:0] frame_byte;
    for (int j = 0; j < 8; j++) begin
      case (8 * index + j)
        12: frame_byte = 8'h88;
        13: frame_byte = 8'hF7;
        14: frame_byte = 8'h00;
        default: frame_byte = 8'(8 * index + j + 1);
      endcase
      beat_of[8*j+:8] = frame_byte;
    end
  endfunction

  // one 200-byte frame, with mac_rst raised in the MAC cycle after the edge that transfers
  // beat k and held for three cycles; k = BEATS cuts nothing
  task automatic cut_after(input int k);
    int sent;
    int accepted;
    int expect_len;
    frame_beats = 0;
    frame_ends = 0;
    frame_end_errors = 0;
    tails = 0;
    runts = 0;
    runt_errors = 0;
    records = 0;
    tail_len = -1;
    tail_err = 0;

    @(posedge mac_clk);
    #0.1;
    sent = 0;
    while (sent < k) begin
      rx_tvalid = 1'b1;
      rx_tdata  = beat_of(sent);
      rx_tkeep  = (sent == BEATS - 1 && FRAME_BYTES % 8 != 0) ? 8'((1 << (FRAME_BYTES % 8)) - 1) :
          8'hff;
      rx_tlast  = (sent == BEATS - 1);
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

    for (int round = 0; round < ROUNDS; round++) begin
      for (int k = 1; k <= BEATS; k++) begin
        cut_after(k);
        repeat ($urandom_range(0, 7)) @(posedge clk_core);
      end
    end

    if (errors == 0) begin
      $display("%0d cut points checked", ROUNDS * BEATS);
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
