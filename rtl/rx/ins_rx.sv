// Port receive
module ins_rx
  import ins_pkg::*;
#(
  parameter int NUM_PORTS = MAX_PORTS
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic [PORT_W-1:0]                  i_port_id,

  // Link receive beat
  input  logic                               i_rx_valid,
  input  logic [BEAT_W-1:0]                  i_rx_data,
  input  logic [NUM_SEGS-1:0]                i_rx_sop,
  input  logic [NUM_SEGS-1:0]                i_rx_eop,
  input  logic [NUM_SEGS-1:0][DW_IDX_W-1:0]  i_rx_eop_dw,
  input  logic                               i_link_up,

  // Credits advertised to the link partner
  output logic [HDR_CRED_W-1:0]              o_rx_fc_ph   [NUM_VCS],
  output logic [DATA_CRED_W-1:0]             o_rx_fc_pd   [NUM_VCS],
  output logic [HDR_CRED_W-1:0]              o_rx_fc_nph  [NUM_VCS],
  output logic [DATA_CRED_W-1:0]             o_rx_fc_npd  [NUM_VCS],
  output logic [HDR_CRED_W-1:0]              o_rx_fc_cplh [NUM_VCS],
  output logic [DATA_CRED_W-1:0]             o_rx_fc_cpld [NUM_VCS],
  output logic                               o_fc_hold,

  // Routing state from ins_cfg and ins_mgmt
  input  bridge_cfg_t                        i_bridge     [NUM_PORTS],
  input  mgmt_cfg_t                          i_cfg,
  input  logic [NUM_PORTS-1:0]               i_ports_up,

  // Cells and descriptors to ins_ibuf
  output rx_cell_t                           o_cell       [CELLS_PER_BEAT],
  output rx_desc_t                           o_desc       [NUM_SEGS],
  input  credit_ret_t                        i_credit_ret [NUM_VCS][NUM_CLASSES],

  // Profiler, errors and statistics
  output prof_t                              o_prof       [NUM_SEGS],
  output rx_err_t                            o_err        [NUM_SEGS],
  output stat_t                              o_stat
);

endmodule
