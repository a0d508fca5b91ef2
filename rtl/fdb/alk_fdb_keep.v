`include "alk_defs.vh"

module alk_fdb_keep #(
    parameter SET_W = 10,
    parameter KEYS  = 8
) (
    input  wire [4*(`ALK_MACE_VALID+1)-1:0] word,
    input  wire [                SET_W-1:0] set,
    input  wire [                 KEYS-1:0] flight_valid,
    input  wire [           KEYS*SET_W-1:0] flight_set,
    input  wire [              KEYS*60-1:0] flight_key,
    output reg  [                      3:0] keep
);

  localparam ENTRY_W = `ALK_MACE_VALID + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  // only the key and valid bits of an entry are compared
  reg     [ENTRY_W-1:0] entry;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [       59:0] key;
  integer               k;
  integer               w;

  // a lookup of the same set hits exactly the valid way that holds its key
  always @(*) begin
    keep = 4'd0;
    for (k = 0; k < KEYS; k = k + 1) begin
      key = flight_key[k*60+:60];
      for (w = 0; w < 4; w = w + 1) begin
        entry = word[w*ENTRY_W+:ENTRY_W];
        if (flight_valid[k] && (flight_set[k*SET_W+:SET_W] == set) && entry[`ALK_MACE_VALID] &&
            (entry[`ALK_MACE_MAC] == key[47:0]) && (entry[`ALK_MACE_VID] == key[59:48])) begin
          keep[w] = 1'b1;
        end
      end
    end
  end

endmodule
