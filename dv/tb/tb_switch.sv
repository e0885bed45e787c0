// Top-level testbench harness
module tb_switch
  import ins_pkg::*;
#(
  parameter int NUM_PORTS  = 16,
  parameter int NUM_PLANES = 4
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic                               i_mgmt_rst_n,

  // Receive beats
  input  logic                               i_rx_valid          [NUM_PORTS],
  input  logic [BEAT_W-1:0]                  i_rx_data           [NUM_PORTS],
  input  logic [NUM_SEGS-1:0]                i_rx_sop            [NUM_PORTS],
  input  logic [NUM_SEGS-1:0]                i_rx_eop            [NUM_PORTS],
  input  logic [NUM_SEGS-1:0][DW_IDX_W-1:0]  i_rx_eop_dw         [NUM_PORTS],

  // Receive credits
  output logic [HDR_CRED_W-1:0]              o_rx_fc_ph          [NUM_PORTS][NUM_VCS],
  output logic [DATA_CRED_W-1:0]             o_rx_fc_pd          [NUM_PORTS][NUM_VCS],
  output logic [HDR_CRED_W-1:0]              o_rx_fc_nph         [NUM_PORTS][NUM_VCS],
  output logic [DATA_CRED_W-1:0]             o_rx_fc_npd         [NUM_PORTS][NUM_VCS],
  output logic [HDR_CRED_W-1:0]              o_rx_fc_cplh        [NUM_PORTS][NUM_VCS],
  output logic [DATA_CRED_W-1:0]             o_rx_fc_cpld        [NUM_PORTS][NUM_VCS],
  output logic                               o_fc_hold           [NUM_PORTS],

  // Transmit beats
  output logic                               o_tx_valid          [NUM_PORTS],
  output logic [BEAT_W-1:0]                  o_tx_data           [NUM_PORTS],
  output logic [NUM_SEGS-1:0]                o_tx_sop            [NUM_PORTS],
  output logic [NUM_SEGS-1:0]                o_tx_eop            [NUM_PORTS],
  output logic [NUM_SEGS-1:0][DW_IDX_W-1:0]  o_tx_eop_dw         [NUM_PORTS],
  input  logic                               i_tx_ready          [NUM_PORTS],

  // Transmit credit limits
  input  logic [HDR_CRED_W-1:0]              i_tx_fc_ph_limit    [NUM_PORTS][NUM_VCS],
  input  logic [DATA_CRED_W-1:0]             i_tx_fc_pd_limit    [NUM_PORTS][NUM_VCS],
  input  logic [HDR_CRED_W-1:0]              i_tx_fc_nph_limit   [NUM_PORTS][NUM_VCS],
  input  logic [DATA_CRED_W-1:0]             i_tx_fc_npd_limit   [NUM_PORTS][NUM_VCS],
  input  logic [HDR_CRED_W-1:0]              i_tx_fc_cplh_limit  [NUM_PORTS][NUM_VCS],
  input  logic [DATA_CRED_W-1:0]             i_tx_fc_cpld_limit  [NUM_PORTS][NUM_VCS],
  input  logic [NUM_VCS-1:0]                 i_tx_fc_ph_infinite [NUM_PORTS],
  input  logic [NUM_VCS-1:0]                 i_tx_fc_pd_infinite [NUM_PORTS],
  input  logic [NUM_VCS-1:0]                 i_tx_fc_nph_infinite[NUM_PORTS],
  input  logic [NUM_VCS-1:0]                 i_tx_fc_npd_infinite[NUM_PORTS],
  input  logic [NUM_VCS-1:0]                 i_tx_fc_cplh_infinite[NUM_PORTS],
  input  logic [NUM_VCS-1:0]                 i_tx_fc_cpld_infinite[NUM_PORTS],

  // Link state
  input  logic                               i_link_up           [NUM_PORTS],
  input  logic [3:0]                         i_link_speed        [NUM_PORTS],
  input  logic [5:0]                         i_link_width        [NUM_PORTS],
  output logic                               o_link_disable      [NUM_PORTS],
  output logic                               o_hot_reset         [NUM_PORTS],

  // Management
  input  logic                               i_psel,
  input  logic                               i_penable,
  input  logic                               i_pwrite,
  input  logic [APB_ADDR_W-1:0]              i_paddr,
  input  logic [APB_DATA_W-1:0]              i_pwdata,
  input  logic [3:0]                         i_pstrb,
  output logic [APB_DATA_W-1:0]              o_prdata,
  output logic                               o_pready,
  output logic                               o_pslverr,
  output logic                               o_irq
);

  ins_switch #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_PLANES(NUM_PLANES)
  ) u_switch (.*);

  // Hold the checks off until the first edges that sample i_rst_n low have cleared the reset
  // tree, whose registers start from any value
  logic [1:0] start_edges = '0;

  initial $assertoff;

  always @(posedge i_clk) begin
    if (start_edges != 2'd3) begin
      start_edges <= start_edges + 2'd1;
    end
    if (start_edges == 2'd2) begin
      $asserton;
    end
  end

endmodule
