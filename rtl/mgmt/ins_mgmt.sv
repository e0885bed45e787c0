// Management registers
module ins_mgmt
  import ins_pkg::*;
#(
  parameter int NUM_PORTS  = MAX_PORTS,
  parameter int NUM_PLANES = MAX_PLANES
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_mgmt_rst_n,

  // APB4 slave
  input  logic                    i_psel,
  input  logic                    i_penable,
  input  logic                    i_pwrite,
  input  logic [APB_ADDR_W-1:0]   i_paddr,
  input  logic [APB_DATA_W-1:0]   i_pwdata,
  input  logic [3:0]              i_pstrb,
  output logic [APB_DATA_W-1:0]   o_prdata,
  output logic                    o_pready,
  output logic                    o_pslverr,
  output logic                    o_irq,

  // Settings to the core
  output mgmt_cfg_t               o_cfg,

  // Status and events from the core
  input  plane_state_e            i_plane_state [NUM_PLANES],
  input  logic [NUM_PLANES-1:0]   i_plane_disabled_event,
  input  logic                    i_disable_refused_event,
  input  logic [NUM_PORTS-1:0]    i_notice_event,
  input  err_log_t                i_err_log,
  input  stat_t                   i_rx_stat     [NUM_PORTS],
  input  stat_t                   i_tx_stat     [NUM_PORTS]
);

endmodule
