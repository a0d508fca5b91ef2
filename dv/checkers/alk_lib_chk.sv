module alk_fifo_chk #(
    parameter WIDTH  = 8,
    parameter ADDR_W = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [ ADDR_W:0] count
);

  localparam int DEPTH = 1 << ADDR_W;

  wire push = wr_valid && wr_ready;
  wire pop = rd_valid && rd_ready;

  a_no_write_full :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) push |-> count < DEPTH)
  else $error("alk_fifo written while full");

  a_no_read_empty :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) pop |-> count != 0)
  else $error("alk_fifo read while empty");

  a_count_range :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) count <= DEPTH)
  else $error("alk_fifo count out of range");

  a_count_step :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) !$past(
      rst
  ) |-> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("alk_fifo count does not follow pushes and pops");

  a_head_stable :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ))
  else $error("alk_fifo head changed while not taken");

endmodule

module alk_async_fifo_chk #(
    parameter WIDTH  = 8,
    parameter ADDR_W = 4
) (
    input logic             wr_clk,
    input logic             wr_rst,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic             rd_clk,
    input logic             rd_rst,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [ ADDR_W:0] wr_bin_reg,
    input logic [ ADDR_W:0] wr_gray_reg,
    input logic [ ADDR_W:0] rd_bin_reg,
    input logic [ ADDR_W:0] rd_gray_reg
);

  localparam int DEPTH = 1 << ADDR_W;

  // occupancy from both real pointers, read across the domains on purpose
  logic [ADDR_W:0] occupancy;
  assign occupancy = wr_bin_reg - rd_bin_reg;

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (wr_rst !== 1'b0) !$past(
      wr_rst
  ) |-> $countones(
      wr_gray_reg ^ $past(wr_gray_reg)
  ) <= 1)
  else $error("alk_async_fifo write pointer changed more than one gray bit");

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (rd_rst !== 1'b0) !$past(
      rd_rst
  ) |-> $countones(
      rd_gray_reg ^ $past(rd_gray_reg)
  ) <= 1)
  else $error("alk_async_fifo read pointer changed more than one gray bit");

  a_wr_gray_code :
  assert property (@(posedge wr_clk) disable iff (wr_rst !== 1'b0)
      wr_gray_reg == (wr_bin_reg ^ (wr_bin_reg >> 1)))
  else $error("alk_async_fifo write pointer not gray coded");

  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (wr_rst !== 1'b0 || rd_rst !== 1'b0) occupancy <= DEPTH)
  else $error("alk_async_fifo written while full");

  a_no_underflow :
  assert property (@(posedge rd_clk) disable iff (wr_rst !== 1'b0 || rd_rst !== 1'b0) occupancy <= DEPTH)
  else $error("alk_async_fifo read while empty");

  a_no_read_empty :
  assert property (@(posedge rd_clk) disable iff (wr_rst !== 1'b0 || rd_rst !== 1'b0)
      rd_valid && rd_ready |-> occupancy != 0)
  else $error("alk_async_fifo read while empty");

  a_no_write_full :
  assert property (@(posedge wr_clk) disable iff (wr_rst !== 1'b0 || rd_rst !== 1'b0)
      wr_valid && wr_ready |-> occupancy != DEPTH)
  else $error("alk_async_fifo written while full");

  a_head_stable :
  assert property (@(posedge rd_clk) disable iff (rd_rst !== 1'b0)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ))
  else $error("alk_async_fifo head changed while not taken");

endmodule

module alk_cdc_bundle_chk #(
    parameter WIDTH = 32
) (
    input logic             src_clk,
    input logic             src_rst,
    input logic             src_valid,
    input logic             src_ready,
    input logic [WIDTH-1:0] hold_reg,
    input logic             dst_clk,
    input logic             dst_rst,
    input logic             dst_valid,
    input logic [WIDTH-1:0] dst_data
);

  // the acknowledge returns one dst cycle before dst_valid, so two bundles may be counted in flight
  int unsigned sent;
  int unsigned delivered;

  always_ff @(posedge src_clk) begin
    if (src_rst) sent <= 0;
    else if (src_valid && src_ready) sent <= sent + 1;
  end

  always_ff @(posedge dst_clk) begin
    if (dst_rst) delivered <= 0;
    else if (dst_valid) delivered <= delivered + 1;
  end

  a_hold_stable :
  assert property (@(posedge src_clk) disable iff (src_rst !== 1'b0) !src_ready |=> $stable(hold_reg))
  else $error("alk_cdc_bundle held bundle changed in flight");

  a_dst_stable :
  assert property (@(posedge dst_clk) disable iff (dst_rst !== 1'b0) !$past(
      dst_rst
  ) && !dst_valid |-> $stable(
      dst_data
  ))
  else $error("alk_cdc_bundle output changed without dst_valid");

  a_once :
  assert property (@(posedge dst_clk) disable iff (src_rst !== 1'b0 || dst_rst !== 1'b0)
      delivered <= sent && sent - delivered <= 2)
  else $error("alk_cdc_bundle delivered %0d of %0d bundles", delivered, sent);

endmodule

module alk_cdc_pulse_chk (
    input logic       src_clk,
    input logic       src_rst,
    input logic       src_pulse,
    input logic       dst_clk,
    input logic       dst_rst,
    input logic [3:0] src_count_reg,
    input logic [3:0] dst_count_reg
);

  // pulses may come faster than the destination takes them only for a while
  logic [3:0] outstanding;
  assign outstanding = src_count_reg - dst_count_reg;

  a_spacing :
  assert property (@(posedge src_clk) disable iff (src_rst !== 1'b0 || dst_rst !== 1'b0)
      src_pulse |-> outstanding < 7)
  else $error("alk_cdc_pulse pulses too close, %0d outstanding", outstanding);

endmodule

module alk_port_reset_chk (
    input logic clk_core,
    input logic rst_core,
    input logic mac_clk,
    input logic mac_rst,
    input logic port_rst_core,
    input logic port_rst_mac
);

  localparam int OVERLAP = 2;
  localparam int DRAIN = 16;
  localparam int ENTRY = 24;

  int core_overlap;
  int mac_overlap;
  int drain_cycles;
  bit draining;
  bit core_episode;

  // cycles of each clock with both halves in reset, per reset episode
  always_ff @(posedge clk_core) begin
    if (!port_rst_core) core_overlap <= 0;
    else if (port_rst_mac) core_overlap <= core_overlap + 1;
  end

  always_ff @(posedge mac_clk) begin
    if (!port_rst_mac) mac_overlap <= 0;
    else if (port_rst_core) mac_overlap <= mac_overlap + 1;
  end

  // core cycles from mac_rst until the core half enters reset, and whether a core reset
  // takes part in the episode
  always_ff @(posedge clk_core) begin
    if (port_rst_core || rst_core) begin
      draining     <= 1'b0;
      drain_cycles <= 0;
    end else if (mac_rst || draining) begin
      draining     <= 1'b1;
      drain_cycles <= drain_cycles + 1;
    end
    if (rst_core) core_episode <= 1'b1;
    else if (!port_rst_core && !port_rst_mac) core_episode <= 1'b0;
  end

  a_core_follows_input :
  assert property (@(posedge clk_core) rst_core |-> port_rst_core)
  else $error("alk_port_reset core half not in reset during rst_core");

  a_mac_follows_input :
  assert property (@(posedge mac_clk) mac_rst |-> port_rst_mac)
  else $error("alk_port_reset mac half not in reset during mac_rst");

  a_core_sees_mac :
  assert property (@(posedge clk_core) mac_rst |-> ##[0:ENTRY] port_rst_core)
  else $error("alk_port_reset core half missed mac_rst");

  a_core_drains :
  assert property (@(posedge clk_core) $rose(port_rst_core) && !rst_core && draining |->
      drain_cycles >= DRAIN)
  else $error("alk_port_reset core half entered reset %0d cycles after mac_rst", drain_cycles);

  a_core_release :
  assert property (@(posedge clk_core) $fell(port_rst_core) |-> !$past(rst_core) && !$past(mac_rst))
  else $error("alk_port_reset core half released while an input is high");

  a_mac_release :
  assert property (@(posedge mac_clk) $fell(port_rst_mac) |-> !$past(mac_rst))
  else $error("alk_port_reset mac half released while mac_rst is high");

  a_mac_after_core :
  assert property (@(posedge mac_clk) $fell(port_rst_mac) |->
      !$past(port_rst_core) || core_episode || $past(rst_core))
  else $error("alk_port_reset mac half left reset before the core half");

  a_core_overlap :
  assert property (@(posedge clk_core) $fell(port_rst_core) |-> $past(core_overlap) >= OVERLAP)
  else $error("alk_port_reset core half released after %0d overlap cycles", $past(core_overlap));

  a_mac_overlap :
  assert property (@(posedge mac_clk) $fell(port_rst_mac) |-> $past(mac_overlap) >= OVERLAP)
  else $error("alk_port_reset mac half released after %0d overlap cycles", $past(mac_overlap));

endmodule

// Words that a MAC half writes into a crossing towards the core. When the core half enters reset
// a drain's length after the MAC half, it must have taken every one of them. A core reset puts
// the core half in reset first, and then the words may be lost.
module alk_drain_chk #(
    parameter int DRAIN = 16
) (
    input logic clk_core,
    input logic core_rst,
    input logic mac_clk,
    input logic mac_rst,
    input logic push,
    input logic take
);

  int pushed;
  int taken;
  int mac_reset_cycles;
  bit armed;

  always_ff @(posedge mac_clk) begin
    if (push === 1'b1) pushed <= pushed + 1;
  end

  // The counts are compared only after both halves were once in reset together, which clears the
  // crossing, so that a start from random values is not taken for a loss.
  initial armed = 1'b0;

  always_ff @(posedge clk_core) begin
    if (mac_rst !== 1'b1) mac_reset_cycles <= 0;
    else mac_reset_cycles <= mac_reset_cycles + 1;

    if (core_rst === 1'b1 && mac_rst === 1'b1) begin
      taken <= pushed;
      armed <= 1'b1;
    end else if (take === 1'b1) begin
      taken <= taken + 1;
    end
  end

  a_taken_before_reset :
  assert property (@(posedge clk_core)
      armed && $rose(core_rst) && mac_reset_cycles >= DRAIN |-> taken == pushed)
  else $error("%0d words written by the mac half lost when the core half entered reset",
              pushed - taken);

  a_no_extra_words :
  assert property (@(posedge clk_core) armed |-> pushed - taken >= 0)
  else $error("the core half took %0d words more than the mac half wrote", taken - pushed);

endmodule

module alk_rr_arb_chk #(
    parameter N     = 4,
    parameter IDX_W = 2
) (
    input logic             clk,
    input logic             rst,
    input logic [    N-1:0] req,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_idx,
    input logic             grant_any
);

  a_onehot :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) $onehot0(grant))
  else $error("alk_rr_arb grant not one-hot");

  a_granted_requests :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (grant & ~req) == '0)
  else $error("alk_rr_arb granted a requester that did not ask");

  a_any :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) grant_any == (|req) && grant_any == (|grant))
  else $error("alk_rr_arb grant_any wrong");

  a_index :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) grant_any |-> grant[grant_idx])
  else $error("alk_rr_arb grant_idx does not match grant");

