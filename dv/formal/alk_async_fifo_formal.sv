module alk_async_fifo_formal #(
    parameter int WIDTH     = 8,
    parameter int ADDR_W    = 2,
    parameter bit WR_IS_MAC = 1'b1
) (
    input logic             wr_clk,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_ready,
    input logic             pick,
    input logic             rst_core,
    input logic             mac_rst
);

  localparam int DEPTH = 1 << ADDR_W;
  localparam int PW = ADDR_W + 1;

  logic             wr_ready;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             wr_rst;
  logic             rd_rst;
  logic             port_rst_core;
  logic             port_rst_mac;

  // the halves are reset by the port reset, as every crossing of a port is
  wire clk_core = WR_IS_MAC ? rd_clk : wr_clk;
  wire mac_clk = WR_IS_MAC ? wr_clk : rd_clk;

  assign wr_rst = WR_IS_MAC ? port_rst_mac : port_rst_core;
  assign rd_rst = WR_IS_MAC ? port_rst_core : port_rst_mac;

  alk_port_reset u_port_reset (
      .clk_core     (clk_core),
      .rst_core     (rst_core),
      .mac_clk      (mac_clk),
      .mac_rst      (mac_rst),
      .port_rst_core(port_rst_core),
      .port_rst_mac (port_rst_mac)
  );

  alk_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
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

  (* gclk *) logic global_clk;

  // inputs change only on the edge of their own clock
  logic             prev_wr_clk;
  logic             prev_rd_clk;
  logic             prev_rst_core;
  logic             prev_mac_rst;
  logic             prev_wr_valid;
  logic             prev_rd_ready;
  logic [WIDTH-1:0] prev_wr_data;
  logic             prev_pick;

  always @(posedge global_clk) begin
    prev_wr_clk   <= wr_clk;
    prev_rd_clk   <= rd_clk;
    prev_rst_core <= rst_core;
    prev_mac_rst  <= mac_rst;
    prev_wr_valid <= wr_valid;
    prev_rd_ready <= rd_ready;
    prev_wr_data  <= wr_data;
    prev_pick     <= pick;
  end

  wire wr_edge = wr_clk && !prev_wr_clk;
  wire rd_edge = rd_clk && !prev_rd_clk;
  wire core_edge = WR_IS_MAC ? rd_edge : wr_edge;
  wire mac_edge = WR_IS_MAC ? wr_edge : rd_edge;

  logic started = 1'b0;

  always @(posedge global_clk) started <= 1'b1;

  always @* begin
    if (started && !wr_edge) begin
      assume (wr_valid == prev_wr_valid);
      assume (wr_data == prev_wr_data);
      assume (pick == prev_pick);
    end
    if (started && !rd_edge) assume (rd_ready == prev_rd_ready);
    if (started && !core_edge) assume (rst_core == prev_rst_core);
    if (started && !mac_edge) assume (mac_rst == prev_mac_rst);
  end

  // power-up: both resets are held for a few edges of each clock, after which either can
  // pulse at any time
  logic [2:0] core_edges;
  logic [2:0] mac_edges;

  always @(posedge clk_core) begin
    if (core_edges != 3'd7) core_edges <= core_edges + 3'd1;
  end

  always @(posedge mac_clk) begin
    if (mac_edges != 3'd7) mac_edges <= mac_edges + 3'd1;
  end

  always @* begin
    if (!started) assume (core_edges == '0 && mac_edges == '0);
    if (core_edges < 3'd4 || mac_edges < 3'd4) assume (rst_core && mac_rst);
  end

  // checks start once both halves have first left reset
  logic released = 1'b0;

  always @(posedge global_clk) begin
    if (core_edges == 3'd7 && mac_edges == 3'd7 && !wr_rst && !rd_rst) released <= 1'b1;
  end

  wire running = released && !wr_rst && !rd_rst;

  logic reset_again = 1'b0;

  always @(posedge global_clk) begin
    if (released && (wr_rst || rd_rst)) reset_again <= 1'b1;
  end

  wire push = wr_valid && wr_ready;
  wire pop = rd_valid && rd_ready;
  wire [PW-1:0] occupancy = dut.wr_bin_reg - dut.rd_bin_reg;

  // one entry, picked freely, is followed by its pointer
  logic          track_set;
  logic          track_clear;
  logic [PW-1:0] tracked_ptr;
  logic [WIDTH-1:0] tracked_data;
  wire           tracking = track_set != track_clear;

  always @(posedge wr_clk) begin
    if (wr_rst) begin
      track_set <= track_clear;
    end else if (!tracking && push && pick) begin
      track_set    <= !track_set;
      tracked_ptr  <= dut.wr_bin_reg;
      tracked_data <= wr_data;
    end
  end

  always @(posedge rd_clk) begin
    if (rd_rst) track_clear <= track_set;
    else if (tracking && pop && dut.rd_bin_reg == tracked_ptr) track_clear <= !track_clear;
  end

  // gray pointers move one bit per edge
  logic [PW-1:0] last_wr_gray;
  logic [PW-1:0] last_rd_gray;

  logic          last_wr_rst;
  logic          last_rd_rst;

  always @(posedge wr_clk) begin
    last_wr_gray <= dut.wr_gray_reg;
    last_wr_rst  <= wr_rst;
  end

  always @(posedge rd_clk) begin
    last_rd_gray <= dut.rd_gray_reg;
    last_rd_rst  <= rd_rst;
  end

  function automatic logic one_bit_or_none(input logic [PW-1:0] diff);
    return (diff & (diff - 1'b1)) == '0;
  endfunction

  always @* begin
    if (running) begin
      a_no_overflow : assert (occupancy <= PW'(DEPTH));
      a_wr_gray : assert (dut.wr_gray_reg == (dut.wr_bin_reg ^ (dut.wr_bin_reg >> 1)));
      a_rd_gray : assert (dut.rd_gray_reg == (dut.rd_bin_reg ^ (dut.rd_bin_reg >> 1)));
      a_wr_gray_step : assert (last_wr_rst || one_bit_or_none(dut.wr_gray_reg ^ last_wr_gray));
      a_rd_gray_step : assert (last_rd_rst || one_bit_or_none(dut.rd_gray_reg ^ last_rd_gray));
      a_no_read_empty : assert (!rd_valid || occupancy != '0);
      a_no_write_full : assert (!wr_ready || occupancy != PW'(DEPTH));
      a_tracked_inside : assert (!tracking || PW'(tracked_ptr - dut.rd_bin_reg) < occupancy);
      a_order : assert (!(tracking && rd_valid && dut.rd_bin_reg == tracked_ptr) ||
          rd_data == tracked_data);
    end
  end

  always @* begin
    if (running) begin
      c_flow_after_reset : cover (reset_again && rd_valid && rd_ready);
      c_full : cover (occupancy == PW'(DEPTH) && rd_valid);
      c_tracked_out : cover (tracking && rd_valid && dut.rd_bin_reg == tracked_ptr &&
          dut.wr_bin_reg == tracked_ptr + PW'(DEPTH));
    end
  end

endmodule
