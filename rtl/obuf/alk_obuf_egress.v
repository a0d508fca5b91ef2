`include "alk_defs.vh"

module alk_obuf_egress #(
    parameter CELL_AW = 9
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      port_rst,
    input  wire [   `ALK_SLOT_W-1:0] phase,
    input  wire                      start_valid,
    input  wire                      start_channel,
    input  wire [  `ALK_CLASS_W-1:0] start_class,
    input  wire [       CELL_AW-1:0] start_cell,
    input  wire [    `ALK_LEN_W-1:0] start_len,
    input  wire                      start_ptp,
    output wire [               1:0] busy,
    output wire [2*`ALK_CLASS_W-1:0] busy_class,
    output wire                      ram_ren,
    output wire [         CELL_AW:0] ram_raddr,
    input  wire [ 4*`ALK_DATA_W-1:0] ram_rdata,
    output wire                      link_ren,
    output wire [       CELL_AW-1:0] link_raddr,
    input  wire [       CELL_AW-1:0] link_rdata,
    output wire                      done_valid,
    output wire [  `ALK_CLASS_W-1:0] done_class,
    output wire                      done_channel,
    output wire                      m_tx_valid,
    input  wire [               1:0] m_tx_ready,
    output wire                      m_tx_channel,
    output wire [   `ALK_DATA_W-1:0] m_tx_data,
    output wire [   `ALK_KEEP_W-1:0] m_tx_keep,
    output wire                      m_tx_last,
    output wire [    `ALK_TXU_W-1:0] m_tx_user
);

  localparam DW = `ALK_DATA_W;
  localparam WORD_W = 4 * DW;
  localparam LW = `ALK_LEN_W;
  localparam CW = `ALK_CLASS_W;

  // staging entry: one RAM word with its beat count, last keep and frame marks
  localparam E_DATA_LO = 0;
  localparam E_BEATS_LO = WORD_W;
  localparam E_KEEP_LO = WORD_W + 2;
  localparam E_LAST = WORD_W + 10;
  localparam E_FIRST = WORD_W + 11;
  localparam E_CLASS_LO = WORD_W + 12;
  localparam E_PTP = WORD_W + 15;
  localparam ENTRY_W = WORD_W + 16;

  localparam STAGE_AW = 2;
  localparam [STAGE_AW:0] ROOM_LIMIT = 2;

  localparam [`ALK_SLOT_W-1:0] PH_READ0 = 3'd0;

  // readers, one per channel
  reg  [               1:0] active_reg;
  reg  [            CW-1:0] class_reg      [0:1];
  reg  [       CELL_AW-1:0] cell_reg       [0:1];
  reg  [            LW-1:0] left_reg       [0:1];
  reg  [               1:0] first_reg;
  reg  [               1:0] ptp_reg;
  reg                       read_turn_reg;

  // cell read in flight
  reg                       go_reg;
  reg                       go_ch_reg;
  reg                       go_two_reg;
  reg                       go_more_reg;
  reg                       word1_push_reg;
  reg  [ENTRY_W-WORD_W-1:0] meta0_reg;
  reg  [ENTRY_W-WORD_W-1:0] meta1_reg;

  wire [        STAGE_AW:0] stage_count    [0:1];
  wire [               1:0] stage_valid;
  wire [       ENTRY_W-1:0] stage_data     [0:1];
  wire [               1:0] stage_pop;
  wire [               1:0] stage_push;
  wire [       ENTRY_W-1:0] push_data;

  reg  [               1:0] beat_reg       [0:1];
  reg                       out_turn_reg;

  assign busy = active_reg;
  assign busy_class = {class_reg[1], class_reg[0]};

  // cell pick, alternating when both channels have room
  wire [1:0] can_read;
  assign can_read[0] = active_reg[0] && (stage_count[0] <= ROOM_LIMIT);
  assign can_read[1] = active_reg[1] && (stage_count[1] <= ROOM_LIMIT);

  wire pick_ch = (&can_read) ? read_turn_reg : can_read[1];
  wire pick = (phase == PH_READ0) && (|can_read) && !port_rst;

  wire [LW-1:0] pick_left = left_reg[pick_ch];
  wire pick_two = (pick_left > 11'd32);
  wire pick_more = (pick_left > 11'd64);

  // byte count of a word, mod 32, so that 0 stands for a full word
  wire [4:0] bytes0 = pick_two ? 5'd0 : pick_left[4:0];
  wire [4:0] bytes1 = pick_more ? 5'd0 : pick_left[4:0];

  function [ENTRY_W-WORD_W-1:0] word_meta;
    input [4:0] bytes;
    input last;
    input first;
    input [CW-1:0] cls;
    input ptp;
    reg [1:0] beats_m1;
    reg [7:0] keep;
    begin
      beats_m1 = (bytes[2:0] == 3'd0) ? bytes[4:3] - 2'd1 : bytes[4:3];
      keep = (bytes[2:0] == 3'd0) ? 8'hff : (8'hff >> (4'd8 - {1'b0, bytes[2:0]}));
      word_meta = {ptp, cls, first, last, keep, beats_m1};
    end
  endfunction

  always @(posedge clk) begin
    if (rst || port_rst) begin
      go_reg         <= 1'b0;
      go_ch_reg      <= 1'b0;
      go_two_reg     <= 1'b0;
      go_more_reg    <= 1'b0;
      word1_push_reg <= 1'b0;
      read_turn_reg  <= 1'b0;
      meta0_reg      <= {(ENTRY_W - WORD_W) {1'b0}};
      meta1_reg      <= {(ENTRY_W - WORD_W) {1'b0}};
    end else begin
      go_reg         <= pick;
      word1_push_reg <= go_reg && go_two_reg;
      if (pick) begin
        go_ch_reg <= pick_ch;
        go_two_reg <= pick_two;
        go_more_reg <= pick_more;
        meta0_reg <= word_meta(
            bytes0, !pick_two, first_reg[pick_ch], class_reg[pick_ch], ptp_reg[pick_ch]
        );
        meta1_reg <= word_meta(bytes1, !pick_more, 1'b0, class_reg[pick_ch], ptp_reg[pick_ch]);
        if (&can_read) begin
          read_turn_reg <= !pick_ch;
        end
      end
    end
  end

  // cell RAM reads: word 0 at the pick, word 1 and the next link one cycle later
  assign ram_ren = pick || (go_reg && go_two_reg);
  assign ram_raddr = pick ? {cell_reg[pick_ch], 1'b0} : {cell_reg[go_ch_reg], 1'b1};
  assign link_ren = go_reg && go_more_reg;
  assign link_raddr = cell_reg[go_ch_reg];

  assign done_valid = go_reg && !go_more_reg;
  assign done_class = class_reg[go_ch_reg];
  assign done_channel = go_ch_reg;

  // reader state
  wire cell_done = go_reg;
  reg next_pending_reg;

  integer ch;
  always @(posedge clk) begin
    if (rst || port_rst) begin
      active_reg       <= 2'b00;
      first_reg        <= 2'b00;
      ptp_reg          <= 2'b00;
      next_pending_reg <= 1'b0;
      for (ch = 0; ch < 2; ch = ch + 1) begin
        class_reg[ch] <= {CW{1'b0}};
        cell_reg[ch]  <= {CELL_AW{1'b0}};
        left_reg[ch]  <= {LW{1'b0}};
      end
    end else begin
      if (start_valid) begin
        active_reg[start_channel] <= 1'b1;
        class_reg[start_channel]  <= start_class;
        cell_reg[start_channel]   <= start_cell;
        left_reg[start_channel]   <= start_len;
        first_reg[start_channel]  <= 1'b1;
        ptp_reg[start_channel]    <= start_ptp;
      end
      if (cell_done) begin
        first_reg[go_ch_reg] <= 1'b0;
        left_reg[go_ch_reg]  <= go_more_reg ? left_reg[go_ch_reg] - 11'd64 : {LW{1'b0}};
        if (!go_more_reg) begin
          active_reg[go_ch_reg] <= 1'b0;
        end
      end
      next_pending_reg <= cell_done && go_more_reg;
      if (next_pending_reg) begin
        cell_reg[go_ch_reg] <= link_rdata;
      end
    end
  end

  // staging buffers
  assign push_data = word1_push_reg ? {meta1_reg, ram_rdata} : {meta0_reg, ram_rdata};
  assign stage_push[0] = (go_reg || word1_push_reg) && (go_ch_reg == 1'b0) && !port_rst;
  assign stage_push[1] = (go_reg || word1_push_reg) && (go_ch_reg == 1'b1) && !port_rst;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_stage
      /* verilator lint_off PINCONNECTEMPTY */
      // write-side ready is not needed: a cell is read only with room for both words
      alk_fifo #(
          .WIDTH (ENTRY_W),
          .ADDR_W(STAGE_AW)
      ) u_stage (
          .clk     (clk),
          .rst     (rst || port_rst),
          .wr_valid(stage_push[g]),
          .wr_ready(),
          .wr_data (push_data),
          .rd_valid(stage_valid[g]),
          .rd_ready(stage_pop[g]),
          .rd_data (stage_data[g]),
          .count   (stage_count[g])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // beat output, both channels sharing one bus
  wire [1:0] offer = stage_valid & m_tx_ready & {2{!port_rst}};
  wire out_ch = (&offer) ? out_turn_reg : offer[1];
  wire [ENTRY_W-1:0] out_entry = stage_data[out_ch];
  wire [1:0] out_beat = beat_reg[out_ch];
  wire out_word_end = (out_beat == out_entry[E_BEATS_LO+:2]);
  wire moved = |offer;

  assign m_tx_valid = moved;
  assign m_tx_channel = out_ch;
  assign m_tx_data = out_entry[E_DATA_LO+out_beat*DW+:DW];
  assign m_tx_keep = out_word_end ? out_entry[E_KEEP_LO+:8] : 8'hff;
  assign m_tx_last = out_word_end && out_entry[E_LAST];
  assign m_tx_user[`ALK_TXU_CLASS] = out_entry[E_CLASS_LO+:CW];
  assign m_tx_user[`ALK_TXU_PTP] = out_entry[E_PTP];
  assign m_tx_user[`ALK_TXU_FIRST] = out_entry[E_FIRST] && (out_beat == 2'd0);

  assign stage_pop[0] = moved && (out_ch == 1'b0) && out_word_end;
  assign stage_pop[1] = moved && (out_ch == 1'b1) && out_word_end;

  always @(posedge clk) begin
    if (rst || port_rst) begin
      beat_reg[0]  <= 2'd0;
      beat_reg[1]  <= 2'd0;
      out_turn_reg <= 1'b0;
    end else if (moved) begin
      beat_reg[out_ch] <= out_word_end ? 2'd0 : out_beat + 2'd1;
      if (&offer) begin
        out_turn_reg <= !out_ch;
      end
    end
  end

endmodule
