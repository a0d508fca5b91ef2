`include "alk_defs.vh"
`include "alk_tsel.vh"

module alk_tsel_queue (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        push,
    input  wire [    `ALK_CLASS_W-1:0] push_class,
    input  wire [      `ALK_LEN_W-1:0] push_len,
    input  wire                        start,
    input  wire [`ALK_TS_CONTROL_W-1:0] start_delay,
    input  wire                        flush,
    output wire [                 1:0] count,
    output wire [    `ALK_CLASS_W-1:0] head_class,
    output wire [`ALK_TS_DURATION_W-1:0] head_duration,
    output wire [`ALK_TS_DURATION_W-1:0] next_duration,
    output wire [    `ALK_CLASS_W-1:0] next_class,
    output wire [                 1:0] flush_frames,
    output wire [`ALK_NUM_CLASSES-1:0] queued_class,
    output wire [`ALK_NUM_CLASSES-1:0] sending_class,
    output wire [`ALK_TS_DURATION_W-1:0] remaining,
    output wire [    `ALK_CLASS_W-1:0] current_class,
    output wire                        launch,
    output wire [      `ALK_LEN_W-1:0] launch_len
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam DW = `ALK_TS_DURATION_W;

  // fetched frames not yet launched, entry 0 is the head
  reg  [   1:0] count_reg;
  reg  [CW-1:0] class_reg          [0:1];
  reg  [LW-1:0] len_reg            [0:1];

  // the frame on the wire
  reg  [CW-1:0] current_class_reg;
  reg  [DW-1:0] remaining_reg;
  reg  [DW-1:0] frame_left_reg;
  reg           launch_reg;
  reg  [LW-1:0] launch_len_reg;

`include "alk_tsel_duration.vh"

  assign count = count_reg;
  assign head_class = class_reg[0];
  assign head_duration = frame_duration(len_reg[0]);
  assign next_duration = frame_duration(len_reg[1]);
  assign next_class = class_reg[1];
  assign remaining = remaining_reg;
  assign current_class = current_class_reg;
  assign launch = launch_reg;
  assign launch_len = launch_len_reg;

  // a flush takes the head frame, with the frame behind it when that is of the same class, since a
  // class queue gets back only its oldest frames
  assign flush_frames = ((count_reg == 2'd2) && (class_reg[1] == class_reg[0])) ? 2'd2 : 2'd1;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_class
      assign queued_class[c] = ((count_reg != 2'd0) && (class_reg[0] == c))
          || ((count_reg == 2'd2) && (class_reg[1] == c));
      assign sending_class[c] = (frame_left_reg != {DW{1'b0}}) && (current_class_reg == c);
    end
  endgenerate

  // launch and the frame on the wire; the line is taken for the control frames that go ahead of
  // the frame as well, while the frame itself counts as sending for its own duration
  always @(posedge clk) begin
    if (rst) begin
      current_class_reg <= {CW{1'b0}};
      remaining_reg     <= {DW{1'b0}};
      frame_left_reg    <= {DW{1'b0}};
      launch_reg        <= 1'b0;
    end else begin
      launch_reg <= start;
      if (start) begin
        current_class_reg <= class_reg[0];
        remaining_reg     <= head_duration + {{(DW - `ALK_TS_CONTROL_W) {1'b0}}, start_delay};
        frame_left_reg    <= head_duration;
      end else begin
        if (remaining_reg != {DW{1'b0}}) begin
          remaining_reg <= remaining_reg - 1'b1;
        end
        if (frame_left_reg != {DW{1'b0}}) begin
          frame_left_reg <= frame_left_reg - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      launch_len_reg <= len_reg[0];
    end
  end

  // pop on launch or flush, push on fetch
  always @(posedge clk) begin
    if (rst) begin
      count_reg <= 2'd0;
    end else if (flush) begin
      count_reg <= count_reg - flush_frames;
    end else begin
      count_reg <= count_reg + {1'b0, push} - {1'b0, start};
    end
  end

  always @(posedge clk) begin
    if (start || flush) begin
      class_reg[0] <= class_reg[1];
      len_reg[0]   <= len_reg[1];
    end
    if (push) begin
      if ((count_reg == 2'd0) || (start && (count_reg == 2'd1))) begin
        class_reg[0] <= push_class;
        len_reg[0]   <= push_len;
      end else begin
        class_reg[1] <= push_class;
        len_reg[1]   <= push_len;
      end
    end
  end

endmodule
