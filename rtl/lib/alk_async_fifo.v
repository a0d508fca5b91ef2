module alk_async_fifo #(
    parameter WIDTH  = 8,
    parameter ADDR_W = 4
) (
    input  wire             wr_clk,
    input  wire             wr_rst,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_clk,
    input  wire             rd_rst,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data
);

  localparam DEPTH = 1 << ADDR_W;
  localparam PTR_W = ADDR_W + 1;

  reg  [WIDTH-1:0] mem           [0:DEPTH-1];

  reg  [PTR_W-1:0] wr_bin_reg;
  reg  [PTR_W-1:0] wr_gray_reg;
  wire [PTR_W-1:0] wr_bin_next;
  wire [PTR_W-1:0] rd_gray_at_wr;
  wire             full;
  wire             push;
  wire             rd_rst_at_wr;
  wire             wr_clear;

  reg  [PTR_W-1:0] rd_bin_reg;
  reg  [PTR_W-1:0] rd_gray_reg;
  wire [PTR_W-1:0] rd_bin_next;
  wire [PTR_W-1:0] wr_gray_at_rd;
  wire             empty;
  wire             pop;
  wire             wr_rst_at_rd;
  wire             rd_clear;

  // each half clears its pointer only once it also sees the other half in reset. A pointer
  // that jumped back while the other half still ran would show it stale words or free space.
  alk_sync_bit u_sync_rd_rst (
      .clk(wr_clk),
      .d  (rd_rst),
      .q  (rd_rst_at_wr)
  );

  alk_sync_bit u_sync_wr_rst (
      .clk(rd_clk),
      .d  (wr_rst),
      .q  (wr_rst_at_rd)
  );

  assign wr_clear    = wr_rst && rd_rst_at_wr;
  assign rd_clear    = rd_rst && wr_rst_at_rd;

  // write side, closed while its half is in reset
  assign full        = (wr_gray_reg == {~rd_gray_at_wr[PTR_W-1:PTR_W-2], rd_gray_at_wr[PTR_W-3:0]});
  assign wr_ready    = !full && !wr_rst;
  assign push        = wr_valid && wr_ready;
  assign wr_bin_next = wr_bin_reg + 1'b1;

  always @(posedge wr_clk) begin
    if (push) begin
      mem[wr_bin_reg[ADDR_W-1:0]] <= wr_data;
    end
  end

  always @(posedge wr_clk) begin
    if (wr_clear) begin
      wr_bin_reg  <= {PTR_W{1'b0}};
      wr_gray_reg <= {PTR_W{1'b0}};
    end else if (push) begin
      wr_bin_reg  <= wr_bin_next;
      wr_gray_reg <= wr_bin_next ^ (wr_bin_next >> 1);
    end
  end

  alk_sync_bit #(
      .WIDTH(PTR_W)
  ) u_sync_rd_ptr (
      .clk(wr_clk),
      .d  (rd_gray_reg),
      .q  (rd_gray_at_wr)
  );

  // read side, first word falls through
  assign empty       = (rd_gray_reg == wr_gray_at_rd);
  assign rd_valid    = !empty && !rd_rst;
  assign pop         = rd_ready && rd_valid;
  assign rd_bin_next = rd_bin_reg + 1'b1;
  assign rd_data     = mem[rd_bin_reg[ADDR_W-1:0]];

  always @(posedge rd_clk) begin
    if (rd_clear) begin
      rd_bin_reg  <= {PTR_W{1'b0}};
      rd_gray_reg <= {PTR_W{1'b0}};
    end else if (pop) begin
      rd_bin_reg  <= rd_bin_next;
      rd_gray_reg <= rd_bin_next ^ (rd_bin_next >> 1);
    end
  end

  alk_sync_bit #(
      .WIDTH(PTR_W)
  ) u_sync_wr_ptr (
      .clk(rd_clk),
      .d  (wr_gray_reg),
      .q  (wr_gray_at_rd)
  );

endmodule
