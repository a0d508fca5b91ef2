`include "alk_defs.vh"

module alk_sched_level_arb #(
    parameter NUM_PORTS = 16
) (
    input  wire [  `ALK_NUM_CLASSES*NUM_PORTS-1:0] req,
    input  wire [`ALK_NUM_CLASSES*`ALK_PORT_W-1:0] ptr,
    output reg  [                   NUM_PORTS-1:0] grant,
    output reg  [                 `ALK_PORT_W-1:0] grant_idx,
    output reg  [                `ALK_CLASS_W-1:0] grant_level,
    output wire                                    grant_any
);

  localparam N = NUM_PORTS;
  localparam NC = `ALK_NUM_CLASSES;
  localparam PW = `ALK_PORT_W;
  localparam CW = `ALK_CLASS_W;

  wire    [NC*N-1:0] level_grant;
  wire    [  NC-1:0] level_any;
  reg     [  NC-1:0] level_top;
  reg                higher;
  integer            c;
  integer            k;

  // one round robin per level, all in parallel
  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_level
      alk_sched_rr_pick #(
          .NUM_PORTS(N),
          .PORT_W   (PW)
      ) u_pick (
          .req  (req[g*N+:N]),
          .ptr  (ptr[g*PW+:PW]),
          .grant(level_grant[g*N+:N]),
          .any  (level_any[g])
      );
    end
  endgenerate

  // highest level with a request
  always @* begin
    higher = 1'b0;
    for (c = NC - 1; c >= 0; c = c - 1) begin
      level_top[c] = level_any[c] & ~higher;
      higher = higher | level_any[c];
    end
  end

  always @* begin
    grant = {N{1'b0}};
    grant_level = {CW{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      grant = grant | (level_grant[c*N+:N] & {N{level_top[c]}});
      grant_level = grant_level | (c[CW-1:0] & {CW{level_top[c]}});
    end
  end

  always @* begin
    grant_idx = {PW{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      grant_idx = grant_idx | (k[PW-1:0] & {PW{grant[k]}});
    end
  end

  assign grant_any = |level_any;

endmodule
