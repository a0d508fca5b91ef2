module alk_ram_sp_tiles #(
    parameter DEPTH     = 1024,
    parameter WIDTH     = 32,
    parameter ADDR_W    = 10,
    parameter INPUT_REG = 0,
    parameter GROUP     = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam NUM_SHAPES = 9;

  // macro shapes and their areas in um2 from the PDK's LEF
  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0: shape_depth = 256;
        1: shape_depth = 64;
        2: shape_depth = 2048;
        3: shape_depth = 256;
        4: shape_depth = 256;
        5: shape_depth = 256;
        6: shape_depth = 256;
        7: shape_depth = 512;
        default: shape_depth = 128;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 256;
        1: shape_width = 256;
        2: shape_width = 39;
        3: shape_width = 32;
        4: shape_width = 34;
        5: shape_width = 128;
        6: shape_width = 64;
        7: shape_width = 8;
        default: shape_width = 64;
      endcase
    end
  endfunction

  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        0: shape_area = 2793;
        1: shape_area = 1556;
        2: shape_area = 3387;
        3: shape_area = 351;
        4: shape_area = 375;
        5: shape_area = 1404;
        6: shape_area = 702;
        7: shape_area = 176;
        default: shape_area = 361;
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
  wire [         TILE_ADDR_W-1:0] tile_addr;
  wire [               ROW_W-1:0] row;
  reg  [               ROW_W-1:0] row_reg;
  wire [ROWS*COLS*TILE_WIDTH-1:0] tile_rdata;
  // padding columns of the last tile are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     COLS*TILE_WIDTH-1:0] row_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // what the macros see, straight or through the input stage
  wire [            SEGMENTS-1:0] segment_ce;
  wire [              GROUPS-1:0] group_we;
  wire [  GROUPS*TILE_ADDR_W-1:0] group_addr;
  wire [     COLS*TILE_WIDTH-1:0] macro_wdata;
  wire                            read_en;
  wire [               ROW_W-1:0] read_row;

  assign wdata_wide = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, wdata};

  genvar r;
  genvar c;
  genvar g;
  genvar s;
  generate
    if (ADDR_W >= TILE_ADDR_W) begin : g_addr_cut
      assign tile_addr = addr[TILE_ADDR_W-1:0];
    end else begin : g_addr_pad
      assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
    end
    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign row = 1'b0;
    end

    // Every GROUP macros get their own copy of the registered address and
    // write enable, and every GROUP macros of a row their own copy of the
    // chip enable, so no register drives more than a few macro pins. The
    // keep attribute stops synthesis from joining the copies again.
    if (INPUT_REG) begin : g_input_reg
      reg [COLS*TILE_WIDTH-1:0] wdata_reg;
      reg                       en_reg;
      reg                       we_reg;
      reg [          ROW_W-1:0] row_in_reg;

      for (s = 0; s < SEGMENTS; s = s + 1) begin : g_segment
        localparam integer SEGMENT_ROW_I = s / ROW_SEGMENTS;
        localparam [ROW_W-1:0] SEGMENT_ROW = SEGMENT_ROW_I[ROW_W-1:0];
        (* keep *) reg ce_copy_reg;

        always @(posedge clk) begin
          ce_copy_reg <= en && (row == SEGMENT_ROW);
        end

        assign segment_ce[s] = ce_copy_reg;
      end

      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        (* keep *)reg                   we_copy_reg;
        (* keep *)reg [TILE_ADDR_W-1:0] addr_copy_reg;

        always @(posedge clk) begin
          we_copy_reg   <= we;
          addr_copy_reg <= tile_addr;
        end

        assign group_we[g] = we_copy_reg;
        assign group_addr[g*TILE_ADDR_W+:TILE_ADDR_W] = addr_copy_reg;
      end

      always @(posedge clk) begin
        wdata_reg  <= wdata_wide;
        en_reg     <= en;
        we_reg     <= we;
        row_in_reg <= row;
      end

      assign macro_wdata = wdata_reg;
      assign read_en     = en_reg && !we_reg;
      assign read_row    = row_in_reg;
    end else begin : g_input_wire
      for (s = 0; s < SEGMENTS; s = s + 1) begin : g_segment
        localparam integer SEGMENT_ROW_I = s / ROW_SEGMENTS;
        localparam [ROW_W-1:0] SEGMENT_ROW = SEGMENT_ROW_I[ROW_W-1:0];
        assign segment_ce[s] = en && (row == SEGMENT_ROW);
      end
      assign group_we    = {GROUPS{we}};
      assign group_addr  = {GROUPS{tile_addr}};
      assign macro_wdata = wdata_wide;
      assign read_en     = en && !we;
      assign read_row    = row;
    end
  endgenerate

  // the row of the last read picks the output, so rdata holds between reads
  always @(posedge clk) begin
    if (read_en) begin
      row_reg <= read_row;
    end
  end

  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      for (c = 0; c < COLS; c = c + 1) begin : g_col
        localparam TILE = r * COLS + c;
        localparam SEGMENT_OF = r * ROW_SEGMENTS + c / GROUP;
        localparam GROUP_OF = TILE / GROUP;
        wire [255:0] tile_wdata;
        /* verilator lint_off UNUSEDSIGNAL */
        wire [255:0] tile_rdata_wide;
        /* verilator lint_on UNUSEDSIGNAL */

        assign tile_wdata = {{(256 - TILE_WIDTH) {1'b0}}, macro_wdata[c*TILE_WIDTH+:TILE_WIDTH]};

        alk_ram_sp_macro #(
            .SHAPE(SHAPE)
        ) u_tile (
            .clk  (clk),
            .ce   (segment_ce[SEGMENT_OF]),
            .we   (group_we[GROUP_OF]),
            .addr ({{(11 - TILE_ADDR_W) {1'b0}}, group_addr[GROUP_OF*TILE_ADDR_W+:TILE_ADDR_W]}),
            .wdata(tile_wdata),
            .rdata(tile_rdata_wide)
        );

        assign tile_rdata[TILE*TILE_WIDTH+:TILE_WIDTH] = tile_rdata_wide[TILE_WIDTH-1:0];
      end
    end
  endgenerate

  assign row_rdata = tile_rdata[row_reg*COLS*TILE_WIDTH+:COLS*TILE_WIDTH];
  assign rdata     = row_rdata[WIDTH-1:0];

endmodule
