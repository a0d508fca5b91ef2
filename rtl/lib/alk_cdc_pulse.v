module alk_cdc_pulse (
    input  wire src_clk,
    input  wire src_rst,
    input  wire src_pulse,
    input  wire dst_clk,
    input  wire dst_rst,
    output wire dst_pulse
);

  localparam COUNT_W = 4;

  // pulses are counted in gray code rather than toggled, so that pulses closer together
  // than a dst period are all delivered, up to seven outstanding
  reg     [COUNT_W-1:0] src_count_reg;
  reg     [COUNT_W-1:0] src_gray_reg;
  wire    [COUNT_W-1:0] src_count_next;
  wire    [COUNT_W-1:0] dst_gray_sync;
  reg     [COUNT_W-1:0] dst_seen_bin;
  reg     [COUNT_W-1:0] dst_count_reg;
  reg                   dst_pulse_reg;
  wire                  dst_rst_at_src;
  wire                  src_rst_at_dst;
  integer               i;

  // each half clears its count only while the other half is also in reset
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

  // source count
  assign src_count_next = src_count_reg + 1'b1;

  always @(posedge src_clk) begin
    if (src_rst) begin
      if (dst_rst_at_src) begin
        src_count_reg <= {COUNT_W{1'b0}};
        src_gray_reg  <= {COUNT_W{1'b0}};
      end
    end else if (src_pulse) begin
      src_count_reg <= src_count_next;
      src_gray_reg  <= src_count_next ^ (src_count_next >> 1);
    end
  end

  alk_sync_bit #(
      .WIDTH(COUNT_W)
  ) u_sync (
      .clk(dst_clk),
      .d  (src_gray_reg),
      .q  (dst_gray_sync)
  );

  // gray to binary
  always @(*) begin
    dst_seen_bin[COUNT_W-1] = dst_gray_sync[COUNT_W-1];
    for (i = COUNT_W - 2; i >= 0; i = i - 1) begin
      dst_seen_bin[i] = dst_seen_bin[i+1] ^ dst_gray_sync[i];
    end
  end

  // one output pulse per counted source pulse
  always @(posedge dst_clk) begin
    if (dst_rst) begin
      if (src_rst_at_dst) begin
        dst_count_reg <= {COUNT_W{1'b0}};
      end
      dst_pulse_reg <= 1'b0;
    end else if (dst_count_reg != dst_seen_bin) begin
      dst_count_reg <= dst_count_reg + 1'b1;
      dst_pulse_reg <= 1'b1;
    end else begin
      dst_pulse_reg <= 1'b0;
    end
  end

  assign dst_pulse = dst_pulse_reg;

endmodule
