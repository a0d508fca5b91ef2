`include "alk_defs.vh"

module alk_tsel_walker_land #(
    parameter ENTRY_W = 42
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    land_valid,
    output wire                    land_ready,
    input  wire [`ALK_STIME_W-1:0] land_start,
    input  wire [`ALK_STIME_W-1:0] land_from,
    input  wire                    land_bank,
    input  wire [             7:0] land_last,
    input  wire                    land_idle,
    input  wire [`ALK_EPOCH_W-1:0] land_epoch,
    output wire                    read_req,
    output wire [             8:0] read_addr,
    input  wire                    read_grant,
    input  wire [     ENTRY_W-1:0] read_data,
    output wire                    found_valid,
    output wire [`ALK_STIME_W-1:0] found_start,
    output wire [`ALK_STIME_W-1:0] found_from,
    output wire                    found_bank,
    output wire [             7:0] found_last,
    output wire [`ALK_EPOCH_W-1:0] found_epoch,
    output wire [             7:0] found_index,
    output wire [            33:0] found_acc
);

  localparam TW = `ALK_STIME_W;
  localparam HW = TW / 2;
  localparam EW = `ALK_EPOCH_W;
  // offsets within a cycle, as in the list execute
  localparam RW = 34;
  localparam [RW-1:0] REL_MAX = {RW{1'b1}};
  localparam LOW_W = RW / 2;
  localparam QW = HW / 2;

  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_REL_LO = 3'd1;
  localparam [2:0] F_REL_HI = 3'd2;
  localparam [2:0] F_READ = 3'd3;
  localparam [2:0] F_DRAIN = 3'd4;

  reg [2:0] state_reg;
  reg found_valid_reg;
  reg [TW-1:0] start_reg;
  reg [TW-1:0] from_reg;
  reg bank_reg;
  reg [7:0] last_reg;
  reg [EW-1:0] epoch_reg;
  // differences of the 16-bit parts, each upper one with and without the borrow in
  reg [QW:0] rel_part_reg[0:3];
  reg [QW:0] rel_part_less_reg[1:3];
  reg [RW-1:0] rel_reg;
  reg [8:0] issue_index_reg;
  reg data_valid_reg;
  reg [7:0] data_index_reg;
  reg interval_valid_reg;
  reg [7:0] interval_index_reg;
  reg [HW-1:0] interval_reg;
  reg sum_valid_reg;
  reg [7:0] sum_index_reg;
  reg [RW-1:0] sum_reg;
  reg [RW-1:0] before_reg;
  reg hit_seen_reg;
  reg [7:0] hit_index_reg;
  reg [RW-1:0] hit_acc_reg;

  wire [QW:0] rel_part1 = rel_part_reg[0][QW] ? rel_part_less_reg[1] : rel_part_reg[1];
  wire [QW:0] rel_part2 = rel_part1[QW] ? rel_part_less_reg[2] : rel_part_reg[2];
  wire [QW:0] rel_part3 = rel_part2[QW] ? rel_part_less_reg[3] : rel_part_reg[3];
  wire [HW-1:0] rel_high = {rel_part3[QW-1:0], rel_part2[QW-1:0]};
  wire [HW-1:0] rel_low = {rel_part1[QW-1:0], rel_part_reg[0][QW-1:0]};
  // running sum in two halves, the upper one formed for both carries beside the lower
  wire [LOW_W:0] sum_low = {1'b0, sum_reg[LOW_W-1:0]} + {1'b0, interval_reg[LOW_W-1:0]};
  wire [RW-LOW_W:0] sum_high_0 = {1'b0, sum_reg[RW-1:LOW_W]} +
      {{(RW - HW + 1) {1'b0}}, interval_reg[HW-1:LOW_W]};
  wire [RW-LOW_W:0] sum_high_1 = {1'b0, sum_reg[RW-1:LOW_W]} +
      {{(RW - HW + 1) {1'b0}}, interval_reg[HW-1:LOW_W]} + 1'b1;
  wire [RW-LOW_W:0] sum_high = sum_low[LOW_W] ? sum_high_1 : sum_high_0;
  wire [RW:0] sum_next = {sum_high, sum_low[LOW_W-1:0]};
  wire            issue = (state_reg == F_READ) && !hit_seen_reg && !issue_index_reg[8] &&
      (issue_index_reg[7:0] <= last_reg);
  wire hit = sum_valid_reg && !hit_seen_reg && ((sum_reg > rel_reg) || (sum_index_reg == last_reg));
  wire pipe_busy = data_valid_reg || interval_valid_reg || sum_valid_reg;
  integer part;
  wire unused_data = &{1'b0, read_data[9:0], rel_part3[QW]};

  assign land_ready  = (state_reg == F_IDLE);
  assign read_req    = issue;
  assign read_addr   = {bank_reg, issue_index_reg[7:0]};
  assign found_valid = found_valid_reg;
  assign found_start = start_reg;
  assign found_from  = from_reg;
  assign found_bank  = bank_reg;
  assign found_last  = last_reg;
  assign found_epoch = epoch_reg;
  assign found_index = hit_index_reg;
  assign found_acc   = hit_acc_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= F_IDLE;
      found_valid_reg <= 1'b0;
    end else begin
      case (state_reg)
        F_IDLE: begin
          if (land_valid) begin
            found_valid_reg <= 1'b0;
            state_reg       <= land_idle ? F_IDLE : F_REL_LO;
          end
        end
        F_REL_LO: state_reg <= F_REL_HI;
        F_REL_HI: state_reg <= F_READ;
        F_READ: begin
          if (hit_seen_reg) begin
            state_reg <= F_DRAIN;
          end
        end
        default: begin
          if (!pipe_busy) begin
            found_valid_reg <= 1'b1;
            state_reg       <= F_IDLE;
          end
        end
      endcase
    end
  end

  // offset of the landing into its cycle, zero before the start and saturated past the range
  always @(posedge clk) begin
    if (state_reg == F_IDLE && land_valid) begin
      start_reg <= land_start;
      from_reg  <= land_from;
      bank_reg  <= land_bank;
      last_reg  <= land_last;
      epoch_reg <= land_epoch;
    end
    if (state_reg == F_REL_LO) begin
      rel_part_reg[0] <= {1'b0, from_reg[QW-1:0]} - {1'b0, start_reg[QW-1:0]};
      for (part = 1; part < 4; part = part + 1) begin
        rel_part_reg[part] <= {1'b0, from_reg[part*QW+:QW]} - {1'b0, start_reg[part*QW+:QW]};
        rel_part_less_reg[part] <= {1'b0, from_reg[part*QW+:QW]} - {1'b0, start_reg[part*QW+:QW]} -
            {{QW{1'b0}}, 1'b1};
      end
    end
    if (state_reg == F_REL_HI) begin
      if (rel_high[HW-1]) begin
        rel_reg <= {RW{1'b0}};
      end else if (rel_high[HW-1:RW-HW] != {(TW - RW) {1'b0}}) begin
        rel_reg <= REL_MAX;
      end else begin
        rel_reg <= {rel_high[RW-HW-1:0], rel_low};
      end
    end
  end

  // one read per granted cycle, then register, running sum and compare
  always @(posedge clk) begin
    if (rst || state_reg == F_IDLE) begin
      data_valid_reg     <= 1'b0;
      interval_valid_reg <= 1'b0;
      sum_valid_reg      <= 1'b0;
      hit_seen_reg       <= 1'b0;
    end else begin
      data_valid_reg     <= issue && read_grant;
      interval_valid_reg <= data_valid_reg;
      sum_valid_reg      <= interval_valid_reg;
      if (hit) begin
        hit_seen_reg <= 1'b1;
      end
    end

    if (state_reg == F_REL_HI) begin
      issue_index_reg <= 9'd0;
      sum_reg         <= {RW{1'b0}};
    end else begin
      if (issue && read_grant) begin
        issue_index_reg <= issue_index_reg + 9'd1;
      end
      if (interval_valid_reg) begin
        sum_reg    <= sum_next[RW] ? REL_MAX : sum_next[RW-1:0];
        before_reg <= sum_reg;
      end
    end

    data_index_reg     <= issue_index_reg[7:0];
    interval_index_reg <= data_index_reg;
    interval_reg       <= read_data[ENTRY_W-1:10];
    sum_index_reg      <= interval_index_reg;
    if (hit) begin
      hit_index_reg <= sum_index_reg;
      hit_acc_reg   <= before_reg;
    end
  end

endmodule
