// Port transmit
module ins_tx
  import ins_pkg::*;
#(
  parameter int NUM_PORTS = MAX_PORTS
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic [PORT_W-1:0]                  i_port_id,
  input  mgmt_cfg_t                          i_cfg,

  // Cells from ins_reseq
  input  cell_t                              i_cell       [CELLS_PER_BEAT],
  output logic [DEPTH_W-1:0]                 o_room       [NUM_VCS][NUM_CLASSES],

  // Switch-generated TLPs
  input  local_tlp_t                         i_local_cfg,
  output logic                               o_local_cfg_ready,
  input  local_tlp_t                         i_local_cong,
  output logic                               o_local_cong_ready,

  // Link transmit beat
  output logic                               o_tx_valid,
  output logic [BEAT_W-1:0]                  o_tx_data,
  output logic [NUM_SEGS-1:0]                o_tx_sop,
  output logic [NUM_SEGS-1:0]                o_tx_eop,
  output logic [NUM_SEGS-1:0][DW_IDX_W-1:0]  o_tx_eop_dw,
  input  logic                               i_tx_ready,
  input  logic                               i_link_up,

  // Link partner credit limits
  input  logic [HDR_CRED_W-1:0]              i_fc_ph_limit   [NUM_VCS],
  input  logic [DATA_CRED_W-1:0]             i_fc_pd_limit   [NUM_VCS],
  input  logic [HDR_CRED_W-1:0]              i_fc_nph_limit  [NUM_VCS],
  input  logic [DATA_CRED_W-1:0]             i_fc_npd_limit  [NUM_VCS],
  input  logic [HDR_CRED_W-1:0]              i_fc_cplh_limit [NUM_VCS],
  input  logic [DATA_CRED_W-1:0]             i_fc_cpld_limit [NUM_VCS],
  input  logic [NUM_VCS-1:0]                 i_fc_ph_inf,
  input  logic [NUM_VCS-1:0]                 i_fc_pd_inf,
  input  logic [NUM_VCS-1:0]                 i_fc_nph_inf,
  input  logic [NUM_VCS-1:0]                 i_fc_npd_inf,
  input  logic [NUM_VCS-1:0]                 i_fc_cplh_inf,
  input  logic [NUM_VCS-1:0]                 i_fc_cpld_inf,

  // Discarded requests for UR completion
  output tx_ur_t                             o_ur,
  input  logic                               i_ur_ready,

  // Congestion and statistics
  output logic [DEPTH_W-1:0]                 o_depth      [NUM_VCS],
  output stat_t                              o_stat
);

endmodule
