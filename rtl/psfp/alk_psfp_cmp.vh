// included inside each module body that compares schedule times in halves, so it has no include guard
  function [2:0] half_cmp;
    input [63:0] a;
    input [63:0] b;
    begin
      half_cmp = {a[63:32] < b[63:32], a[63:32] == b[63:32], a[31:0] < b[31:0]};
    end
  endfunction

  function less;
    input [2:0] h;
    begin
      less = h[2] || (h[1] && h[0]);
    end
  endfunction
