module alk_fifo_formal #(
    parameter int WIDTH  = 8,
    parameter int ADDR_W = 2
) (
    input logic             clk,
    input logic             rst,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_ready,
    input logic             pick
);

  localparam int DEPTH = 1 << ADDR_W;

  logic             wr_ready;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic [ ADDR_W:0] count;

  alk_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .count   (count)
  );

  // start in reset
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (rst);
  end

  wire push = wr_valid && wr_ready;
  wire pop = rd_valid && rd_ready;

  // entries from pushes and pops alone
  logic [ADDR_W+1:0] model_count;

  always @(posedge clk) begin
    if (rst) model_count <= '0;
    else model_count <= model_count + (ADDR_W + 2)'(push) - (ADDR_W + 2)'(pop);
  end

  // one entry, picked freely, is followed to the read side
  logic             tracking;
  logic [ ADDR_W:0] ahead;
  logic [WIDTH-1:0] tracked_data;

  always @(posedge clk) begin
    if (rst) begin
      tracking <= 1'b0;
    end else if (tracking) begin
      if (pop && ahead == '0) tracking <= 1'b0;
      else if (pop) ahead <= ahead - 1'b1;
    end else if (push && pick) begin
      tracking     <= 1'b1;
      ahead        <= count - (ADDR_W + 1)'(pop);
      tracked_data <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (started && !rst) begin
      a_count_model : assert ((ADDR_W + 2)'(count) == model_count);
      a_count_range : assert (count <= DEPTH);
      a_no_write_full : assert (!push || count < DEPTH);
      a_no_read_empty : assert (!pop || count != '0);
      a_tracked_inside : assert (!tracking || ahead < count);
      a_pointers : assert (ADDR_W'(dut.wr_ptr_reg - dut.rd_ptr_reg) == ADDR_W'(count));
      a_tracked_stored : assert (!tracking || dut.mem[ADDR_W'(dut.rd_ptr_reg + ahead)] == tracked_data);
      a_order : assert (!(tracking && pop && ahead == '0) || rd_data == tracked_data);
    end
  end

  always @(posedge clk) begin
    if (started && !rst) begin
      c_full : cover (count == DEPTH && wr_valid && pop);
      c_tracked_out : cover (tracking && pop && ahead == (ADDR_W + 1)'(DEPTH - 1));
    end
  end

endmodule
