module alk_port_reset_formal (
    input logic clk_core,
    input logic rst_core_next,
    input logic mac_clk,
    input logic mac_rst_next
);

  localparam int OVERLAP = 2;
  localparam int SEE_CYCLES = 24;
  localparam int DRAIN = 16;
  localparam int AFTER = 2;

  logic port_rst_core;
  logic port_rst_mac;

  // Each reset is a register of its own clock, so that it changes only on that clock's edge.
  // The front end ignores the gclk attribute, which leaves no global clock to hold a free input
  // between edges.
  logic rst_core = 1'b1;
  logic mac_rst = 1'b1;

  always @(posedge clk_core) rst_core <= rst_core_next;

  always @(posedge mac_clk) mac_rst <= mac_rst_next;

  alk_port_reset dut (
      .clk_core     (clk_core),
      .rst_core     (rst_core),
      .mac_clk      (mac_clk),
      .mac_rst      (mac_rst),
      .port_rst_core(port_rst_core),
      .port_rst_mac (port_rst_mac)
  );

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
  logic       core_reset_at_mac = 1'b1;

  // A mac_rst pulse can fall between two core edges, so the drain is counted from a copy that
  // mac_rst sets at once, as the synchronizer of the port reset is set.
  logic       mac_rst_caught = 1'b1;

  always @(posedge clk_core or posedge mac_rst) begin
    if (mac_rst) mac_rst_caught <= 1'b1;
    else mac_rst_caught <= 1'b0;
  end

  // Both halves in reset without a break, counted on each clock. A half leaving reset clears the
  // other clock's count at once, because it can leave and return between two edges of that clock.
  logic [1:0] mac_joint = 2'd0;
  logic [1:0] core_after = 2'd0;
  logic [1:0] last_core_after = 2'd0;

  always @(posedge mac_clk or negedge port_rst_core) begin
    if (!port_rst_core) mac_joint <= 2'd0;
    else if (!port_rst_mac) mac_joint <= 2'd0;
    else if (mac_joint != 2'd3) mac_joint <= mac_joint + 2'd1;
  end

  // core edges once the MAC half has been in reset with the core half for three of its edges
  always @(posedge clk_core or negedge port_rst_mac) begin
    if (!port_rst_mac) core_after <= 2'd0;
    else if (!port_rst_core || mac_joint != 2'd3) core_after <= 2'd0;
    else if (core_after != 2'd3) core_after <= core_after + 2'd1;
  end

  always @(posedge clk_core) last_core_after <= core_after;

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
    end else if (mac_rst_caught || draining) begin
      draining <= 1'b1;
      if (drain_cycles != 5'd31) drain_cycles <= drain_cycles + 5'd1;
    end
    if (rst_core) core_episode <= 1'b1;
    else if (!port_rst_core && !port_rst_mac) core_episode <= 1'b0;
  end

  // port_rst_core follows rst_core before a core edge has set core_episode, so the MAC side
  // samples rst_core as well
  always @(posedge mac_clk) begin
    core_at_mac       <= port_rst_core;
    core_reset_at_mac <= rst_core || core_episode;
    last_mac          <= port_rst_mac;
    last_mac_rst      <= mac_rst;
    if (!port_rst_mac) mac_overlap <= 2'd0;
    else if (port_rst_core && mac_overlap != 2'd3) mac_overlap <= mac_overlap + 2'd1;
  end

  always @(posedge clk_core) begin
    a_core_follows_input : assert (!rst_core || port_rst_core);
    a_core_sees_mac : assert (core_wait < 5'(SEE_CYCLES));
    a_core_drains : assert (!(!last_core && port_rst_core && !rst_core && !last_rst_core && draining)
                            || drain_cycles >= 5'(DRAIN));
    a_core_release : assert (!(last_core && !port_rst_core) || (!last_rst_core && !last_mac_rst_at_core));
    a_core_overlap : assert (!(last_core && !port_rst_core) || core_overlap >= 2'(OVERLAP));
    a_core_after_mac : assert (!(last_core && !port_rst_core) || last_core_after >= 2'(AFTER));
  end

  always @(posedge mac_clk) begin
    a_mac_follows_input : assert (!mac_rst || port_rst_mac);
    a_mac_release : assert (!(last_mac && !port_rst_mac) || !last_mac_rst);
    a_mac_after_core : assert (!(last_mac && !port_rst_mac) || !core_at_mac || core_reset_at_mac ||
                               core_episode);
    a_mac_overlap : assert (!(last_mac && !port_rst_mac) || mac_overlap >= 2'(OVERLAP));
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
