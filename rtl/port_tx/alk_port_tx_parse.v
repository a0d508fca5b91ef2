`include "alk_defs.vh"

module alk_port_tx_parse (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    accept,
    input  wire                    first,
    input  wire                    last,
    input  wire [ `ALK_DATA_W-1:0] data,
    input  wire [ `ALK_KEEP_W-1:0] keep,
    input  wire                    ptp,
    input  wire [ `ALK_TIME_W-1:0] mac_time,
    output wire                    rec_valid,
    output wire [`ALK_TSREC_W-1:0] rec_data
);

  localparam [15:0] TPID_CTAG = 16'h8100;
  localparam [15:0] TPID_STAG = 16'h88A8;
  localparam [15:0] ETYPE_PTP = 16'h88F7;
  localparam [6:0] SEQ_OFFSET = 7'd30;
  localparam [7:0] UDP_HEADER = 8'd8;

  reg  [            3:0] beat_reg;
  reg  [           63:0] prev_reg;
  reg                    outer_tag_reg;
  reg  [            7:0] header_reg;
  reg                    header_known_reg;
  reg  [            3:0] msgtype_reg;
  reg                    msgtype_ok_reg;
  reg  [           15:0] seqid_reg;
  reg                    seqid_ok_reg;
  reg                    ptp_reg;
  reg  [`ALK_TIME_W-1:0] stamp_reg;
  reg                    done_reg;

  wire [            3:0] beat;
  wire [          127:0] window;
  wire [            7:0] window_base;
  wire                   inner_tag;
  wire [            4:0] etype_index;
  wire [           15:0] etype;
  wire [            7:0] header_now;
  wire [            7:0] header;
  wire                   header_known;
  wire [            7:0] msgtype_index;
  wire [            7:0] seqid_index;
  wire                   msgtype_here;
  wire                   seqid_here;
  /* verilator lint_off UNUSEDSIGNAL */
  // the upper nibbles are the transport field and the IPv4 version
  wire [            7:0] msgtype_byte;
  wire [            7:0] l3_first;
  /* verilator lint_on UNUSEDSIGNAL */

  // the window is the previous and the current beat, byte 0 of the frame in data[7:0]
  assign beat = first ? 4'd0 : beat_reg;
  assign window = {data, prev_reg};
  assign window_base = {1'b0, beat - 4'd1, 3'b0};

  function automatic [7:0] byte_at(input [127:0] bytes, input [3:0] index);
    begin
      byte_at = bytes[index*8+:8];
    end
  endfunction

  // tags and EtherType are all inside the window of beat 2 (bytes 8 to 23)
  assign inner_tag = outer_tag_reg && ({data[7:0], data[15:8]} == TPID_CTAG);
  assign etype_index = 5'd4 + (outer_tag_reg ? 5'd4 : 5'd0) + (inner_tag ? 5'd4 : 5'd0);
  assign etype = {byte_at(window, etype_index[3:0]), byte_at(window, etype_index[3:0] + 4'd1)};
  assign l3_first = byte_at(window, etype_index[3:0] + 4'd2);
  assign header_now = (etype == ETYPE_PTP) ? {3'b0, etype_index} + 8'd10
      : {3'b0, etype_index} + 8'd10 + {2'b0, l3_first[3:0], 2'b0} + UDP_HEADER;
  assign header = (beat == 4'd2) ? header_now : header_reg;
  assign header_known = (beat == 4'd2) || ((beat > 4'd2) && header_known_reg);

  assign msgtype_index = header - window_base;
  assign seqid_index = header + {1'b0, SEQ_OFFSET} - window_base;
  // a field counts only if its bytes are present, the last beat may be partly empty
  assign msgtype_here = header_known && (msgtype_index < 8'd16)
      && ((msgtype_index < 8'd8) || keep[msgtype_index[2:0]]);
  assign seqid_here = header_known && (seqid_index < 8'd15)
      && ((seqid_index < 8'd7) || keep[seqid_index[2:0] + 3'd1]);
  assign msgtype_byte = byte_at(window, msgtype_index[3:0]);

  always @(posedge clk) begin
    if (rst) begin
      beat_reg         <= 4'd0;
      outer_tag_reg    <= 1'b0;
      header_known_reg <= 1'b0;
      msgtype_ok_reg   <= 1'b0;
      seqid_ok_reg     <= 1'b0;
      ptp_reg          <= 1'b0;
      done_reg         <= 1'b0;
    end else begin
      done_reg <= accept && last;
      if (accept) begin
        beat_reg <= (beat == 4'd15) ? beat : beat + 4'd1;
        if (first) begin
          ptp_reg          <= ptp;
          header_known_reg <= 1'b0;
          msgtype_ok_reg   <= 1'b0;
          seqid_ok_reg     <= 1'b0;
        end
        if (beat == 4'd1) begin
          outer_tag_reg <= ({data[39:32], data[47:40]} == TPID_CTAG)
                           || ({data[39:32], data[47:40]} == TPID_STAG);
        end
        if (beat == 4'd2) begin
          header_known_reg <= 1'b1;
        end
        if (msgtype_here) begin
          msgtype_ok_reg <= 1'b1;
        end
        if (seqid_here) begin
          seqid_ok_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      prev_reg <= data;
      if (first) begin
        stamp_reg <= mac_time;
      end
      if (beat == 4'd2) begin
        header_reg <= header_now;
      end
      if (msgtype_here && !msgtype_ok_reg) begin
        msgtype_reg <= msgtype_byte[3:0];
      end
      if (seqid_here && !seqid_ok_reg) begin
        seqid_reg <= {byte_at(window, seqid_index[3:0]), byte_at(window, seqid_index[3:0] + 4'd1)};
      end
    end
  end

  // the record leaves one cycle after the last beat, once every field is in
  assign rec_valid = done_reg && ptp_reg && msgtype_ok_reg && seqid_ok_reg;
  assign rec_data  = {seqid_reg, msgtype_reg, stamp_reg};

endmodule