endmodule

bind alk_fifo alk_fifo_chk #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_alk_fifo_chk (
    .clk     (clk),
    .rst     (rst),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .count   (count)
);

bind alk_async_fifo alk_async_fifo_chk #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_alk_async_fifo_chk (
    .wr_clk     (wr_clk),
    .wr_rst     (wr_rst),
    .wr_valid   (wr_valid),
    .wr_ready   (wr_ready),
    .rd_clk     (rd_clk),
    .rd_rst     (rd_rst),
    .rd_valid   (rd_valid),
    .rd_ready   (rd_ready),
    .rd_data    (rd_data),
    .wr_bin_reg (wr_bin_reg),
    .wr_gray_reg(wr_gray_reg),
    .rd_bin_reg (rd_bin_reg),
    .rd_gray_reg(rd_gray_reg)
);

bind alk_cdc_bundle alk_cdc_bundle_chk #(
    .WIDTH(WIDTH)
) u_alk_cdc_bundle_chk (
    .src_clk  (src_clk),
    .src_rst  (src_rst),
    .src_valid(src_valid),
    .src_ready(src_ready),
    .hold_reg (hold_reg),
    .dst_clk  (dst_clk),
    .dst_rst  (dst_rst),
    .dst_valid(dst_valid),
    .dst_data (dst_data)
);

bind alk_cdc_pulse alk_cdc_pulse_chk u_alk_cdc_pulse_chk (
    .src_clk      (src_clk),
    .src_rst      (src_rst),
    .src_pulse    (src_pulse),
    .dst_clk      (dst_clk),
    .dst_rst      (dst_rst),
    .src_count_reg(src_count_reg),
    .dst_count_reg(dst_count_reg)
);

bind alk_port_reset alk_port_reset_chk u_alk_port_reset_chk (
    .clk_core     (clk_core),
    .rst_core     (rst_core),
    .mac_clk      (mac_clk),
    .mac_rst      (mac_rst),
    .port_rst_core(port_rst_core),
    .port_rst_mac (port_rst_mac)
);

bind alk_rr_arb alk_rr_arb_chk #(
    .N    (N),
    .IDX_W(IDX_W)
) u_alk_rr_arb_chk (
    .clk      (clk),
    .rst      (rst),
    .req      (req),
    .grant    (grant),
    .grant_idx(grant_idx),
    .grant_any(grant_any)
);
