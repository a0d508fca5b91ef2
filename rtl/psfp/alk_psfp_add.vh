// included inside each module body that needs a wide add within one cycle, so it has no include guard
  // Carry-select add of 40-bit operands: every 8-bit block is added for both carries in, and a
  // chain of selects picks the blocks, so no ripple runs longer than eight bits.
  function [40:0] add_select;
    input [39:0] a;
    input [39:0] b;
    input carry_in;
    reg [8:0] block_sum;
    reg [8:0] block_sum_carry;
    reg carry;
    integer block;
    begin
      carry = carry_in;
      for (block = 0; block < 5; block = block + 1) begin
        block_sum = {1'b0, a[block*8+:8]} + {1'b0, b[block*8+:8]};
        block_sum_carry = {1'b0, a[block*8+:8]} + {1'b0, b[block*8+:8]} + 9'd1;
        add_select[block*8+:8] = carry ? block_sum_carry[7:0] : block_sum[7:0];
        carry = carry ? block_sum_carry[8] : block_sum[8];
      end
      add_select[40] = carry;
    end
  endfunction
