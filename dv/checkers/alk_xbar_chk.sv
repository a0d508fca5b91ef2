`include "alk_defs.vh"

module alk_xbar_chk #(
    parameter int NUM_PORTS = 16
) (
    input logic                             clk,
    input logic                             rst,
    input logic [            NUM_PORTS-1:0] s_cell_valid,
    input logic [            NUM_PORTS-1:0] s_cell_first,
    input logic [NUM_PORTS*`ALK_DATA_W-1:0] s_cell_data,
    input logic [  NUM_PORTS*`ALK_CH_W-1:0] s_cell_hdr,
    input logic [            NUM_PORTS-1:0] sel_valid,
    input logic [NUM_PORTS*`ALK_PORT_W-1:0] sel_in,
    input logic [            NUM_PORTS-1:0] m_cell_valid,
    input logic [            NUM_PORTS-1:0] m_cell_first,
    input logic [NUM_PORTS*`ALK_DATA_W-1:0] m_cell_data,
    input logic [  NUM_PORTS*`ALK_CH_W-1:0] m_cell_hdr
);

  localparam int N = NUM_PORTS;
  localparam int PW = `ALK_PORT_W;
  localparam int DW = `ALK_DATA_W;
  localparam int HW = `ALK_CH_W;

  // the selected input of every output
  logic [N-1:0]    sel_ok;
  logic [N-1:0]    src_valid;
  logic [N-1:0]    src_first;
  logic [N*DW-1:0] src_data;
  logic [N*HW-1:0] src_hdr;

  always_comb begin
    sel_ok    = '0;
    src_valid = '0;
    src_first = '0;
    src_data  = '0;
    src_hdr   = '0;
    for (int o = 0; o < N; o++) begin
      for (int i = 0; i < N; i++) begin
        if (sel_in[o*PW+:PW] == PW'(i)) begin
          sel_ok[o]          = 1'b1;
          src_valid[o]       = s_cell_valid[i];
          src_first[o]       = s_cell_first[i];
          src_data[o*DW+:DW] = s_cell_data[i*DW+:DW];
          src_hdr[o*HW+:HW]  = s_cell_hdr[i*HW+:HW];
        end
      end
    end
  end

  for (genvar g = 0; g < N; g++) begin : g_out
    a_sel_in_range :
    assert property (@(posedge clk) disable iff (rst !== 1'b0) sel_valid[g] |-> sel_ok[g]);

    a_selected_valid :
    assert property (@(posedge clk) disable iff (rst !== 1'b0) sel_valid[g] |-> src_valid[g]);

    a_valid_follows :
    assert property (@(posedge clk) disable iff (rst !== 1'b0)
        !$past(rst) |-> m_cell_valid[g] == $past(sel_valid[g] && src_valid[g]));

    a_first_follows :
    assert property (@(posedge clk) disable iff (rst !== 1'b0)
        !$past(rst) |-> m_cell_first[g] == $past(sel_valid[g] && src_valid[g] && src_first[g]));

    // the unused words of a frame's last cell are never written, so compare unknown bits too
    a_data_follows :
    assert property (@(posedge clk) disable iff (rst !== 1'b0)
        m_cell_valid[g] |-> m_cell_data[g*DW+:DW] === $past(src_data[g*DW+:DW]) &&
            m_cell_hdr[g*HW+:HW] === $past(src_hdr[g*HW+:HW]));
  end

endmodule

bind alk_xbar alk_xbar_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_alk_xbar_chk (
    .clk         (clk),
    .rst         (rst_local),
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
