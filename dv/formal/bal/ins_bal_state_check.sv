// Balancer plane state checks for the simulator
module ins_bal_state_check
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS  = MAX_PORTS,
    parameter  int NUM_PLANES = MAX_PLANES,
    localparam int HOLD_W     = $clog2(DRAIN_HOLD + 1)
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic         [NUM_PLANES-1:0] i_enable,
    input logic         [NUM_PLANES-1:0] i_inflight,
    input logic         [NUM_PLANES-1:0] i_bind_pending[NUM_PORTS],
    input logic         [NUM_PLANES-1:0] i_ready_empty [NUM_PORTS],
    input logic         [NUM_PLANES-1:0] i_plane_idle,
    input logic         [NUM_PLANES-1:0] i_accept,
    input plane_state_e                  i_state       [NUM_PLANES]
);

  logic         [NUM_PLANES-1:0] quiet;
  logic         [    HOLD_W-1:0] quiet_run_r [NUM_PLANES];
  logic         [NUM_PLANES-1:0] active;
  logic         [NUM_PLANES-1:0] stop;
  logic         [NUM_PLANES-1:0] keep;
  logic         [NUM_PLANES-1:0] accept_expected;

  // Count quiet cycles in a row, answers still in the lookup pipeline included
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      quiet[k] = !i_inflight[k] && i_plane_idle[k];
      for (int p = 0; p < NUM_PORTS; p++) begin
        quiet[k] = quiet[k] && !i_bind_pending[p][k] && i_ready_empty[p][k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      if (!i_rst_n || !quiet[k]) begin
        quiet_run_r[k] <= '0;
      end else if (quiet_run_r[k] != HOLD_W'(DRAIN_HOLD)) begin
        quiet_run_r[k] <= quiet_run_r[k] + 1'b1;
      end
    end
  end

  // Derive the accepting planes from the states and the registered enables
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      active[k] = (i_state[k] == PLANE_ACTIVE);
    end
    stop            = active & ~i_enable;
    keep            = ((active & ~stop) == '0) ? (stop & (~stop + 1'b1)) : '0;
    accept_expected = active & ~(stop & ~keep);
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane
    a_drained_before_disable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_state[k] == PLANE_DRAINING ##1 i_state[k] == PLANE_DISABLED |->
          quiet_run_r[k] == HOLD_W'(DRAIN_HOLD));
    a_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_state[k] inside {PLANE_ACTIVE, PLANE_DRAINING, PLANE_DISABLED});
  end

  a_accept_follows_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept == accept_expected);
  a_some_plane_accepts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept != '0);

endmodule
