// Plane states and drain
module ins_bal_state
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [NUM_PLANES-1:0] i_enable,
    input logic [NUM_PLANES-1:0] i_enable_ahead,

    // Drain inputs
    input logic [NUM_PLANES-1:0] i_inflight,
    input logic [NUM_PLANES-1:0] i_bind_pending[NUM_PORTS],
    input logic [NUM_PLANES-1:0] i_ready_empty [NUM_PORTS],
    input logic [NUM_PLANES-1:0] i_plane_idle,

    // Planes that are ACTIVE in the next cycle, and the same a cycle ahead
    output logic [NUM_PLANES-1:0] o_accept_nxt,
    output logic [NUM_PLANES-1:0] o_accept_ahead,

    output logic         [NUM_PLANES-1:0] o_plane_enable,
    output plane_state_e                  o_plane_state          [NUM_PLANES],
    output logic         [NUM_PLANES-1:0] o_plane_disabled_event,
    output logic                          o_disable_refused_event
);

  localparam int HOLD_W = $clog2(DRAIN_HOLD + 1);

  plane_state_e                  state_r          [NUM_PLANES];
  plane_state_e                  state_nxt        [NUM_PLANES];
  logic         [    HOLD_W-1:0] hold_r           [NUM_PLANES];
  logic         [NUM_PLANES-1:0] active;
  logic         [NUM_PLANES-1:0] stop_req;
  logic         [NUM_PLANES-1:0] keep;
  logic         [NUM_PLANES-1:0] quiet;
  logic         [NUM_PLANES-1:0] drained;
  logic         [NUM_PLANES-1:0] refused_r;
  logic         [NUM_PLANES-1:0] refused;
  logic         [NUM_PLANES-1:0] disabled_event_r;
  logic                          refused_event_r;
  logic         [NUM_PLANES-1:0] active_ahead;
  logic         [NUM_PLANES-1:0] stop_ahead;
  logic         [NUM_PLANES-1:0] keep_ahead;
  logic         [NUM_PLANES-1:0] accept_ahead;
  logic         [NUM_PLANES-1:0] accept_r;

  function automatic logic [NUM_PLANES-1:0] lowest(input logic [NUM_PLANES-1:0] vec);
    return vec & (~vec + 1'b1);
  endfunction

  // Refuse to stop the last accepting plane
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      active[k] = (state_r[k] == PLANE_ACTIVE);
    end
    stop_req = active & ~i_enable;
    keep     = ((active & ~stop_req) == '0) ? lowest(stop_req) : '0;
    refused  = keep;
  end

  // Drain condition per plane
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      quiet[k] = !i_inflight[k] && i_plane_idle[k];
      for (int p = 0; p < NUM_PORTS; p++) begin
        quiet[k] = quiet[k] && !i_bind_pending[p][k] && i_ready_empty[p][k];
      end
      drained[k] = quiet[k] && (hold_r[k] == HOLD_W'(DRAIN_HOLD - 1));
    end
  end

  // Step the plane states
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      state_nxt[k] = state_r[k];
      unique case (state_r[k])
        PLANE_ACTIVE: begin
          if (stop_req[k] && !keep[k]) begin
            state_nxt[k] = PLANE_DRAINING;
          end
        end
        PLANE_DRAINING: begin
          if (i_enable_ahead[k]) begin
            state_nxt[k] = PLANE_ACTIVE;
          end else if (drained[k]) begin
            state_nxt[k] = PLANE_DISABLED;
          end
        end
        default: begin
          if (i_enable_ahead[k]) begin
            state_nxt[k] = PLANE_ACTIVE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        state_r[k] <= PLANE_ACTIVE;
        hold_r[k]  <= '0;
      end
      refused_r        <= '0;
      disabled_event_r <= '0;
      refused_event_r  <= 1'b0;
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        state_r[k] <= state_nxt[k];
        if (state_r[k] == PLANE_DRAINING && quiet[k] && !drained[k]) begin
          hold_r[k] <= hold_r[k] + 1'b1;
        end else begin
          hold_r[k] <= '0;
        end
        disabled_event_r[k] <= (state_r[k] == PLANE_DRAINING) && (state_nxt[k] == PLANE_DISABLED);
      end
      refused_r       <= (refused_r | refused) & ~i_enable;
      refused_event_r <= (refused & ~refused_r) != '0;
    end
  end

  // Derive next-cycle accepting planes a cycle ahead, from the next state and the next
  // settled enables. A plane that returns to service is chosen only once it is ACTIVE,
  // because its return follows the enable as written and cannot be known a cycle ahead.
  // Reset leaves every plane ACTIVE, which the register must see while reset is asserted.
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      active_ahead[k] = !i_rst_n || (state_nxt[k] == PLANE_ACTIVE);
    end
    stop_ahead   = active_ahead & ~i_enable_ahead;
    keep_ahead   = ((active_ahead & ~stop_ahead) == '0) ? lowest(stop_ahead) : '0;
    accept_ahead = active_ahead & ~(stop_ahead & ~keep_ahead);
  end

  always_ff @(posedge i_clk) begin
    accept_r <= accept_ahead;
  end

  assign o_accept_nxt   = accept_r;
  assign o_accept_ahead = accept_ahead;

  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      o_plane_enable[k] = (state_r[k] != PLANE_DISABLED);
      o_plane_state[k]  = state_r[k];
    end
  end

  assign o_plane_disabled_event  = disabled_event_r;
  assign o_disable_refused_event = refused_event_r;

`ifndef SYNTHESIS
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_accept
    a_accept_is_next_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_accept_nxt[k] |-> (state_nxt[k] == PLANE_ACTIVE));
    a_accept_matches_enable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_accept_nxt[k] == (active[k] && !(stop_req[k] && !keep[k])));
  end
  a_one_plane_accepts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept_nxt != '0);
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_check
    a_disable_when_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[k] == PLANE_DRAINING && state_nxt[k] == PLANE_DISABLED |->
        quiet[k] && $past(
        quiet[k], 1
    ) && $past(
        quiet[k], 2
    ) && $past(
        quiet[k], 3
    ));
    a_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[k] inside {PLANE_ACTIVE, PLANE_DRAINING, PLANE_DISABLED});
  end
`endif

endmodule
