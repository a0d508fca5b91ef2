`timescale 1ns / 1ps

module tb_lib_rr_arb;

  logic clk = 1'b0;
  logic rst;
  int   errors;
  int   checks;

  always #1 clk = ~clk;

  // five requesters, not a power of two, and sixteen
  logic [ 4:0] req5;
  logic        adv5;
  logic [ 4:0] grant5;
  logic [ 2:0] idx5;
  logic        any5;
  logic [15:0] req16;
  logic        adv16;
  logic [15:0] grant16;
  logic [ 3:0] idx16;
  logic        any16;

  alk_rr_arb #(
      .N    (5),
      .IDX_W(3)
  ) dut5 (
      .clk      (clk),
      .rst      (rst),
      .req      (req5),
      .advance  (adv5),
      .grant    (grant5),
      .grant_idx(idx5),
      .grant_any(any5)
  );

  alk_rr_arb #(
      .N    (16),
      .IDX_W(4)
  ) dut16 (
      .clk      (clk),
      .rst      (rst),
      .req      (req16),
      .advance  (adv16),
      .grant    (grant16),
      .grant_idx(idx16),
      .grant_any(any16)
  );

  // model: the first requester at or after the pointer wins, the pointer moves past it
  int pointer5;
  int pointer16;
  int wait16[16];
  int served16[16];
  bit fairness;

  function automatic int pick(input logic [15:0] req, input int n, input int pointer);
    for (int k = 0; k < n; k++) begin
      if (req[(pointer+k)%n]) return (pointer + k) % n;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int expect5;
    int expect16;
    if (rst) begin
      pointer5  = 0;
      pointer16 = 0;
      foreach (wait16[k]) wait16[k] = 0;
    end else begin
      expect5  = pick({11'd0, req5}, 5, pointer5);
      expect16 = pick(req16, 16, pointer16);
      if ((expect5 < 0 && grant5 != 0) || (expect5 >= 0 && grant5 != (5'd1 << expect5))) begin
        $error("n=5: grant %b, model picks %0d", grant5, expect5);
        errors++;
      end
      if ((expect16 < 0 && grant16 != 0) || (expect16 >= 0 && grant16 != (16'd1 << expect16))) begin
        $error("n=16: grant %b, model picks %0d", grant16, expect16);
        errors++;
      end
      checks++;
      if (adv5 && expect5 >= 0) pointer5 = (expect5 + 1) % 5;
      if (adv16 && expect16 >= 0) begin
        pointer16 = (expect16 + 1) % 16;
        served16[expect16]++;
        // a requester that keeps asking waits at most 15 other grants
        foreach (wait16[k]) begin
          if (k == expect16) wait16[k] = 0;
          else if (req16[k]) begin
            wait16[k]++;
            if (wait16[k] > 15) begin
              $error("n=16: requester %0d passed over %0d times", k, wait16[k]);
              errors++;
            end
          end else wait16[k] = 0;
        end
      end
    end
  end

  // requests are held until granted, as a real requester does, in the random phase
  always @(negedge clk) begin
    if (fairness) begin
      req5  <= '1;
      req16 <= '1;
      adv5  <= 1'b1;
      adv16 <= 1'b1;
    end else begin
      req5  <= (req5 & ~(adv5 ? grant5 : 5'd0)) | 5'($urandom);
      req16 <= (req16 & ~(adv16 ? grant16 : 16'd0)) | (16'($urandom) & 16'($urandom));
      adv5  <= $urandom_range(0, 3) != 0;
      adv16 <= $urandom_range(0, 3) != 0;
    end
  end

  initial begin
    fairness = 1'b1;
    rst = 1'b1;
    req5 = '0;
    req16 = '0;
    adv5 = 1'b0;
    adv16 = 1'b0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;

    // every requester asking: each gets exactly one of every sixteen grants
    @(negedge clk);
    foreach (served16[k]) served16[k] = 0;
    repeat (16 * 50) @(posedge clk);
    #0.1;
    foreach (served16[k]) begin
      if (served16[k] != 50) begin
        $error("n=16: requester %0d served %0d times in 800 grants", k, served16[k]);
        errors++;
      end
    end

    fairness = 1'b0;
    repeat (20000) @(posedge clk);
    if (checks < 20000) begin
      $error("only %0d cycles checked", checks);
      errors++;
    end
    if (errors == 0) begin
      $display("%0d arbitration cycles checked", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "watchdog");
  end

endmodule
