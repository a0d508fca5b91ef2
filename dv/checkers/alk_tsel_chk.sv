module alk_tsel_launch_chk (
    input logic       clk,
    input logic       rst,
    input logic       enable,
    input logic [1:0] start,
    input logic [1:0] launch,
    input logic [1:0] chan_head_ready,
    input logic       fetch_valid,
    input logic       fetch_ready,
    input logic [3:0] fetch_data,
    input logic [7:0] known,
    input logic [7:0] head_valid_reg,
    input logic [3:0] window,
    input logic [7:0] class_chan_reg,
    input logic [15:0] inflight_reg
);

  a_start_enabled :
  assert property (@(posedge clk) disable iff (rst) start != 2'b00 |-> enable)
  else $error("frame started with transmit disabled or no valid replica");

  a_start_head_ready :
  assert property (@(posedge clk) disable iff (rst)
      (start[0] |-> chan_head_ready[0]) and (start[1] |-> chan_head_ready[1]))
  else $error("frame started before it was safe from underrun");

  a_launch_pulse :
  assert property (@(posedge clk) disable iff (rst)
      (launch[0] |=> !launch[0]) and (launch[1] |=> !launch[1]))
  else $error("launch held for two cycles");

  // fetch crossing
  a_fetch_room :
  assert property (@(posedge clk) disable iff (rst) fetch_valid |-> fetch_ready)
  else $error("fetch written to a full crossing");

  a_fetch_known :
  assert property (@(posedge clk) disable iff (rst)
      fetch_valid |-> known[fetch_data[2:0]] && head_valid_reg[fetch_data[2:0]])
  else $error("fetch of a class whose status is stale or empty");

  a_fetch_window :
  assert property (@(posedge clk) disable iff (rst) window <= 4'd14)
  else $error("more than 14 fetches not reflected in the status");

  // a class changes channel only with nothing of it fetched or on the wire
  for (genvar c = 0; c < 8; c++) begin : g_class
    a_move_empty :
    assert property (@(posedge clk) disable iff (rst)
        class_chan_reg[c] != $past(class_chan_reg[c]) |-> $past(inflight_reg[c*2+:2]) == 2'd0)
    else $error("class %0d changed channel with frames in flight", c);
  end

endmodule

module alk_tsel_chk (
    input logic       clk_core,
    input logic       port_rst_core,
    input logic       m_fetch_valid,
    input logic       m_fetch_ready,
    input logic [2:0] m_fetch_class,
    input logic       m_fetch_channel,
    input logic       tx_hold
);

  a_fetch_held :
  assert property (@(posedge clk_core) disable iff (port_rst_core)
      m_fetch_valid && !m_fetch_ready |=> m_fetch_valid && $stable(m_fetch_class) && $stable(m_fetch_channel))
  else $error("fetch request changed before obuf took it");

  a_hold_low :
  assert property (@(posedge clk_core) !tx_hold)
  else $error("hold requested without hold operations");

endmodule

bind alk_tsel_launch alk_tsel_launch_chk u_chk (.*);
bind alk_tsel alk_tsel_chk u_chk (.*);
