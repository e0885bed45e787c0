// Balancer test harness
module tb_bal
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS  = MAX_PORTS,
    parameter  int NUM_PLANES = MAX_PLANES,
    localparam int LANES      = NUM_PORTS * NUM_SEGS,
    localparam int REQ_BITS   = $bits(bal_req_t),
    localparam int RSP_BITS   = $bits(bal_rsp_t),
    localparam int PROF_BITS  = $bits(prof_t)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic [          NUM_PLANES-1:0] i_plane_enable,
    input  logic [             NUM_VCS-1:0] i_vc_adaptive,
    input  logic [                    15:0] i_prof_window,
    input  logic [                     7:0] i_tolerance,
    input  logic [                     7:0] i_pair_limit,
    input  logic [      LANES*REQ_BITS-1:0] i_req_flat,
    input  logic [     LANES*PROF_BITS-1:0] i_prof_flat,
    input  logic [NUM_PORTS*NUM_PLANES-1:0] i_bind_pending_flat,
    input  logic [NUM_PORTS*NUM_PLANES-1:0] i_ready_empty_flat,
    input  logic [          NUM_PLANES-1:0] i_plane_idle,
    input  logic [NUM_PLANES*NUM_PORTS-1:0] i_congested_flat,
    output logic [      LANES*RSP_BITS-1:0] o_rsp_flat,
    output logic [          NUM_PLANES-1:0] o_plane_enable,
    output logic [        NUM_PLANES*2-1:0] o_plane_state_flat,
    output logic [          NUM_PLANES-1:0] o_plane_disabled_event,
    output logic                            o_disable_refused_event
);

  mgmt_cfg_t                     cfg;
  bal_req_t                      req         [ NUM_PORTS] [NUM_SEGS];
  bal_rsp_t                      rsp         [ NUM_PORTS] [NUM_SEGS];
  prof_t                         prof        [ NUM_PORTS] [NUM_SEGS];
  logic         [NUM_PLANES-1:0] bind_pending[ NUM_PORTS];
  logic         [NUM_PLANES-1:0] ready_empty [ NUM_PORTS];
  logic         [ NUM_PORTS-1:0] congested   [NUM_PLANES];
  plane_state_e                  state       [NUM_PLANES];

  // Build the settings from the fields the balancer reads
  always_comb begin
    cfg                              = '0;
    cfg.plane_enable[NUM_PLANES-1:0] = i_plane_enable;
    cfg.vc_adaptive                  = i_vc_adaptive;
    cfg.prof_window                  = i_prof_window;
    cfg.tolerance                    = i_tolerance;
    cfg.pair_limit                   = i_pair_limit;
  end

  // Unpack and pack the port arrays
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign bind_pending[p] = i_bind_pending_flat[p*NUM_PLANES+:NUM_PLANES];
    assign ready_empty[p]  = i_ready_empty_flat[p*NUM_PLANES+:NUM_PLANES];
    for (genvar l = 0; l < NUM_SEGS; l++) begin : g_lane
      assign req[p][l] = i_req_flat[(p*NUM_SEGS+l)*REQ_BITS+:REQ_BITS];
      assign prof[p][l] = i_prof_flat[(p*NUM_SEGS+l)*PROF_BITS+:PROF_BITS];
      assign o_rsp_flat[(p*NUM_SEGS+l)*RSP_BITS+:RSP_BITS] = rsp[p][l];
    end
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane
    assign congested[k]               = i_congested_flat[k*NUM_PORTS+:NUM_PORTS];
    assign o_plane_state_flat[2*k+:2] = state[k];
  end

  ins_bal #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_dut (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cfg                  (cfg),
      .i_req                  (req),
      .o_rsp                  (rsp),
      .i_prof                 (prof),
      .i_bind_pending         (bind_pending),
      .i_ready_empty          (ready_empty),
      .i_plane_idle           (i_plane_idle),
      .i_congested            (congested),
      .o_plane_enable         (o_plane_enable),
      .o_plane_state          (state),
      .o_plane_disabled_event (o_plane_disabled_event),
      .o_disable_refused_event(o_disable_refused_event)
  );

endmodule
