`timescale 1ns / 1fs
`include "alk_defs.vh"

`ifndef TB_NUM_PORTS
`define TB_NUM_PORTS 4
`endif

module tb_top;
  import alk_model_pkg::*;
  import alk_tb_pkg::*;

  localparam int NUM_PORTS = `TB_NUM_PORTS;
  localparam int DW = 64;
  localparam int KW = 8;

  logic clk_core;
  logic [NUM_PORTS-1:0] mac_clk;
  logic [NUM_PORTS-1:0] mac_rst;
  real mac_period[NUM_PORTS];
  real mac_phase[NUM_PORTS];

  // DUT side vectors
  logic [NUM_PORTS-1:0] s_rx_tvalid;
  logic [NUM_PORTS-1:0] s_rx_tready;
  logic [NUM_PORTS*DW-1:0] s_rx_tdata;
  logic [NUM_PORTS*KW-1:0] s_rx_tkeep;
  logic [NUM_PORTS-1:0] s_rx_tlast;
  logic [NUM_PORTS*2-1:0] s_rx_tuser;
  logic [NUM_PORTS-1:0] m_txe_tvalid;
  logic [NUM_PORTS-1:0] m_txe_tready;
  logic [NUM_PORTS*DW-1:0] m_txe_tdata;
  logic [NUM_PORTS*KW-1:0] m_txe_tkeep;
  logic [NUM_PORTS-1:0] m_txe_tlast;
  logic [NUM_PORTS-1:0] m_txp_tvalid;
  logic [NUM_PORTS-1:0] m_txp_tready;
  logic [NUM_PORTS*DW-1:0] m_txp_tdata;
  logic [NUM_PORTS*KW-1:0] m_txp_tkeep;
  logic [NUM_PORTS-1:0] m_txp_tlast;
  logic [NUM_PORTS-1:0] tx_hold;
  logic [NUM_PORTS*8-1:0] pfc_req;

  alk_axil_if axil (.clk(clk_core));
  virtual alk_mac_if mac_vif[NUM_PORTS];

  // clocks: MAC clocks carry a per-port offset in ppm and a random phase
  initial begin
    clk_core = 0;
    forever #0.9375 clk_core = ~clk_core;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    alk_mac_if bus (.clk(mac_clk[p]));

    initial begin
      int ppm;
      ppm = $urandom_range(200, 0) - 100;
      mac_period[p] = 6.4 * (1.0 + ppm * 1.0e-6);
      mac_phase[p] = $urandom_range(6399, 0) / 1000.0;
      mac_clk[p] = 0;
      #(mac_phase[p]);
      forever begin
        #(mac_period[p] / 2.0) mac_clk[p] = 1;
        #(mac_period[p] / 2.0) mac_clk[p] = 0;
      end
    end

    initial mac_vif[p] = bus;

    assign mac_rst[p] = bus.rst;
    assign s_rx_tvalid[p] = bus.rx_tvalid;
    assign s_rx_tdata[p*DW+:DW] = bus.rx_tdata;
    assign s_rx_tkeep[p*KW+:KW] = bus.rx_tkeep;
    assign s_rx_tlast[p] = bus.rx_tlast;
    assign s_rx_tuser[p*2+:2] = bus.rx_tuser;
    assign bus.rx_tready = s_rx_tready[p];
    assign bus.txe_tvalid = m_txe_tvalid[p];
    assign bus.txe_tdata = m_txe_tdata[p*DW+:DW];
    assign bus.txe_tkeep = m_txe_tkeep[p*KW+:KW];
    assign bus.txe_tlast = m_txe_tlast[p];
    assign m_txe_tready[p] = bus.txe_tready;
    assign bus.txp_tvalid = m_txp_tvalid[p];
    assign bus.txp_tdata = m_txp_tdata[p*DW+:DW];
    assign bus.txp_tkeep = m_txp_tkeep[p*KW+:KW];
    assign bus.txp_tlast = m_txp_tlast[p];
    assign m_txp_tready[p] = bus.txp_tready;
    assign bus.tx_hold = tx_hold[p];
    assign bus.pfc_req = pfc_req[p*8+:8];
  end

  alk_switch #(
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk_core(clk_core),
      .rst_core(axil.rst),
      .mac_clk(mac_clk),
      .mac_rst(mac_rst),
      .s_rx_tvalid(s_rx_tvalid),
      .s_rx_tready(s_rx_tready),
      .s_rx_tdata(s_rx_tdata),
      .s_rx_tkeep(s_rx_tkeep),
      .s_rx_tlast(s_rx_tlast),
      .s_rx_tuser(s_rx_tuser),
      .m_txe_tvalid(m_txe_tvalid),
      .m_txe_tready(m_txe_tready),
      .m_txe_tdata(m_txe_tdata),
      .m_txe_tkeep(m_txe_tkeep),
      .m_txe_tlast(m_txe_tlast),
      .m_txp_tvalid(m_txp_tvalid),
      .m_txp_tready(m_txp_tready),
      .m_txp_tdata(m_txp_tdata),
      .m_txp_tkeep(m_txp_tkeep),
      .m_txp_tlast(m_txp_tlast),
      .tx_hold(tx_hold),
      .pfc_req(pfc_req),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awprot(3'd0),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_bresp(axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arprot(3'd0),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .irq(axil.irq),
      .pps(axil.pps)
  );

  alk_env env;

  // test sequence
  initial begin
    alk_tests tests;
    string name;
    int errors;

    if (!$value$plusargs("test=%s", name)) name = "unicast";
    // The assertions of the design wait until the power-up reset has passed its reset trees, whose
    // registers start unknown or at random values.
    $assertoff(0, dut);
    axil.rst = 1;
    #1;
    env = new(NUM_PORTS, axil);
    for (int p = 0; p < NUM_PORTS; p++) begin
      mac_vif[p].core_rst = 1;
      env.add_port(p, mac_vif[p], mac_period[p]);
    end
    env.start();
    for (int p = 0; p < NUM_PORTS; p++) env.rx[p].reset_request = 8;
    env.core_cycles(40);
    $asserton(0, dut);
    axil.rst <= 0;
    for (int p = 0; p < NUM_PORTS; p++) mac_vif[p].core_rst <= 0;
    env.ptp_restart($realtime);
    env.model.core_reset(0, $realtime);
    // unknown receive ready after reset would only flood the log from here on
    for (int i = 0; i < 12000 && s_rx_tready === '0; i++) env.core_cycles(1);
    env.core_cycles(8);
    if ($isunknown(s_rx_tready)) begin
      $error("s_rx_tready unknown after reset: %b", s_rx_tready);
      $finish;
    end
    tests = new(env);
    $display("test %s on %0d ports", name, NUM_PORTS);
    tests.run(name, errors);
    if (env.miss_fields != "") $display("KNOWN-MISS: %s errors=%0d", env.miss_fields, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // watchdog
  initial begin
    longint limit_us;
    if (!$value$plusargs("timeout_us=%d", limit_us)) limit_us = 3000;
    #(limit_us * 1000.0);
    $error("watchdog: test still running after %0d us", limit_us);
    if (env != null) env.status();
    $finish;
  end

  // crossbar slots: the select changes only in the cycle at this phase, which is the first cycle of
  // each slot's cells at the crossbar
  localparam int SlotFirstPhase = (`ALK_L_IBUF + 7) % 8;
  realtime core_edge;
  bit [15:0] slot_valid;
  bit [63:0] slot_sel;

  always @(posedge clk_core) core_edge = $realtime;

  always @(negedge clk_core) begin
    if (env != null && env.slot_obs != null && axil.rst === 1'b0 &&
        dut.slot_phase == 3'(SlotFirstPhase)) begin
      slot_valid = 16'(dut.xbar_sel_valid);
      slot_sel = 64'(dut.xbar_sel_in);
      env.slot_obs.on_slot(core_edge, slot_valid, slot_sel);
    end
  end
endmodule
