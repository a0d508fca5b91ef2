module alk_psfp_hash (
    input  wire [47:0] da,
    input  wire [11:0] vid,
    output wire [ 8:0] set
);

  wire [62:0] key = {3'd0, vid, da};

  assign set = key[8:0] ^ key[17:9] ^ key[26:18] ^ key[35:27] ^ key[44:36] ^ key[53:45] ^ key[62:54];

endmodule
