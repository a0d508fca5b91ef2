module tb_sched_walk4;

  tb_sched_walk #(
      .NUM_PORTS(4)
  ) u_tb ();

endmodule
