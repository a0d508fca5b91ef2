module alk_ram_1r1w_tiles #(
    parameter DEPTH     = 1024,
    parameter WIDTH     = 32,
    parameter ADDR_W    = 10,
    parameter INPUT_REG = 0,
    parameter GROUP     = 8
) (
    input  wire              clk,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

  localparam NUM_SHAPES = 3;

  // register file shapes and their areas in um2 from the PDK's LEF
  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0: shape_depth = 128;
        1: shape_depth = 64;
        default: shape_depth = 32;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 64;
        1: shape_width = 64;
        default: shape_width = 46;
      endcase
    end
  endfunction

  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        0: shape_area = 281;
        1: shape_area = 234;
        default: shape_area = 102;
      endcase
    end
  endfunction

  function integer tile_count;
    input integer shape;
    begin
      tile_count = ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((WIDTH + shape_width(shape) - 1) / shape_width(shape));
    end
  endfunction

  // smallest total area, fewer macros on a tie
  function integer best_shape;
    input integer unused;
    integer shape;
    integer cost;
    integer best_cost;
    begin
      best_shape = 0;
      best_cost  = tile_count(0) * shape_area(0);
      for (shape = 1; shape < NUM_SHAPES; shape = shape + 1) begin
        cost = tile_count(shape) * shape_area(shape);
        if (cost < best_cost || (cost == best_cost && tile_count(
                shape
            ) < tile_count(
                best_shape
            ))) begin
          best_shape = shape;
          best_cost  = cost;
        end
      end
    end
  endfunction

  function integer log2_ceil;
    input integer value;
    begin
      log2_ceil = 0;
      while ((1 << log2_ceil) < value) begin
        log2_ceil = log2_ceil + 1;
      end
    end
  endfunction

  localparam SHAPE = best_shape(0);
  localparam TILE_DEPTH = shape_depth(SHAPE);
  localparam TILE_WIDTH = shape_width(SHAPE);
  localparam TILE_ADDR_W = log2_ceil(TILE_DEPTH);
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROW_W = (ROWS > 1) ? log2_ceil(ROWS) : 1;

  localparam TILES = ROWS * COLS;
  localparam ROW_SEGMENTS = (COLS + GROUP - 1) / GROUP;
  localparam SEGMENTS = ROWS * ROW_SEGMENTS;
  localparam GROUPS = (TILES + GROUP - 1) / GROUP;

  wire [     COLS*TILE_WIDTH-1:0] wdata_wide;
  wire [         TILE_ADDR_W-1:0] tile_raddr;
  wire [         TILE_ADDR_W-1:0] tile_waddr;
  wire [               ROW_W-1:0] read_row;
  wire [               ROW_W-1:0] write_row;
  reg  [               ROW_W-1:0] read_row_reg;
  wire [ROWS*COLS*TILE_WIDTH-1:0] tile_rdata;
  // padding columns of the last tile are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     COLS*TILE_WIDTH-1:0] row_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // what the macros see, straight or through the input stage
  wire [            SEGMENTS-1:0] segment_ren;
  wire [            SEGMENTS-1:0] segment_wen;
  wire [  GROUPS*TILE_ADDR_W-1:0] group_raddr;
  wire [  GROUPS*TILE_ADDR_W-1:0] group_waddr;
  wire [     COLS*TILE_WIDTH-1:0] macro_wdata;
  wire                            read_en;
  wire [               ROW_W-1:0] read_row_in;

  assign wdata_wide = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, wdata};

  genvar r;
  genvar c;
  genvar g;
  genvar s;
  generate
    if (ADDR_W >= TILE_ADDR_W) begin : g_addr_cut
      assign tile_raddr = raddr[TILE_ADDR_W-1:0];
      assign tile_waddr = waddr[TILE_ADDR_W-1:0];
    end else begin : g_addr_pad
      assign tile_raddr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, raddr};
      assign tile_waddr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, waddr};
    end
    if (ROWS > 1) begin : g_rows
      assign read_row  = raddr[ADDR_W-1:TILE_ADDR_W];
      assign write_row = waddr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign read_row  = 1'b0;
      assign write_row = 1'b0;
    end

    // copies of the registered controls as in alk_ram_sp_tiles
    if (INPUT_REG) begin : g_input_reg
      reg [COLS*TILE_WIDTH-1:0] wdata_reg;
      reg                       ren_reg;
      reg [          ROW_W-1:0] read_row_copy_reg;

      for (s = 0; s < SEGMENTS; s = s + 1) begin : g_segment
        localparam integer SEGMENT_ROW_I = s / ROW_SEGMENTS;
        localparam [ROW_W-1:0] SEGMENT_ROW = SEGMENT_ROW_I[ROW_W-1:0];
        (* keep *)reg ren_copy_reg;
        (* keep *)reg wen_copy_reg;

        always @(posedge clk) begin
          ren_copy_reg <= ren && (read_row == SEGMENT_ROW);
          wen_copy_reg <= wen && (write_row == SEGMENT_ROW);
        end

        assign segment_ren[s] = ren_copy_reg;
        assign segment_wen[s] = wen_copy_reg;
      end

      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        (* keep *)reg [TILE_ADDR_W-1:0] raddr_copy_reg;
        (* keep *)reg [TILE_ADDR_W-1:0] waddr_copy_reg;

        always @(posedge clk) begin
          raddr_copy_reg <= tile_raddr;
          waddr_copy_reg <= tile_waddr;
        end

        assign group_raddr[g*TILE_ADDR_W+:TILE_ADDR_W] = raddr_copy_reg;
        assign group_waddr[g*TILE_ADDR_W+:TILE_ADDR_W] = waddr_copy_reg;
      end

      always @(posedge clk) begin
        wdata_reg         <= wdata_wide;
        ren_reg           <= ren;
        read_row_copy_reg <= read_row;
      end

      assign macro_wdata = wdata_reg;
      assign read_en     = ren_reg;
      assign read_row_in = read_row_copy_reg;
    end else begin : g_input_wire
      for (s = 0; s < SEGMENTS; s = s + 1) begin : g_segment
        localparam integer SEGMENT_ROW_I = s / ROW_SEGMENTS;
        localparam [ROW_W-1:0] SEGMENT_ROW = SEGMENT_ROW_I[ROW_W-1:0];
        assign segment_ren[s] = ren && (read_row == SEGMENT_ROW);
        assign segment_wen[s] = wen && (write_row == SEGMENT_ROW);
      end
      assign group_raddr = {GROUPS{tile_raddr}};
      assign group_waddr = {GROUPS{tile_waddr}};
      assign macro_wdata = wdata_wide;
      assign read_en     = ren;
      assign read_row_in = read_row;
    end
  endgenerate

  always @(posedge clk) begin
    if (read_en) begin
      read_row_reg <= read_row_in;
    end
  end

  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      for (c = 0; c < COLS; c = c + 1) begin : g_col
        localparam TILE = r * COLS + c;
        localparam SEGMENT_OF = r * ROW_SEGMENTS + c / GROUP;
        localparam GROUP_OF = TILE / GROUP;
        wire [63:0] tile_wdata;
        /* verilator lint_off UNUSEDSIGNAL */
        wire [63:0] tile_rdata_wide;
        /* verilator lint_on UNUSEDSIGNAL */

        assign tile_wdata = {{(64 - TILE_WIDTH) {1'b0}}, macro_wdata[c*TILE_WIDTH+:TILE_WIDTH]};

        alk_ram_1r1w_macro #(
            .SHAPE(SHAPE)
        ) u_tile (
            .clk  (clk),
            .ren  (segment_ren[SEGMENT_OF]),
            .raddr({{(7 - TILE_ADDR_W) {1'b0}}, group_raddr[GROUP_OF*TILE_ADDR_W+:TILE_ADDR_W]}),
            .rdata(tile_rdata_wide),
            .wen  (segment_wen[SEGMENT_OF]),
            .waddr({{(7 - TILE_ADDR_W) {1'b0}}, group_waddr[GROUP_OF*TILE_ADDR_W+:TILE_ADDR_W]}),
            .wdata(tile_wdata)
        );

        assign tile_rdata[TILE*TILE_WIDTH+:TILE_WIDTH] = tile_rdata_wide[TILE_WIDTH-1:0];
      end
    end
  endgenerate

  assign row_rdata = tile_rdata[read_row_reg*COLS*TILE_WIDTH+:COLS*TILE_WIDTH];
  assign rdata     = row_rdata[WIDTH-1:0];

endmodule
