module alk_fifo_props #(
    parameter int WIDTH  = 8,
    parameter int ADDR_W = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data
);

  // entries in push order
  logic [WIDTH-1:0] expected[$];
  logic [WIDTH-1:0] head /*verilator public_flat_rd*/;
  logic             filled /*verilator public_flat_rd*/;
  logic [WIDTH-1:0] read_data /*verilator public_flat_rd*/;

  wire push = wr_valid && wr_ready;
  wire pop = rd_valid && rd_ready;

  // The assertion reads the queue and the FIFO's array through these signals only, kept as signals of
  // their own, because Verilator would otherwise copy the whole queue and array into its sampled values
  // in every cycle.
  assign filled    = expected.size() != 0;
  assign head      = filled ? expected[0] : '0;
  assign read_data = rd_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (pop && expected.size() != 0) void'(expected.pop_front());
      if (push) expected.push_back(wr_data);
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) pop |-> filled && read_data == head)
  else $error("alk_fifo read %0h, %0h was next", read_data, head);

endmodule

module alk_async_fifo_props #(
    parameter int WIDTH  = 8,
    parameter int ADDR_W = 4
) (
    input logic             wr_clk,
    input logic             wr_rst,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data
);

  // entries by write pointer, read back by read pointer
  logic [WIDTH-1:0] written[1 << (ADDR_W + 1)];
  logic [ ADDR_W:0] wr_index;
  logic [ ADDR_W:0] rd_index;
  logic [WIDTH-1:0] written_head /*verilator public_flat_rd*/;
  logic [WIDTH-1:0] read_data /*verilator public_flat_rd*/;

  // one entry of each array sampled, not the whole arrays
  assign written_head = written[rd_index];
  assign read_data    = rd_data;

  always_ff @(posedge wr_clk) begin
    if (wr_rst) wr_index <= '0;
    else if (wr_valid && wr_ready) begin
      written[wr_index] <= wr_data;
      wr_index <= wr_index + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_rst) rd_index <= '0;
    else if (rd_valid && rd_ready) rd_index <= rd_index + 1'b1;
  end

  a_order :
  assert property (@(posedge rd_clk) disable iff (wr_rst !== 1'b0 || rd_rst !== 1'b0)
      rd_valid |-> read_data == written_head)
  else $error("alk_async_fifo head %0h, %0h was written there", read_data, written_head);

endmodule

bind alk_fifo alk_fifo_props #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_alk_fifo_props (
    .clk     (clk),
    .rst     (rst),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data)
);

bind alk_async_fifo alk_async_fifo_props #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_alk_async_fifo_props (
    .wr_clk  (wr_clk),
    .wr_rst  (wr_rst),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_clk  (rd_clk),
    .rd_rst  (rd_rst),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data)
);
