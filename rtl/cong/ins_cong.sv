// Congestion detection and notices
module ins_cong
  import ins_pkg::*;
#(
  parameter int NUM_PORTS  = MAX_PORTS,
  parameter int NUM_PLANES = MAX_PLANES
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  mgmt_cfg_t             i_cfg,

  // Queue depths and samples per egress
  input  logic [DEPTH_W-1:0]    i_reseq_depth [NUM_PORTS][NUM_VCS],
  input  logic [DEPTH_W-1:0]    i_tx_depth    [NUM_PORTS][NUM_VCS],
  input  cong_sample_t          i_sample      [NUM_PORTS],

  // Plane backlog and flags
  input  logic [WAIT_W-1:0]     i_waiting     [NUM_PLANES][NUM_PORTS],
  output logic [NUM_PORTS-1:0]  o_congested   [NUM_PLANES],

  // Notices out and in
  output local_tlp_t            o_local_tlp   [NUM_PORTS],
  input  logic [NUM_PORTS-1:0]  i_local_tlp_ready,
  input  notice_t               i_notice,
  output logic [NUM_PORTS-1:0]  o_notice_event
);

endmodule
