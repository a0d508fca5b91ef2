`include "alk_defs.vh"

module alk_ibuf_rx #(
    parameter CELL_W = 10,
    parameter TAG_W  = 5,
    parameter REC_W  = 45
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   enable,
    input  wire                   s_beat_valid,
    input  wire [`ALK_DATA_W-1:0] s_beat_data,
    input  wire [`ALK_KEEP_W-1:0] s_beat_keep,
    input  wire                   s_beat_last,
    input  wire                   s_beat_error,
    input  wire                   alloc_valid,
    input  wire [     CELL_W-1:0] alloc_cell,
    output wire                   alloc_take,
    output wire                   link_we,
    output wire [     CELL_W-1:0] link_waddr,
    output wire [     CELL_W-1:0] link_wdata,
    output wire                   stage_valid,
    input  wire                   stage_pop,
    output wire [       CELL_W:0] stage_addr,
    output wire [          255:0] stage_data,
    output wire [      TAG_W-1:0] stage_tag,
    output wire                   rec_valid,
    output wire [      REC_W-1:0] rec_data
);

  localparam LW = `ALK_LEN_W;
  localparam CNT_W = 6;
  localparam STAGE_W = 256 + CELL_W + 1 + TAG_W;
  localparam [CNT_W-1:0] MAX_CELLS = `ALK_FRAME_CELLS_MAX;
  localparam [LW-1:0] LEN_SAT = {LW{1'b1}};
  localparam [LW-1:0] MIN_FRAME = `ALK_MIN_FRAME;

  reg                in_frame_reg;
  reg                trunc_reg;
  reg  [        2:0] beat_reg;
  reg  [  CNT_W-1:0] cells_reg;
  reg  [ CELL_W-1:0] cur_cell_reg;
  reg  [ CELL_W-1:0] first_cell_reg;
  reg  [     LW-1:0] len_reg;
  reg  [  TAG_W-1:0] tag_reg;
  reg  [      255:0] word_reg;

  wire               beat;
  wire               start;
  wire [        2:0] beat_in_cell;
  wire [  CNT_W-1:0] cells;
  wire               trunc_in;
  wire               need_cell;
  wire               got_cell;
  wire               lost_cell;
  wire [ CELL_W-1:0] cell_now;
  wire [ CELL_W-1:0] first_now;
  wire [  CNT_W-1:0] cells_now;
  wire               push_word;
  wire               stage_ready;
  wire               stage_full_hit;
  wire               trunc_now;
  wire [      255:0] word_now;
  wire [        3:0] keep_bytes;
  wire [       LW:0] len_sum;
  wire [     LW-1:0] len_now;
  wire               runt_now;
  wire [STAGE_W-1:0] stage_wr;
  wire [STAGE_W-1:0] stage_rd;
  wire [        2:0] unused_count;

  assign beat = s_beat_valid && enable;
  assign start = !in_frame_reg;
  // the position, cell count and truncation clear at the last beat, so they need no start test
  assign beat_in_cell = beat_reg;
  assign cells = cells_reg;
  assign trunc_in = trunc_reg;

  // cell allocation
  assign need_cell = beat && !trunc_in && (beat_in_cell == 3'd0);
  assign got_cell = need_cell && alloc_valid && (cells != MAX_CELLS);
  assign lost_cell = need_cell && !got_cell;
  assign alloc_take = got_cell;
  assign cell_now = got_cell ? alloc_cell : cur_cell_reg;
  assign first_now = (start && got_cell) ? alloc_cell : first_cell_reg;
  assign cells_now = cells + {{(CNT_W - 1) {1'b0}}, got_cell};

  assign link_we = got_cell && (cells != {CNT_W{1'b0}});
  assign link_waddr = cur_cell_reg;
  assign link_wdata = alloc_cell;

  // word assembly
  assign word_now = ({256{beat_in_cell[1:0] == 2'd0}} & {word_reg[255:64], s_beat_data}) |
      ({256{beat_in_cell[1:0] == 2'd1}} & {word_reg[255:128], s_beat_data, word_reg[63:0]}) |
      ({256{beat_in_cell[1:0] == 2'd2}} & {word_reg[255:192], s_beat_data, word_reg[127:0]}) |
      ({256{beat_in_cell[1:0] == 2'd3}} & {s_beat_data, word_reg[191:0]});

  assign push_word = beat && !trunc_in && !lost_cell && ((beat_in_cell[1:0] == 2'd3) || s_beat_last);
  assign stage_full_hit = push_word && !stage_ready;
  assign trunc_now = trunc_in || lost_cell || stage_full_hit;
  assign stage_wr = {tag_reg, cell_now, beat_in_cell[2], word_now};

  alk_fifo #(
      .WIDTH (STAGE_W),
      .ADDR_W(2)
  ) u_stage (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(push_word),
      .wr_ready(stage_ready),
      .wr_data (stage_wr),
      .rd_valid(stage_valid),
      .rd_ready(stage_pop),
      .rd_data (stage_rd),
      .count   (unused_count)
  );

  assign stage_data = stage_rd[255:0];
  assign stage_addr = stage_rd[256+CELL_W:256];
  assign stage_tag = stage_rd[STAGE_W-1:STAGE_W-TAG_W];

  // byte count, saturating
  assign keep_bytes = {3'd0, s_beat_keep[0]} + {3'd0, s_beat_keep[1]} + {3'd0, s_beat_keep[2]} +
      {3'd0, s_beat_keep[3]} + {3'd0, s_beat_keep[4]} + {3'd0, s_beat_keep[5]} +
      {3'd0, s_beat_keep[6]} + {3'd0, s_beat_keep[7]};
  assign len_sum = {1'b0, (start ? {LW{1'b0}} : len_reg)} + {{(LW - 3) {1'b0}}, keep_bytes};
  assign len_now = len_sum[LW] ? LEN_SAT : len_sum[LW-1:0];

  // frame record at the last beat; a runt gets no verdict, the receive side sends no header for it
  assign runt_now = len_now < MIN_FRAME;
  assign rec_valid = beat && s_beat_last;
  assign rec_data = {
    tag_reg, runt_now, trunc_now, s_beat_error, len_now, cells_now, cell_now, first_now
  };

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg   <= 1'b0;
      trunc_reg      <= 1'b0;
      beat_reg       <= 3'd0;
      cells_reg      <= {CNT_W{1'b0}};
      cur_cell_reg   <= {CELL_W{1'b0}};
      first_cell_reg <= {CELL_W{1'b0}};
      len_reg        <= {LW{1'b0}};
      tag_reg        <= {TAG_W{1'b0}};
    end else if (beat) begin
      in_frame_reg   <= !s_beat_last;
      trunc_reg      <= trunc_now && !s_beat_last;
      beat_reg       <= s_beat_last ? 3'd0 : beat_in_cell + 3'd1;
      cells_reg      <= s_beat_last ? {CNT_W{1'b0}} : cells_now;
      cur_cell_reg   <= cell_now;
      first_cell_reg <= first_now;
      len_reg        <= len_now;
      if (s_beat_last) begin
        tag_reg <= tag_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat) begin
      word_reg <= word_now;
    end
  end

endmodule
