module alk_ibuf_desc_pool #(
    parameter DESCS  = 2048,
    parameter DESC_W = 11
) (
    input  wire              clk,
    input  wire              rst,
    output wire              init_done,
    output wire              take_valid,
    output wire [DESC_W-1:0] take_desc,
    input  wire              take,
    input  wire              give,
    input  wire [DESC_W-1:0] give_desc
);

  localparam SPARE = 3;
  localparam integer LAST_DESC_I = DESCS - 1;
  localparam [DESC_W-1:0] LAST_DESC = LAST_DESC_I[DESC_W-1:0];

  reg               done_reg;
  reg  [DESC_W-1:0] wr_ptr_reg;
  reg  [DESC_W-1:0] rd_ptr_reg;
  reg  [  DESC_W:0] ram_count_reg;
  reg               read_wait_reg;
  reg  [DESC_W-1:0] spare_reg        [0:SPARE-1];
  reg  [       1:0] spare_count_reg;

  wire              ram_we;
  wire [DESC_W-1:0] ram_wdata;
  wire              ram_re;
  wire [DESC_W-1:0] ram_rdata;
  wire              take_now;
  wire [       1:0] spare_after_take;
  wire [       1:0] spare_load;

  assign init_done = done_reg;

  // The sweep writes every descriptor number once, then returned
  // descriptors are written at the same pointer.
  assign ram_we = !done_reg || give;
  assign ram_wdata = !done_reg ? wr_ptr_reg : give_desc;

  // keep up to three numbers in flops so that one can be taken every cycle
  assign ram_re = done_reg && (ram_count_reg != {(DESC_W + 1) {1'b0}}) &&
      ({1'b0, spare_count_reg} + {1'b0, read_wait_reg} < 3'd3);

  alk_ram_1r1w #(
      .DEPTH (DESCS),
      .WIDTH (DESC_W),
      .ADDR_W(DESC_W)
  ) u_ram (
      .clk  (clk),
      .ren  (ram_re),
      .raddr(rd_ptr_reg),
      .rdata(ram_rdata),
      .wen  (ram_we),
      .waddr(wr_ptr_reg),
      .wdata(ram_wdata)
  );

  assign take_valid = (spare_count_reg != 2'd0);
  assign take_desc = spare_reg[0];
  assign take_now = take && take_valid;
  assign spare_after_take = spare_count_reg - {1'b0, take_now};
  assign spare_load = spare_after_take;

  always @(posedge clk) begin
    if (rst) begin
      done_reg        <= 1'b0;
      wr_ptr_reg      <= {DESC_W{1'b0}};
      rd_ptr_reg      <= {DESC_W{1'b0}};
      ram_count_reg   <= {(DESC_W + 1) {1'b0}};
      read_wait_reg   <= 1'b0;
      spare_count_reg <= 2'd0;
    end else begin
      if (ram_we) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (!done_reg && (wr_ptr_reg == LAST_DESC)) begin
        done_reg <= 1'b1;
      end
      if (ram_re) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      ram_count_reg   <= ram_count_reg + {{DESC_W{1'b0}}, ram_we} - {{DESC_W{1'b0}}, ram_re};
      read_wait_reg   <= ram_re;
      spare_count_reg <= spare_after_take + {1'b0, read_wait_reg};
    end
  end

  // spare registers shift on a take, the returning read fills the next slot
  always @(posedge clk) begin
    if (take_now) begin
      spare_reg[0] <= spare_reg[1];
      spare_reg[1] <= spare_reg[2];
    end
    if (read_wait_reg) begin
      spare_reg[spare_load] <= ram_rdata;
    end
  end

endmodule
