module alk_sched_rr_pick #(
    parameter NUM_PORTS = 16,
    parameter PORT_W    = 4
) (
    input  wire [NUM_PORTS-1:0] req,
    input  wire [   PORT_W-1:0] ptr,
    output wire [NUM_PORTS-1:0] grant,
    output wire                 any
);

  localparam N = NUM_PORTS;

  reg     [N-1:0] above;
  reg     [N-1:0] upper;
  reg     [N-1:0] upper_seen;
  reg     [N-1:0] lower_seen;
  integer         k;
  integer         span;

  // thermometer mask from the pointer
  always @* begin
    for (k = 0; k < N; k = k + 1) begin
      above[k] = (k >= ptr);
    end
  end

  // prefix or, log depth
  always @* begin
    upper = req & above;
    upper_seen = upper;
    lower_seen = req;
    for (span = 1; span < N; span = span * 2) begin
      upper_seen = upper_seen | (upper_seen << span);
      lower_seen = lower_seen | (lower_seen << span);
    end
  end

  assign any   = |req;
  assign grant = (|upper) ? (upper & ~(upper_seen << 1)) : (req & ~(lower_seen << 1));

endmodule
