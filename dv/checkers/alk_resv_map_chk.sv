module alk_resv_map_chk #(
    parameter int NUM_PORTS = 16
) (
    input  logic [NUM_PORTS*NUM_PORTS-1:0] resv_map,
    output logic                           clash
);

  localparam int N = NUM_PORTS;

  // a second reserved input on one output, or a second output on one input
  logic         row_seen;
  logic [N-1:0] column_seen;

  always_comb begin
    clash       = 1'b0;
    column_seen = '0;
    for (int o = 0; o < N; o++) begin
      row_seen = 1'b0;
      for (int i = 0; i < N; i++) begin
        if (resv_map[o*N+i] && (row_seen || column_seen[i])) clash = 1'b1;
        row_seen       = row_seen | resv_map[o*N+i];
        column_seen[i] = column_seen[i] | resv_map[o*N+i];
      end
    end
  end

endmodule
