module alk_cdc_bundle #(
    parameter             WIDTH       = 32,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             src_clk,
    input  wire             src_rst,
    input  wire             src_valid,
    output wire             src_ready,
    input  wire [WIDTH-1:0] src_data,
    input  wire             dst_clk,
    input  wire             dst_rst,
    output wire             dst_valid,
    output wire [WIDTH-1:0] dst_data
);

  reg  [WIDTH-1:0] hold_reg;
  reg              req_reg;
  wire             ack_sync;
  wire             req_sync;
  reg              ack_reg;
  reg              dst_valid_reg;
  reg  [WIDTH-1:0] dst_data_reg;
  wire             dst_rst_at_src;
  wire             src_rst_at_dst;

  // each half clears its toggle only while the other half is also in reset, so a reset
  // never shows the other half a false request or acknowledge
  alk_sync_bit u_sync_dst_rst (
      .clk(src_clk),
      .d  (dst_rst),
      .q  (dst_rst_at_src)
  );

  alk_sync_bit u_sync_src_rst (
      .clk(dst_clk),
      .d  (src_rst),
      .q  (src_rst_at_dst)
  );

  // source: hold the bundle and flip the request
  assign src_ready = (req_reg == ack_sync) && !src_rst;

  always @(posedge src_clk) begin
    if (src_rst && dst_rst_at_src) begin
      req_reg  <= 1'b0;
      hold_reg <= RESET_VALUE;
    end else if (src_valid && src_ready) begin
      req_reg  <= ~req_reg;
      hold_reg <= src_data;
    end
  end

  alk_sync_bit u_sync_ack (
      .clk(src_clk),
      .d  (ack_reg),
      .q  (ack_sync)
  );

  alk_sync_bit u_sync_req (
      .clk(dst_clk),
      .d  (req_reg),
      .q  (req_sync)
  );

  // destination: the held bundle is stable by the time the request arrives
  always @(posedge dst_clk) begin
    if (dst_rst) begin
      dst_valid_reg <= 1'b0;
      if (src_rst_at_dst) begin
        ack_reg      <= 1'b0;
        dst_data_reg <= RESET_VALUE;
      end
    end else if (req_sync != ack_reg) begin
      ack_reg       <= req_sync;
      dst_valid_reg <= 1'b1;
      dst_data_reg  <= hold_reg;
    end else begin
      dst_valid_reg <= 1'b0;
    end
  end

  assign dst_valid = dst_valid_reg;
  assign dst_data  = dst_data_reg;

endmodule
