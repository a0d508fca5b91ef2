`timescale 1ns / 1ps

module tb_sched_pick;

  localparam int N = 16;
  localparam int PW = 4;

  logic [N-1:0] req = '0;
  logic [PW-1:0] ptr = '0;
  wire [N-1:0] grant;
  wire any;
  int checks = 0;

  alk_sched_rr_pick #(
      .NUM_PORTS(N),
      .PORT_W   (PW)
  ) dut (
      .req  (req),
      .ptr  (ptr),
      .grant(grant),
      .any  (any)
  );

  // model: the first requester at or after the pointer, wrapping past the top
  function automatic logic [N-1:0] model_grant(input logic [N-1:0] requests, input int start);
    for (int k = 0; k < N; k++) begin
      if (requests[(start+k)%N]) return N'(1) << ((start + k) % N);
    end
    return '0;
  endfunction

  // every pointer with no request, all, each one alone, each pair around the pointer, and random sets
  initial begin
    for (int p = 0; p < N; p++) begin
      ptr = PW'(p);
      for (int t = 0; t < 2 + N + N + 64; t++) begin
        if (t == 0) req = '0;
        else if (t == 1) req = '1;
        else if (t < 2 + N) req = N'(1) << (t - 2);
        else if (t < 2 + 2 * N) req = (N'(1) << ((p + N - 1) % N)) | (N'(1) << (t - 2 - N));
        else req = N'($urandom);
        #1;
        checks++;
        if (grant !== model_grant(req, p) || any !== (|req))
          $fatal(1, "ptr %0d req %h: grant %h any %b, model grant %h", p, req, grant, any,
                 model_grant(req, p));
      end
    end
    if (checks < N * 64) $fatal(1, "only %0d picks checked", checks);
    $display("%0d picks checked", checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #100000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
