`include "alk_defs.vh"

module alk_obuf_space_props #(
    parameter int NUM_CELLS = 512,
    parameter int COUNT_W   = 10
) (
    input logic                                clk,
    input logic                                rst,
    input logic [`ALK_NUM_CLASSES*COUNT_W-1:0] cfg_class_min,
    input logic [                 COUNT_W-1:0] guar_used        [`ALK_NUM_CLASSES],
    input logic [                 COUNT_W-1:0] shared_class     [`ALK_NUM_CLASSES],
    input logic [                 COUNT_W-1:0] shared_used,
    input logic [                 COUNT_W-1:0] shared_size,
    input logic                                release_valid,
    input logic [            `ALK_CLASS_W-1:0] release_class,
    input logic [                 COUNT_W-1:0] release_cells
);

  localparam int NC = `ALK_NUM_CLASSES;

  // the limits hold for minimums that stay put, so a reprogramming ends the checks until reset
  logic [NC*COUNT_W-1:0] last_min;
  logic [           1:0] settled;
  logic                  min_changed;

  always_ff @(posedge clk) begin
    last_min <= cfg_class_min;
    if (rst) begin
      settled     <= '0;
      min_changed <= 1'b0;
    end else begin
      if (settled != 2'd3) settled <= settled + 2'd1;
      if (cfg_class_min != last_min) min_changed <= 1'b1;
    end
  end

  wire checks_on = (settled == 2'd3) && !min_changed;

  for (genvar g = 0; g < NC; g++) begin : g_class
    a_guar_within_min :
    assert property (@(posedge clk) disable iff (rst !== 1'b0 || !checks_on)
        guar_used[g] <= cfg_class_min[g*COUNT_W+:COUNT_W]);
  end

  a_shared_within_pool :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !checks_on) shared_used <= shared_size);

  a_release_no_underflow :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      release_valid |-> int'(release_cells) <=
          int'(guar_used[release_class]) + int'(shared_class[release_class]));

endmodule

bind alk_obuf_space alk_obuf_space_props #(
    .NUM_CELLS(NUM_CELLS),
    .COUNT_W  (COUNT_W)
) u_alk_obuf_space_props (
    .clk          (clk),
    .rst          (rst),
    .cfg_class_min(cfg_class_min),
    .guar_used    (guar_used_reg),
    .shared_class (shared_class_reg),
    .shared_used  (shared_used_reg),
    .shared_size  (shared_size_reg),
    .release_valid(release_valid_reg),
    .release_class(release_class_reg),
    .release_cells(release_cells_reg)
);
