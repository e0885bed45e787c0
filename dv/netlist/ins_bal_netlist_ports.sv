// Balancer netlist behind the RTL ports
module ins_bal
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input mgmt_cfg_t i_cfg,

    input  bal_req_t i_req [NUM_PORTS][NUM_SEGS],
    output bal_rsp_t o_rsp [NUM_PORTS][NUM_SEGS],
    input  prof_t    i_prof[NUM_PORTS][NUM_SEGS],

    input logic [NUM_PLANES-1:0] i_bind_pending[ NUM_PORTS],
    input logic [NUM_PLANES-1:0] i_ready_empty [ NUM_PORTS],
    input logic [NUM_PLANES-1:0] i_plane_idle,
    input logic [ NUM_PORTS-1:0] i_congested   [NUM_PLANES],

    output logic         [NUM_PLANES-1:0] o_plane_enable,
    output plane_state_e                  o_plane_state          [NUM_PLANES],
    output logic         [NUM_PLANES-1:0] o_plane_disabled_event,
    output logic                          o_disable_refused_event
);

  // Synthesis writes an unpacked array port as one vector, element 0 in the top bits,
  // which is the order of a bit-stream cast
  typedef logic [NUM_PORTS*NUM_SEGS*$bits(bal_req_t)-1:0] req_flat_t;
  typedef logic [NUM_PORTS*NUM_SEGS*$bits(bal_rsp_t)-1:0] rsp_flat_t;
  typedef logic [NUM_PORTS*NUM_SEGS*$bits(prof_t)-1:0] prof_flat_t;
  typedef logic [NUM_PORTS*NUM_PLANES-1:0] port_plane_flat_t;
  typedef logic [NUM_PLANES*$bits(plane_state_e)-1:0] state_flat_t;
  typedef bal_rsp_t rsp_array_t[NUM_PORTS][NUM_SEGS];
  typedef plane_state_e state_array_t[NUM_PLANES];

  req_flat_t        req_flat;
  rsp_flat_t        rsp_flat;
  prof_flat_t       prof_flat;
  port_plane_flat_t bind_pending_flat;
  port_plane_flat_t ready_empty_flat;
  port_plane_flat_t congested_flat;
  state_flat_t      state_flat;

  // Stop on a size the netlist was not built for
  if (NUM_PORTS != MAX_PORTS || NUM_PLANES != MAX_PLANES) begin : g_size
    $fatal(1, "the balancer netlist is built for %0d ports and %0d planes", MAX_PORTS, MAX_PLANES);
  end

  // Pack and unpack the array ports
  assign req_flat          = req_flat_t'(i_req);
  assign prof_flat         = prof_flat_t'(i_prof);
  assign bind_pending_flat = port_plane_flat_t'(i_bind_pending);
  assign ready_empty_flat  = port_plane_flat_t'(i_ready_empty);
  assign congested_flat    = port_plane_flat_t'(i_congested);
  assign o_rsp             = rsp_array_t'(rsp_flat);
  assign o_plane_state     = state_array_t'(state_flat);

  ins_bal_netlist u_netlist (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cfg                  (i_cfg),
      .i_req                  (req_flat),
      .o_rsp                  (rsp_flat),
      .i_prof                 (prof_flat),
      .i_bind_pending         (bind_pending_flat),
      .i_ready_empty          (ready_empty_flat),
      .i_plane_idle           (i_plane_idle),
      .i_congested            (congested_flat),
      .o_plane_enable         (o_plane_enable),
      .o_plane_state          (state_flat),
      .o_plane_disabled_event (o_plane_disabled_event),
      .o_disable_refused_event(o_disable_refused_event)
  );

endmodule
