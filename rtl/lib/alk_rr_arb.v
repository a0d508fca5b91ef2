module alk_rr_arb #(
    parameter N     = 4,
    parameter IDX_W = 2
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [    N-1:0] req,
    input  wire             advance,
    output wire [    N-1:0] grant,
    output reg  [IDX_W-1:0] grant_idx,
    output wire             grant_any
);

  reg     [IDX_W-1:0] pointer_reg;
  reg     [    N-1:0] upper_mask;
  wire    [    N-1:0] upper_req;
  wire    [    N-1:0] upper_pick;
  wire    [    N-1:0] lower_pick;
  integer             i;

  // requests at or above the pointer win over those below it
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      upper_mask[i] = (i >= pointer_reg);
    end
  end

  assign upper_req  = req & upper_mask;
  assign upper_pick = upper_req & (~upper_req + 1'b1);
  assign lower_pick = req & (~req + 1'b1);
  assign grant      = (|upper_req) ? upper_pick : lower_pick;
  assign grant_any  = |req;

  always @(*) begin
    grant_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        grant_idx = i[IDX_W-1:0];
      end
    end
  end

  // pointer
  always @(posedge clk) begin
    if (rst) begin
      pointer_reg <= {IDX_W{1'b0}};
    end else if (advance && grant_any) begin
      if (grant_idx == N[IDX_W-1:0] - 1'b1) begin
        pointer_reg <= {IDX_W{1'b0}};
      end else begin
        pointer_reg <= grant_idx + 1'b1;
      end
    end
  end

endmodule
