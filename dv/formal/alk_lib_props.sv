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
  logic [WIDTH-1:0] head;

  wire push = wr_valid && wr_ready;
  wire pop = rd_valid && rd_ready;

  assign head = (expected.size() != 0) ? expected[0] : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (pop && expected.size() != 0) void'(expected.pop_front());
      if (push) expected.push_back(wr_data);
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (rst) pop |-> expected.size() != 0 && rd_data == head)
  else $error("alk_fifo read %0h, %0h was next", rd_data, head);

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
  assert property (@(posedge rd_clk) disable iff (wr_rst || rd_rst)
      rd_valid |-> rd_data == written[rd_index])
  else $error("alk_async_fifo head %0h, %0h was written there", rd_data, written[rd_index]);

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
