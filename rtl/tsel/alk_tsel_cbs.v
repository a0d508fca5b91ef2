`include "alk_defs.vh"
`include "alk_tsel.vh"

module alk_tsel_cbs (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        enable,
    input  wire [ `ALK_TS_SLOPE_W-1:0] idle_slope,
    input  wire [ `ALK_TS_SLOPE_W-1:0] send_slope,
    input  wire [`ALK_TS_CREDIT_W-1:0] hi_credit,
    input  wire [`ALK_TS_CREDIT_W-1:0] lo_credit,
    input  wire                        sending,
    input  wire                        waiting,
    input  wire                        gate_open,
    output wire                        allowed,
    output wire                        negative
);

  // credit in steps of 1/625000 bit: a 6.4 ns cycle at s kbit/s moves it by exactly 4*s
  localparam W = 44;

  reg signed [W-1:0] credit_reg;
  reg signed [W-1:0] hi_reg;
  reg signed [W-1:0] lo_reg;
  reg signed [W-1:0] idle_step_reg;
  reg signed [W-1:0] send_step_reg;

  // limits in bits scaled by 625000 = 625 * (1024 - 16 - 8), registered since they change only
  // with the configuration
  function automatic [W-1:0] scaled(input [`ALK_TS_CREDIT_W-1:0] bits);
    reg [W-1:0] value;
    reg [W-1:0] times_625;
    begin
      value = {{(W - `ALK_TS_CREDIT_W) {1'b0}}, bits};
      times_625 = (value << 9) + (value << 6) + (value << 5) + (value << 4) + value;
      scaled = (times_625 << 10) - (times_625 << 4) - (times_625 << 3);
    end
  endfunction

  always @(posedge clk) begin
    hi_reg        <= scaled(hi_credit);
    lo_reg        <= -scaled(lo_credit);
    idle_step_reg <= {{(W - `ALK_TS_SLOPE_W - 2) {1'b0}}, idle_slope, 2'b00};
    send_step_reg <= {{(W - `ALK_TS_SLOPE_W - 2) {1'b0}}, send_slope, 2'b00};
  end

  wire signed [W-1:0] raised = credit_reg + idle_step_reg;
  wire signed [W-1:0] lowered = credit_reg - send_step_reg;

  always @(posedge clk) begin
    if (rst || !enable) begin
      credit_reg <= {W{1'b0}};
    end else if (sending) begin
      credit_reg <= (lowered < lo_reg) ? lo_reg : lowered;
    end else if (!gate_open) begin
      credit_reg <= credit_reg;
    end else if (waiting) begin
      credit_reg <= (raised > hi_reg) ? hi_reg : raised;
    end else if (credit_reg > 0) begin
      credit_reg <= {W{1'b0}};
    end else begin
      credit_reg <= (raised > 0) ? {W{1'b0}} : raised;
    end
  end

  assign allowed  = !enable || !credit_reg[W-1];
  assign negative = enable && credit_reg[W-1];

endmodule
