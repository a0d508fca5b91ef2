`include "alk_defs.vh"

module alk_xbar #(
    parameter NUM_PORTS = 16
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire [            NUM_PORTS-1:0] s_cell_valid,
    input  wire [            NUM_PORTS-1:0] s_cell_first,
    input  wire [NUM_PORTS*`ALK_DATA_W-1:0] s_cell_data,
    input  wire [  NUM_PORTS*`ALK_CH_W-1:0] s_cell_hdr,
    input  wire [            NUM_PORTS-1:0] sel_valid,
    input  wire [NUM_PORTS*`ALK_PORT_W-1:0] sel_in,
    output reg  [            NUM_PORTS-1:0] m_cell_valid,
    output reg  [            NUM_PORTS-1:0] m_cell_first,
    output reg  [NUM_PORTS*`ALK_DATA_W-1:0] m_cell_data,
    output reg  [  NUM_PORTS*`ALK_CH_W-1:0] m_cell_hdr
);

  // reset stage
  wire rst_local;

  alk_reset_stage u_reset_stage (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_local)
  );

  localparam N = NUM_PORTS;
  localparam PW = `ALK_PORT_W;
  localparam DW = `ALK_DATA_W;
  localparam HW = `ALK_CH_W;

  reg     [   N-1:0] valid_next;
  reg     [   N-1:0] first_next;
  reg     [N*DW-1:0] data_next;
  reg     [N*HW-1:0] hdr_next;
  reg     [   N-1:0] pick;
  integer            o;
  integer            i;

  // and-or mux per output
  always @* begin
    valid_next = {N{1'b0}};
    first_next = {N{1'b0}};
    data_next  = {(N * DW) {1'b0}};
    hdr_next   = {(N * HW) {1'b0}};
    for (o = 0; o < N; o = o + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        pick[i] = sel_valid[o] && (sel_in[o*PW+:PW] == i[PW-1:0]);
      end
      valid_next[o] = |(pick & s_cell_valid);
      first_next[o] = |(pick & s_cell_valid & s_cell_first);
      for (i = 0; i < N; i = i + 1) begin
        data_next[o*DW+:DW] = data_next[o*DW+:DW] | (s_cell_data[i*DW+:DW] & {DW{pick[i]}});
        hdr_next[o*HW+:HW]  = hdr_next[o*HW+:HW] | (s_cell_hdr[i*HW+:HW] & {HW{pick[i]}});
      end
    end
  end

  always @(posedge clk) begin
    if (rst_local) begin
      m_cell_valid <= {N{1'b0}};
      m_cell_first <= {N{1'b0}};
    end else begin
      m_cell_valid <= valid_next;
      m_cell_first <= first_next;
    end
  end

  always @(posedge clk) begin
    m_cell_data <= data_next;
    m_cell_hdr  <= hdr_next;
  end

endmodule
