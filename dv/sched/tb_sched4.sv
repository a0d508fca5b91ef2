module tb_sched4;

  tb_sched #(
      .NUM_PORTS(4)
  ) u_tb ();

endmodule
