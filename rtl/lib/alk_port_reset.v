module alk_port_reset (
    input  wire clk_core,
    input  wire rst_core,
    input  wire mac_clk,
    input  wire mac_rst,
    output wire port_rst_core,
    output wire port_rst_mac
);

  localparam [1:0] CORE_IDLE = 2'd0;
  localparam [1:0] CORE_REQ = 2'd1;
  localparam [1:0] CORE_DROP = 2'd2;

  localparam MAC_IDLE = 1'b0;
  localparam MAC_RESET = 1'b1;
  // The core half leaves reset this many cycles after the acknowledge falls, so that it still
  // leaves after the mac half once both have passed the stages of their reset trees.
  localparam [3:0] SETTLE_CYCLES = 4'd11;

  // core half
  reg  [1:0] core_state_reg;
  reg  [1:0] core_state_next;
  reg        pending_reg;
  reg  [3:0] settle_reg;
  reg        req_reg;
  wire       mac_rst_at_core;
  wire       ack_at_core;
  wire       core_cause;

  // mac half
  reg        mac_state_reg;
  reg        mac_state_next;
  reg  [1:0] overlap_reg;
  wire       overlap_done;
  reg        ack_reg;
  reg        ack_next;
  wire       req_at_mac;
  wire       mac_rst_held;

  // crossings
  alk_sync_reset u_sync_mac_rst (
      .clk    (clk_core),
      .rst_in (mac_rst),
      .rst_out(mac_rst_at_core)
  );

  alk_sync_bit u_sync_ack (
      .clk(clk_core),
      .d  (ack_reg),
      .q  (ack_at_core)
  );

  alk_sync_bit u_sync_req (
      .clk(mac_clk),
      .d  (req_reg),
      .q  (req_at_mac)
  );

  alk_sync_reset u_sync_mac_rst_local (
      .clk    (mac_clk),
      .rst_in (mac_rst),
      .rst_out(mac_rst_held)
  );

  // core request
  assign core_cause = rst_core || mac_rst_at_core;

  // a new request waits for the last acknowledge to be seen low, so that an acknowledge
  // always answers the request in flight
  always @(*) begin
    core_state_next = core_state_reg;
    case (core_state_reg)
      CORE_REQ: begin
        if (ack_at_core && !core_cause) begin
          core_state_next = CORE_DROP;
        end
      end
      CORE_DROP: begin
        if (!ack_at_core) begin
          if (core_cause || pending_reg) begin
            core_state_next = CORE_REQ;
          end else if (settle_reg == SETTLE_CYCLES) begin
            core_state_next = CORE_IDLE;
          end
        end
      end
      default: begin
        if (core_cause) begin
          core_state_next = CORE_REQ;
        end
      end
    endcase
  end

  // rst_core sets the request only while the acknowledge is low, which is where every state goes
  // with a cause anyway. A withdrawn request still waiting for its acknowledge to fall must not be
  // raised again on top of it, or the stale acknowledge would answer the new request.
  always @(posedge clk_core) begin
    if (rst_core && !ack_at_core) begin
      core_state_reg <= CORE_REQ;
    end else begin
      core_state_reg <= core_state_next;
    end
    pending_reg <= (core_state_next == CORE_DROP) && (pending_reg || core_cause);
    if (core_state_reg != CORE_DROP || ack_at_core) begin
      settle_reg <= 4'd0;
    end else if (settle_reg != SETTLE_CYCLES) begin
      settle_reg <= settle_reg + 1'b1;
    end
  end

  // mac_rst clears the request and the acknowledge at once, asynchronously, so that both
  // synchronizers are flushed before either half leaves reset, even after a pulse shorter than
  // a clock period. Both are held low through the synchronized reset, which keeps the
  // asynchronous release away from a changing input.
  always @(posedge clk_core or posedge mac_rst) begin
    if (mac_rst) begin
      req_reg <= 1'b0;
    end else begin
      req_reg <= (core_state_next == CORE_REQ) && !mac_rst_at_core;
    end
  end

  assign port_rst_core = rst_core || (core_state_reg != CORE_IDLE);

  // mac acknowledge
  // the overlap is a shift of the request rather than a count, so that it is known after two
  // cycles from any state, also in a simulation that starts from X
  assign overlap_done  = &overlap_reg;

  always @(*) begin
    ack_next = req_at_mac && (mac_state_reg == MAC_RESET) && (ack_reg || overlap_done);
  end

  // a local reset holds the mac half until a request has been acknowledged and withdrawn.
  // The core sends one after every mac_rst.
  always @(*) begin
    mac_state_next = mac_state_reg;
    if (mac_rst_held || req_at_mac) begin
      mac_state_next = MAC_RESET;
    end else if (ack_reg) begin
      mac_state_next = MAC_IDLE;
    end
  end

  always @(posedge mac_clk or posedge mac_rst) begin
    if (mac_rst) begin
      ack_reg <= 1'b0;
    end else begin
      ack_reg <= ack_next && !mac_rst_held;
    end
  end

  always @(posedge mac_clk) begin
    mac_state_reg <= mac_state_next;
    overlap_reg   <= {overlap_reg[0], !mac_rst_held && req_at_mac && (mac_state_reg == MAC_RESET)};
  end

  assign port_rst_mac = mac_rst || mac_rst_held || (mac_state_reg == MAC_RESET);

endmodule
