// Plane balancer
module ins_bal
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input logic      i_clk,
    input logic      i_rst_n,
    // The balancer reads only its own fields of the shared settings
    /* verilator lint_off UNUSEDSIGNAL */
    input mgmt_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lookups and byte counts from every ingress
    input  bal_req_t i_req [NUM_PORTS][NUM_SEGS],
    output bal_rsp_t o_rsp [NUM_PORTS][NUM_SEGS],
    input  prof_t    i_prof[NUM_PORTS][NUM_SEGS],

    // Drain inputs
    input logic [NUM_PLANES-1:0] i_bind_pending[ NUM_PORTS],
    input logic [NUM_PLANES-1:0] i_ready_empty [ NUM_PORTS],
    input logic [NUM_PLANES-1:0] i_plane_idle,
    input logic [ NUM_PORTS-1:0] i_congested   [NUM_PLANES],

    // Plane control and status
    output logic         [NUM_PLANES-1:0] o_plane_enable,
    output plane_state_e                  o_plane_state          [NUM_PLANES],
    output logic         [NUM_PLANES-1:0] o_plane_disabled_event,
    output logic                          o_disable_refused_event
);

  localparam int FILL_W = $clog2(NUM_PLANES + 1);

  logic [NUM_PLANES-1:0] accept_nxt;
  logic [NUM_PLANES-1:0] accept_ahead;
  logic [NUM_PLANES-1:0] inflight;
  logic                  clear;
  logic                  wr_valid;
  logic [  BUCKET_W-1:0] wr_bucket;
  logic [   PLANE_W-1:0] wr_plane;
  logic [  BUCKET_W-1:0] rd_bucket;
  logic [    FILL_W-1:0] rd_fill;
  logic [   PLANE_W-1:0] rd_last;

  // Settings, registered on entry
  logic [NUM_PLANES-1:0] enable_r;
  logic [   NUM_VCS-1:0] adaptive_r;
  logic [          15:0] window_r;
  logic [           7:0] tolerance_r;
  logic [           7:0] pair_limit_r;

  // Take settings a cycle late, because the lookup and profiler paths behind them fill the cycle.
  // The registers load in reset too, so they hold the settings when reset ends.
  always_ff @(posedge i_clk) begin
    enable_r     <= i_cfg.plane_enable[NUM_PLANES-1:0];
    adaptive_r   <= i_cfg.vc_adaptive;
    window_r     <= i_cfg.prof_window;
    tolerance_r  <= i_cfg.tolerance;
    pair_limit_r <= i_cfg.pair_limit;
  end

  ins_bal_state #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_state (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_enable               (enable_r),
      .i_enable_ahead         (i_cfg.plane_enable[NUM_PLANES-1:0]),
      .i_inflight             (inflight),
      .i_bind_pending         (i_bind_pending),
      .i_ready_empty          (i_ready_empty),
      .i_plane_idle           (i_plane_idle),
      .o_accept_nxt           (accept_nxt),
      .o_accept_ahead         (accept_ahead),
      .o_plane_enable         (o_plane_enable),
      .o_plane_state          (o_plane_state),
      .o_plane_disabled_event (o_plane_disabled_event),
      .o_disable_refused_event(o_disable_refused_event)
  );

  ins_bal_table #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_table (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adaptive  (adaptive_r),
      .i_accept_nxt(accept_nxt),
      .i_accept_ahead(accept_ahead),
      .i_congested (i_congested),
      .i_req       (i_req),
      .o_rsp       (o_rsp),
      .o_inflight  (inflight),
      .i_clear     (clear),
      .i_wr_valid  (wr_valid),
      .i_wr_bucket (wr_bucket),
      .i_wr_plane  (wr_plane),
      .i_rd_bucket (rd_bucket),
      .o_rd_fill   (rd_fill),
      .o_rd_last   (rd_last)
  );

  ins_bal_plan #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_plan (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_window    (window_r),
      .i_window_ahead(i_cfg.prof_window),
      .i_tolerance (tolerance_r),
      .i_pair_limit(pair_limit_r),
      .i_accept_nxt(accept_nxt),
      .i_prof      (i_prof),
      .o_clear     (clear),
      .o_wr_valid  (wr_valid),
      .o_wr_bucket (wr_bucket),
      .o_wr_plane  (wr_plane),
      .o_rd_bucket (rd_bucket),
      .i_rd_fill   (rd_fill),
      .i_rd_last   (rd_last)
  );

endmodule
