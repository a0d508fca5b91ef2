interface alk_mac_if (
    input logic clk
);
  logic        rst;
  logic        core_rst;

  // receive
  logic        rx_tvalid;
  logic        rx_tready;
  logic [63:0] rx_tdata;
  logic [ 7:0] rx_tkeep;
  logic        rx_tlast;
  logic [ 1:0] rx_tuser;

  // transmit, express and preemptable
  logic        txe_tvalid;
  logic        txe_tready;
  logic [63:0] txe_tdata;
  logic [ 7:0] txe_tkeep;
  logic        txe_tlast;
  logic        txp_tvalid;
  logic        txp_tready;
  logic [63:0] txp_tdata;
  logic [ 7:0] txp_tkeep;
  logic        txp_tlast;

  logic        tx_hold;
  logic [ 7:0] pfc_req;
endinterface
