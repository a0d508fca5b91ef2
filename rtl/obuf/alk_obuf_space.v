`include "alk_defs.vh"

module alk_obuf_space #(
    parameter NUM_CELLS = 512,
    parameter COUNT_W   = 10
) (
    input  wire                                clk,
    input  wire                                rst,
    input  wire                                enable,
    input  wire                                force_ready,
    input  wire [`ALK_NUM_CLASSES*COUNT_W-1:0] cfg_class_min,
    input  wire                                reserve_valid,
    input  wire [            `ALK_CLASS_W-1:0] reserve_class,
    input  wire [                         5:0] reserve_cells,
    input  wire                                release_valid,
    input  wire [            `ALK_CLASS_W-1:0] release_class,
    input  wire [                 COUNT_W-1:0] release_cells,
    output wire [        `ALK_NUM_CLASSES-1:0] ready
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam CW = `ALK_CLASS_W;
  localparam SUM_W = COUNT_W + 3;
  localparam [SUM_W-1:0] TOTAL = NUM_CELLS;
  localparam [COUNT_W:0] FRAME_CELLS = `ALK_FRAME_CELLS_MAX;

  reg [COUNT_W-1:0] guar_used_reg[0:NC-1];
  reg [COUNT_W-1:0] shared_class_reg[0:NC-1];
  reg [COUNT_W-1:0] avail_reg[0:NC-1];
  reg [COUNT_W-1:0] shared_used_reg;
  reg [SUM_W-1:0] min_sum_reg;
  reg [COUNT_W-1:0] shared_size_reg;
  reg [NC-1:0] ready_reg;

  reg [COUNT_W-1:0] class_min[0:NC-1];
  reg [COUNT_W-1:0] avail_now[0:NC-1];
  reg [SUM_W-1:0] min_sum;
  reg [NC-1:0] ready_next;
  integer c;

  // reserve split between the guaranteed part and the shared pool
  wire [COUNT_W-1:0] reserve_avail = avail_reg[reserve_class];
  wire [COUNT_W:0] reserve_diff = {{(COUNT_W - 5) {1'b0}}, reserve_cells} - {1'b0, reserve_avail};
  wire reserve_spills = !reserve_diff[COUNT_W] && (reserve_diff != {(COUNT_W + 1) {1'b0}});
  wire [COUNT_W-1:0] reserve_to_shared = reserve_spills ? reserve_diff[COUNT_W-1:0] : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] reserve_to_guar = reserve_spills ? reserve_avail :
                                                        {{(COUNT_W - 6) {1'b0}}, reserve_cells};

  // release takes back shared cells first, one cycle after the request to keep the counter paths short
  wire [NC-1:0] one = {{(NC - 1) {1'b0}}, 1'b1};
  reg release_valid_reg;
  reg [CW-1:0] release_class_reg;
  reg [NC-1:0] release_hot_reg;
  reg [COUNT_W-1:0] release_cells_reg;

  always @(posedge clk) begin
    if (rst) begin
      release_valid_reg <= 1'b0;
      release_class_reg <= {CW{1'b0}};
      release_hot_reg   <= {NC{1'b0}};
      release_cells_reg <= {COUNT_W{1'b0}};
    end else begin
      release_valid_reg <= release_valid;
      release_class_reg <= release_class;
      release_hot_reg   <= release_valid ? one << release_class : {NC{1'b0}};
      release_cells_reg <= release_cells;
    end
  end

  // Every class works out its own release in parallel, so no class select lies in front of the
  // counters. Where the shared cells do not cover the release, the guaranteed count drops by the
  // rest and the class keeps no shared cell.
  reg [NC-1:0] release_all_shared;
  reg [COUNT_W-1:0] release_shared_left[0:NC-1];
  reg [COUNT_W-1:0] release_guar_left[0:NC-1];
  reg [COUNT_W-1:0] release_from_shared_class[0:NC-1];

  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      release_all_shared[c] = (release_cells_reg <= shared_class_reg[c]);
      release_shared_left[c] = release_all_shared[c] ?
          shared_class_reg[c] - release_cells_reg : {COUNT_W{1'b0}};
      release_guar_left[c] = release_all_shared[c] ? guar_used_reg[c] :
          guar_used_reg[c] + shared_class_reg[c] - release_cells_reg;
      release_from_shared_class[c] = release_all_shared[c] ? release_cells_reg : shared_class_reg[c];
    end
  end

  wire [COUNT_W-1:0] release_from_shared = release_from_shared_class[release_class_reg];

  wire [COUNT_W:0] shared_free = {1'b0, shared_size_reg} - {1'b0, shared_used_reg};
  wire [COUNT_W-1:0] shared_free_clip = shared_free[COUNT_W] ? {COUNT_W{1'b0}} :
                                                               shared_free[COUNT_W-1:0];

  assign ready = ready_reg;

  always @(*) begin
    min_sum = {SUM_W{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      class_min[c] = cfg_class_min[c*COUNT_W+:COUNT_W];
      min_sum = min_sum + {3'b000, class_min[c]};
      avail_now[c] = (class_min[c] > guar_used_reg[c]) ? class_min[c] - guar_used_reg[c] :
                                                          {COUNT_W{1'b0}};
      ready_next[c] = force_ready ||
          (({1'b0, avail_now[c]} + {1'b0, shared_free_clip}) >= FRAME_CELLS);
    end
  end

  // pool size from the configured minimums
  always @(posedge clk) begin
    if (rst) begin
      min_sum_reg     <= {SUM_W{1'b0}};
      shared_size_reg <= {COUNT_W{1'b0}};
    end else begin
      min_sum_reg <= min_sum;
      shared_size_reg <= (min_sum_reg >= TOTAL) ? {COUNT_W{1'b0}} :
                                                  TOTAL[COUNT_W-1:0] - min_sum_reg[COUNT_W-1:0];
    end
  end

  wire [NC-1:0] reserve_hot = reserve_valid ? one << reserve_class : {NC{1'b0}};

  // class counters, reserves and releases coming on different phases of the slot
  always @(posedge clk) begin
    if (rst) begin
      shared_used_reg <= {COUNT_W{1'b0}};
      ready_reg       <= {NC{1'b0}};
      for (c = 0; c < NC; c = c + 1) begin
        guar_used_reg[c]    <= {COUNT_W{1'b0}};
        shared_class_reg[c] <= {COUNT_W{1'b0}};
        avail_reg[c]        <= {COUNT_W{1'b0}};
      end
    end else begin
      if (reserve_valid) begin
        shared_used_reg <= shared_used_reg + reserve_to_shared;
      end else if (release_valid_reg) begin
        shared_used_reg <= shared_used_reg - release_from_shared;
      end
      ready_reg <= enable ? ready_next : {NC{1'b0}};
      for (c = 0; c < NC; c = c + 1) begin
        avail_reg[c] <= avail_now[c];
        if (reserve_hot[c]) begin
          guar_used_reg[c]    <= guar_used_reg[c] + reserve_to_guar;
          shared_class_reg[c] <= shared_class_reg[c] + reserve_to_shared;
        end else if (release_hot_reg[c]) begin
          guar_used_reg[c]    <= release_guar_left[c];
          shared_class_reg[c] <= release_shared_left[c];
        end
      end
    end
  end

endmodule
