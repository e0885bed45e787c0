// Virtual bridges and switch messages
module ins_cfg
  import ins_pkg::*;
#(
  parameter int NUM_PORTS = MAX_PORTS
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  mgmt_cfg_t              i_cfg,

  // Link state
  input  logic [NUM_PORTS-1:0]   i_link_up,
  input  logic [3:0]             i_link_speed [NUM_PORTS],
  input  logic [5:0]             i_link_width [NUM_PORTS],
  output logic [NUM_PORTS-1:0]   o_link_disable,
  output logic [NUM_PORTS-1:0]   o_hot_reset,

  // Routing state to every ins_rx
  output bridge_cfg_t            o_bridge     [NUM_PORTS],

  // Local queues of every port
  input  local_head_t            i_local_p    [NUM_PORTS],
  input  local_head_t            i_local_np   [NUM_PORTS],
  output logic [NUM_PORTS-1:0]   o_local_p_pop,
  output logic [NUM_PORTS-1:0]   o_local_np_pop,

  // Generated TLPs to every ins_tx
  output local_tlp_t             o_local_tlp  [NUM_PORTS],
  input  logic [NUM_PORTS-1:0]   i_local_tlp_ready,

  // Errors and link-down discards
  input  rx_err_t                i_err        [NUM_PORTS][NUM_SEGS],
  input  tx_ur_t                 i_ur         [NUM_PORTS],
  output logic [NUM_PORTS-1:0]   o_ur_ready,

  // Peer notices to ins_cong, log entries to ins_mgmt
  output notice_t                o_notice,
  output err_log_t               o_err_log
);

endmodule
