`include "alk_defs.vh"

module alk_obuf_space_formal (
    input logic                             clk,
    input logic                             rst,
    input logic                             enable,
    input logic                             force_ready,
    input logic [`ALK_NUM_CLASSES*10-1:0]   cfg_class_min_in,
    input logic                             reserve_valid,
    input logic [        `ALK_CLASS_W-1:0]  reserve_class,
    input logic [                     5:0]  reserve_cells,
    input logic                             release_valid,
    input logic [        `ALK_CLASS_W-1:0]  release_class,
    input logic [                     9:0]  release_cells
);

  localparam int NC = `ALK_NUM_CLASSES;
  localparam int CW = `ALK_CLASS_W;
  localparam int CELLS = 512;
  localparam int FRAME_CELLS = `ALK_FRAME_CELLS_MAX;
  localparam int HELD_W = 11;

  logic [NC-1:0] ready;
  logic [NC*10-1:0] cfg_class_min;

  alk_obuf_space #(
      .NUM_CELLS(CELLS),
      .COUNT_W  (10)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .enable       (enable),
      .force_ready  (force_ready),
      .cfg_class_min(cfg_class_min),
      .reserve_valid(reserve_valid),
      .reserve_class(reserve_class),
      .reserve_cells(reserve_cells),
      .release_valid(release_valid),
      .release_class(release_class),
      .release_cells(release_cells),
      .ready        (ready)
  );

  // start in reset
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (rst);
  end

  // class minimums are static, chosen once, and fit the buffer
  always @(posedge clk) begin
    if (!started) cfg_class_min <= cfg_class_min_in;
  end

  logic [12:0] min_sum;

  always_comb begin
    min_sum = '0;
    for (int c = 0; c < NC; c++) min_sum += 13'(cfg_class_min[c*10+:10]);
  end

  always @* assume (min_sum <= 13'(CELLS));

  // enable follows the init sweep, so it rises late after reset and stays high
  logic [2:0] since_rst;
  logic       prev_enable;

  always @(posedge clk) begin
    if (rst) since_rst <= '0;
    else if (since_rst != 3'd7) since_rst <= since_rst + 3'd1;
    prev_enable <= enable && !rst;
  end

  always @* begin
    if (since_rst < 3'd4) assume (!enable);
    if (prev_enable && !rst) assume (enable);
  end

  // ready seen high, without a forced ready, since the last first cell was reflected. The
  // scheduler's first-cell lock makes every first cell wait for such a sample of its class.
  logic          prev_force;
  logic          prev_reserve;
  logic [NC-1:0] ready_since;

  always @(posedge clk) begin
    prev_force   <= force_ready;
    prev_reserve <= reserve_valid && !rst;
    if (rst || reserve_valid || prev_reserve) ready_since <= '0;
    else if (!prev_force) ready_since <= ready_since | ready;
  end

  // cells held per class, as the sender and the release logic know them
  logic [HELD_W-1:0] held[NC];
  logic        prev_release_valid;
  logic [CW-1:0] prev_release_class;
  logic [9:0]  prev_release_cells;

  always @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NC; c++) held[c] <= '0;
      prev_release_valid <= 1'b0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        held[c] <= held[c] + ((reserve_valid && reserve_class == CW'(c)) ? HELD_W'(reserve_cells) : '0) -
            ((release_valid && release_class == CW'(c)) ? HELD_W'(release_cells) : '0);
      end
      prev_release_valid <= release_valid;
    end
    prev_release_class <= release_class;
    prev_release_cells <= release_cells;
  end

  always @* begin
    if (reserve_valid) begin
      assume (!rst && since_rst == 3'd7);
      assume (reserve_cells <= 6'(FRAME_CELLS));
      assume (ready_since[reserve_class]);
      assume (!prev_release_valid);
      assume (!release_valid);
    end
    if (release_valid) begin
      assume (HELD_W'(release_cells) <= held[release_class]);
    end
  end

  // counters of the unit
  logic [12:0] guar_sum;
  logic [12:0] shared_sum;
  logic [NC-1:0] class_ok;
  logic [NC-1:0] guar_ok;
  logic [NC-1:0] room_ok;

  always_comb begin
    guar_sum   = '0;
    shared_sum = '0;
    for (int c = 0; c < NC; c++) begin
      automatic logic [HELD_W-1:0] pending = (prev_release_valid && prev_release_class == CW'(c)) ?
          HELD_W'(prev_release_cells) : '0;
      guar_sum += 13'(dut.guar_used_reg[c]);
      shared_sum += 13'(dut.shared_class_reg[c]);
      class_ok[c] = (HELD_W'(dut.guar_used_reg[c]) + HELD_W'(dut.shared_class_reg[c]) == held[c] + pending);
      guar_ok[c] = (dut.guar_used_reg[c] <= cfg_class_min[c*10+:10]);
      room_ok[c] = !ready_since[c] ||
          HELD_W'(dut.avail_reg[c]) + HELD_W'(dut.shared_free_clip) >= HELD_W'(FRAME_CELLS);
    end
  end

  always @(posedge clk) begin
    if (started && !rst) begin
      a_reserve_fits : assert (!reserve_valid ||
          HELD_W'(reserve_cells) <= HELD_W'(dut.reserve_avail) + HELD_W'(dut.shared_free_clip));
      a_pool_size : assert (since_rst != 3'd7 ||
          (dut.min_sum_reg == min_sum && 13'(dut.shared_size_reg) == 13'(CELLS) - min_sum));
      a_release_copy : assert (prev_release_valid == dut.release_valid_reg &&
          (!prev_release_valid || (prev_release_class == dut.release_class_reg &&
          prev_release_cells == dut.release_cells_reg)));
      a_room_kept : assert (room_ok == '1);
      a_held_matches : assert (class_ok == '1);
      a_guar_within_min : assert (guar_ok == '1);
      a_shared_sum : assert (shared_sum == 13'(dut.shared_used_reg));
      a_shared_within_pool : assert (since_rst != 3'd7 || dut.shared_used_reg <= dut.shared_size_reg);
      a_held_within_buffer : assert (guar_sum + shared_sum <= 13'(CELLS));
      a_release_no_underflow : assert (!prev_release_valid ||
          HELD_W'(prev_release_cells) <= HELD_W'(dut.guar_used_reg[prev_release_class]) +
          HELD_W'(dut.shared_class_reg[prev_release_class]));
    end
  end

  always @(posedge clk) begin
    if (started && !rst) begin
      c_shared_spill : cover (reserve_valid && reserve_cells == 6'(FRAME_CELLS) &&
          dut.reserve_avail < 10'(FRAME_CELLS) && dut.shared_free_clip < 10'(2 * FRAME_CELLS));
      c_tight_fit : cover (reserve_valid &&
          HELD_W'(reserve_cells) == HELD_W'(dut.reserve_avail) + HELD_W'(dut.shared_free_clip));
    end
  end

endmodule
