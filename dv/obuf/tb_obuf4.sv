`timescale 1ns / 1ps

module tb_obuf4;

  tb_obuf #(.NUM_PORTS(4)) u_tb ();

endmodule
