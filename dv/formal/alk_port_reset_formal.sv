module alk_port_reset_formal (
    input logic clk_core,
    input logic rst_core,
    input logic mac_clk,
    input logic mac_rst
);

  localparam int OVERLAP = 2;
  localparam int SEE_CYCLES = 24;
  localparam int DRAIN = 16;

  logic port_rst_core;
  logic port_rst_mac;

  alk_port_reset dut (
      .clk_core     (clk_core),
      .rst_core     (rst_core),
      .mac_clk      (mac_clk),
      .mac_rst      (mac_rst),
      .port_rst_core(port_rst_core),
      .port_rst_mac (port_rst_mac)
  );

  (* gclk *) logic global_clk;

  // each reset input changes only on the edge of its own clock
  logic prev_clk_core;
  logic prev_mac_clk;
  logic prev_rst_core;
  logic prev_mac_rst;
  logic started = 1'b0;

  always @(posedge global_clk) begin
    started       <= 1'b1;
    prev_clk_core <= clk_core;
    prev_mac_clk  <= mac_clk;
    prev_rst_core <= rst_core;
    prev_mac_rst  <= mac_rst;
  end

  always @* begin
    if (started && !(clk_core && !prev_clk_core)) assume (rst_core == prev_rst_core);
    if (started && !(mac_clk && !prev_mac_clk)) assume (mac_rst == prev_mac_rst);
  end

  // power-up holds both resets for a few edges of each clock, after which either can pulse
  // at any time
  logic [2:0] core_edges = 3'd0;
  logic [2:0] mac_edges = 3'd0;

  always @(posedge clk_core) begin
    if (core_edges != 3'd7) core_edges <= core_edges + 3'd1;
  end

  always @(posedge mac_clk) begin
    if (mac_edges != 3'd7) mac_edges <= mac_edges + 3'd1;
  end

  always @* begin
    if (core_edges < 3'd4 || mac_edges < 3'd4) assume (rst_core && mac_rst);
  end

  // overlap per reset episode, counted on each clock
  logic [1:0] core_overlap = 2'd0;
  logic [1:0] mac_overlap = 2'd0;
  logic       last_core = 1'b1;
  logic       last_mac = 1'b1;
  logic       last_rst_core = 1'b1;
  logic       last_mac_rst = 1'b1;
  logic       last_mac_rst_at_core = 1'b1;
  logic [4:0] core_wait = 5'd0;
  logic [4:0] drain_cycles = 5'd0;
  logic       draining = 1'b0;
  logic       core_episode = 1'b1;
  logic       core_at_mac = 1'b1;

  always @(posedge clk_core) begin
    last_core     <= port_rst_core;
    last_rst_core <= rst_core;
    last_mac_rst_at_core <= mac_rst;
    if (!port_rst_core) core_overlap <= 2'd0;
    else if (port_rst_mac && core_overlap != 2'd3) core_overlap <= core_overlap + 2'd1;
    if (port_rst_core || !mac_rst) core_wait <= 5'd0;
    else if (core_wait != 5'd31) core_wait <= core_wait + 5'd1;
    if (port_rst_core || rst_core) begin
      draining     <= 1'b0;
      drain_cycles <= 5'd0;
    end else if (mac_rst || draining) begin
      draining <= 1'b1;
      if (drain_cycles != 5'd31) drain_cycles <= drain_cycles + 5'd1;
    end
    if (rst_core) core_episode <= 1'b1;
    else if (!port_rst_core && !port_rst_mac) core_episode <= 1'b0;
  end

  always @(posedge mac_clk) begin
    core_at_mac  <= port_rst_core;
    last_mac     <= port_rst_mac;
    last_mac_rst <= mac_rst;
    if (!port_rst_mac) mac_overlap <= 2'd0;
    else if (port_rst_core && mac_overlap != 2'd3) mac_overlap <= mac_overlap + 2'd1;
  end

  always @(posedge clk_core) begin
    if (started) begin
      a_core_follows_input : assert (!rst_core || port_rst_core);
      a_core_sees_mac : assert (core_wait < 5'(SEE_CYCLES));
      a_core_drains : assert (!(!last_core && port_rst_core && !rst_core && !last_rst_core && draining)
                              || drain_cycles >= 5'(DRAIN));
      a_core_release : assert (!(last_core && !port_rst_core) || (!last_rst_core && !last_mac_rst_at_core));
      a_core_overlap : assert (!(last_core && !port_rst_core) || core_overlap >= 2'(OVERLAP));
    end
  end

  always @(posedge mac_clk) begin
    if (started) begin
      a_mac_follows_input : assert (!mac_rst || port_rst_mac);
      a_mac_release : assert (!(last_mac && !port_rst_mac) || !last_mac_rst);
      a_mac_after_core : assert (!(last_mac && !port_rst_mac) || !core_at_mac || core_episode);
      a_mac_overlap : assert (!(last_mac && !port_rst_mac) || mac_overlap >= 2'(OVERLAP));
    end
  end

  // a mac reset alone, both halves back out of reset
  logic mac_pulsed = 1'b0;

  always @(posedge mac_clk) begin
    if (mac_rst && !rst_core && !port_rst_core) mac_pulsed <= 1'b1;
  end

  always @* begin
    c_mac_alone : cover (mac_pulsed && !port_rst_core && !port_rst_mac && !mac_rst);
  end

endmodule
