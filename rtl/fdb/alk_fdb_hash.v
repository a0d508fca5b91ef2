`include "alk_defs.vh"

module alk_fdb_hash (
    input  wire [47:0] mac,
    input  wire [11:0] vid,
    output wire        bank,
    output wire [ 9:0] set
);

  wire [59:0] key;
  wire [10:0] fold;

  assign key  = {vid, mac};
  assign fold = key[10:0] ^ key[21:11] ^ key[32:22] ^ key[43:33] ^ key[54:44] ^ {6'd0, key[59:55]};
  assign bank = fold[10];
  assign set  = fold[9:0];

endmodule
