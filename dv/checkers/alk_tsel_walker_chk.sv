`include "alk_defs.vh"

module alk_tsel_walker_ring_chk #(
    parameter ADDR_W = 5
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  port_rst,
    input logic                  event_write,
    input logic [`ALK_GEV_W-1:0] event_data,
    input logic                  event_full,
    input logic                  m_gev_valid,
    input logic                  m_gev_ready,
    input logic [`ALK_GEV_W-1:0] m_gev_data,
    input logic [      ADDR_W:0] sent_count,
    input logic [      ADDR_W:0] held_count
);

  logic        written_any;
  logic [63:0] written_time;
  logic [ 3:0] written_epoch;
  logic        sent_any;
  logic [63:0] sent_time;
  logic [ 3:0] sent_epoch;

  wire         send = m_gev_valid && m_gev_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      written_any <= 1'b0;
    end else if (event_write) begin
      written_any   <= 1'b1;
      written_time  <= event_data[`ALK_GEV_TIME];
      written_epoch <= event_data[`ALK_GEV_EPOCH];
    end
  end

  always_ff @(posedge clk) begin
    if (rst || port_rst) begin
      sent_any <= 1'b0;
    end else if (send) begin
      sent_any   <= 1'b1;
      sent_time  <= m_gev_data[`ALK_GEV_TIME];
      sent_epoch <= m_gev_data[`ALK_GEV_EPOCH];
    end
  end

  // handshake
  a_gev_held :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || port_rst !== 1'b0)
      m_gev_valid && !m_gev_ready |=> m_gev_valid && $stable(
      m_gev_data
  ))
  else $error("gate event changed or withdrawn before it was taken");

  a_gev_quiet_in_reset :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) port_rst |-> !m_gev_valid)
  else $error("gate event offered while the port is in reset");

  a_gev_first_now :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || port_rst !== 1'b0)
      send && (!sent_any || m_gev_data[`ALK_GEV_EPOCH] != sent_epoch) |-> m_gev_data[`ALK_GEV_NOW])
  else $error("first gate event of an epoch or after a port reset is not NOW");

  // time order within an epoch
  a_gev_order :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || port_rst !== 1'b0)
      send && sent_any && !m_gev_data[`ALK_GEV_NOW] && m_gev_data[`ALK_GEV_EPOCH] == sent_epoch
      |-> m_gev_data[`ALK_GEV_TIME] > sent_time)
  else $error("gate event not later than the previous one of its epoch");

  a_write_order :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      event_write && written_any && !event_data[`ALK_GEV_NOW] && event_data[`ALK_GEV_EPOCH] == written_epoch
      |-> event_data[`ALK_GEV_TIME] > written_time)
  else $error("walker produced a gate event out of time order");

  // ring bookkeeping
  a_write_room :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) event_write |-> !event_full)
  else $error("gate event written to a full ring");

  a_pointers :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) sent_count <= held_count && held_count <= (1 << ADDR_W))
  else $error("ring pointers out of order");

endmodule

bind alk_tsel_walker_ring alk_tsel_walker_ring_chk #(.ADDR_W(ADDR_W)) u_chk (.*);
