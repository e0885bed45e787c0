// Plane balancer
module ins_bal
  import ins_pkg::*;
#(
  parameter int NUM_PORTS  = MAX_PORTS,
  parameter int NUM_PLANES = MAX_PLANES
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  mgmt_cfg_t             i_cfg,

  // Lookups and byte counts from every ingress
  input  bal_req_t              i_req            [NUM_PORTS][NUM_SEGS],
  output bal_rsp_t              o_rsp            [NUM_PORTS][NUM_SEGS],
  input  prof_t                 i_prof           [NUM_PORTS][NUM_SEGS],

  // Drain inputs
  input  logic [NUM_PLANES-1:0] i_bind_pending   [NUM_PORTS],
  input  logic [NUM_PLANES-1:0] i_ready_empty    [NUM_PORTS],
  input  logic [NUM_PLANES-1:0] i_plane_idle,
  input  logic [NUM_PORTS-1:0]  i_congested      [NUM_PLANES],

  // Plane control and status
  output logic [NUM_PLANES-1:0] o_plane_enable,
  output plane_state_e          o_plane_state    [NUM_PLANES],
  output logic [NUM_PLANES-1:0] o_plane_disabled_event,
  output logic                  o_disable_refused_event
);

endmodule
