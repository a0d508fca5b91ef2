`include "alk_defs.vh"

module alk_xbar_formal #(
    parameter int NUM_PORTS = 4
) (
    input logic                             clk,
    input logic                             rst,
    input logic [            NUM_PORTS-1:0] s_cell_valid,
    input logic [            NUM_PORTS-1:0] s_cell_first,
    input logic [NUM_PORTS*`ALK_DATA_W-1:0] s_cell_data,
    input logic [  NUM_PORTS*`ALK_CH_W-1:0] s_cell_hdr,
    input logic [            NUM_PORTS-1:0] sel_valid,
    input logic [NUM_PORTS*`ALK_PORT_W-1:0] sel_in
);

  localparam int N = NUM_PORTS;
  localparam int PW = `ALK_PORT_W;
  localparam int DW = `ALK_DATA_W;
  localparam int HW = `ALK_CH_W;

  logic [   N-1:0] m_cell_valid;
  logic [   N-1:0] m_cell_first;
  logic [N*DW-1:0] m_cell_data;
  logic [N*HW-1:0] m_cell_hdr;

  alk_xbar #(
      .NUM_PORTS(N)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .s_cell_valid(s_cell_valid),
      .s_cell_first(s_cell_first),
      .s_cell_data (s_cell_data),
      .s_cell_hdr  (s_cell_hdr),
      .sel_valid   (sel_valid),
      .sel_in      (sel_in),
      .m_cell_valid(m_cell_valid),
      .m_cell_first(m_cell_first),
      .m_cell_data (m_cell_data),
      .m_cell_hdr  (m_cell_hdr)
  );

  // start in reset, and check once the unit's own reset stage holds a known value
  logic first_done = 1'b0;
  logic started = 1'b0;
  logic unit_rst;

  assign unit_rst = dut.rst_local;

  always @(posedge clk) begin
    first_done <= 1'b1;
    started    <= first_done;
  end

  always @* begin
    if (!first_done) assume (rst);
  end

  // the scheduler only selects ports of the build
  always @* begin
    for (int o = 0; o < N; o++) begin
      if (sel_valid[o]) assume (sel_in[o*PW+:PW] < N);
    end
  end

  // what each output should carry next
  logic [   N-1:0] want_valid;
  logic [   N-1:0] want_first;
  logic [N*DW-1:0] want_data;
  logic [N*HW-1:0] want_hdr;

  always_comb begin
    want_valid = '0;
    want_first = '0;
    want_data  = '0;
    want_hdr   = '0;
    for (int o = 0; o < N; o++) begin
      for (int i = 0; i < N; i++) begin
        if (sel_valid[o] && sel_in[o*PW+:PW] == PW'(i)) begin
          want_valid[o]       = s_cell_valid[i];
          want_first[o]       = s_cell_valid[i] && s_cell_first[i];
          want_data[o*DW+:DW] = s_cell_data[i*DW+:DW];
          want_hdr[o*HW+:HW]  = s_cell_hdr[i*HW+:HW];
        end
      end
    end
  end

  logic            prev_rst;
  logic [   N-1:0] prev_valid;
  logic [   N-1:0] prev_first;
  logic [N*DW-1:0] prev_data;
  logic [N*HW-1:0] prev_hdr;

  always @(posedge clk) begin
    prev_rst   <= unit_rst;
    prev_valid <= want_valid;
    prev_first <= want_first;
    prev_data  <= want_data;
    prev_hdr   <= want_hdr;
  end

  logic [N-1:0] data_ok;

  always_comb begin
    for (int o = 0; o < N; o++) begin
      data_ok[o] = !m_cell_valid[o] ||
          (m_cell_data[o*DW+:DW] == prev_data[o*DW+:DW] && m_cell_hdr[o*HW+:HW] == prev_hdr[o*HW+:HW]);
    end
  end

  // properties
  always @(posedge clk) begin
    if (started && !unit_rst) begin
      a_valid_follows : assert (prev_rst || m_cell_valid == prev_valid);
      a_first_follows : assert (prev_rst || m_cell_first == prev_first);
      a_data_follows : assert (data_ok == '1);
      a_quiet_after_reset : assert (!prev_rst || m_cell_valid == '0);
    end
  end

  always @(posedge clk) begin
    if (started && !unit_rst) begin
      c_all_outputs : cover (m_cell_valid == '1 && m_cell_first == '1);
    end
  end

endmodule
