// Receive unit test harness
module tb_rx
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic      [                                 PORT_W-1:0] i_port_id,
    input  logic                                                    i_rx_valid,
    input  logic      [                                 BEAT_W-1:0] i_rx_data,
    input  logic      [                               NUM_SEGS-1:0] i_rx_sop,
    input  logic      [                               NUM_SEGS-1:0] i_rx_eop,
    input  logic      [                      NUM_SEGS*DW_IDX_W-1:0] i_rx_eop_dw,
    input  logic                                                    i_link_up,
    input  logic      [          NUM_PORTS*$bits(bridge_cfg_t)-1:0] i_bridge,
    input  mgmt_cfg_t                                               i_cfg,
    input  logic      [                              NUM_PORTS-1:0] i_ports_up,
    input  logic      [NUM_VCS*NUM_CLASSES*$bits(credit_ret_t)-1:0] i_credit_ret,
    output logic      [                  NUM_VCS*6*DATA_CRED_W-1:0] o_fc,
    output logic                                                    o_fc_hold,
    output logic      [        CELLS_PER_BEAT*$bits(rx_cell_t)-1:0] o_cell,
    output logic      [              NUM_SEGS*$bits(rx_desc_t)-1:0] o_desc,
    output logic      [                 NUM_SEGS*$bits(prof_t)-1:0] o_prof,
    output logic      [               NUM_SEGS*$bits(rx_err_t)-1:0] o_err,
    output stat_t                                                   o_stat,
    output logic                                                    o_pme_turn_off,
    output logic      [                              NUM_PORTS-1:0] o_pme_turn_off_mask
);

  bridge_cfg_t                                 bridge    [     NUM_PORTS];
  credit_ret_t                                 credit_ret[       NUM_VCS] [NUM_CLASSES];
  logic        [   NUM_SEGS-1:0][DW_IDX_W-1:0] eop_dw;
  logic        [ HDR_CRED_W-1:0]               fc_ph     [       NUM_VCS];
  logic        [DATA_CRED_W-1:0]               fc_pd     [       NUM_VCS];
  logic        [ HDR_CRED_W-1:0]               fc_nph    [       NUM_VCS];
  logic        [DATA_CRED_W-1:0]               fc_npd    [       NUM_VCS];
  logic        [ HDR_CRED_W-1:0]               fc_cplh   [       NUM_VCS];
  logic        [DATA_CRED_W-1:0]               fc_cpld   [       NUM_VCS];
  rx_cell_t                                    cells     [CELLS_PER_BEAT];
  rx_desc_t                                    desc      [      NUM_SEGS];
  prof_t                                       prof      [      NUM_SEGS];
  rx_err_t                                     err       [      NUM_SEGS];

  // Unpack inputs
  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_eop
    assign eop_dw[s] = i_rx_eop_dw[s*DW_IDX_W+:DW_IDX_W];
  end
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bridge
    assign bridge[p] = i_bridge[p*$bits(bridge_cfg_t)+:$bits(bridge_cfg_t)];
  end
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_ret_vc
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_ret_cls
      assign credit_ret[v][c] = i_credit_ret[(v*NUM_CLASSES+c)*$bits(
          credit_ret_t
      )+:$bits(
          credit_ret_t
      )];
    end
  end

  // Pack outputs, every credit in a 12-bit slot
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_fc
    assign o_fc[(v*6+0)*DATA_CRED_W+:DATA_CRED_W] = DATA_CRED_W'(fc_ph[v]);
    assign o_fc[(v*6+1)*DATA_CRED_W+:DATA_CRED_W] = fc_pd[v];
    assign o_fc[(v*6+2)*DATA_CRED_W+:DATA_CRED_W] = DATA_CRED_W'(fc_nph[v]);
    assign o_fc[(v*6+3)*DATA_CRED_W+:DATA_CRED_W] = fc_npd[v];
    assign o_fc[(v*6+4)*DATA_CRED_W+:DATA_CRED_W] = DATA_CRED_W'(fc_cplh[v]);
    assign o_fc[(v*6+5)*DATA_CRED_W+:DATA_CRED_W] = fc_cpld[v];
  end
  for (genvar l = 0; l < CELLS_PER_BEAT; l++) begin : g_cell
    assign o_cell[l*$bits(rx_cell_t)+:$bits(rx_cell_t)] = cells[l];
  end
  for (genvar l = 0; l < NUM_SEGS; l++) begin : g_desc
    assign o_desc[l*$bits(rx_desc_t)+:$bits(rx_desc_t)] = desc[l];
    assign o_prof[l*$bits(prof_t)+:$bits(prof_t)]       = prof[l];
    assign o_err[l*$bits(rx_err_t)+:$bits(rx_err_t)]    = err[l];
  end

  ins_rx #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_port_id          (i_port_id),
      .i_rx_valid         (i_rx_valid),
      .i_rx_data          (i_rx_data),
      .i_rx_sop           (i_rx_sop),
      .i_rx_eop           (i_rx_eop),
      .i_rx_eop_dw        (eop_dw),
      .i_link_up          (i_link_up),
      .o_rx_fc_ph         (fc_ph),
      .o_rx_fc_pd         (fc_pd),
      .o_rx_fc_nph        (fc_nph),
      .o_rx_fc_npd        (fc_npd),
      .o_rx_fc_cplh       (fc_cplh),
      .o_rx_fc_cpld       (fc_cpld),
      .o_fc_hold          (o_fc_hold),
      .i_bridge           (bridge),
      .i_cfg              (i_cfg),
      .i_ports_up         (i_ports_up),
      .o_cell             (cells),
      .o_desc             (desc),
      .i_credit_ret       (credit_ret),
      .o_prof             (prof),
      .o_err              (err),
      .o_stat             (o_stat),
      .o_pme_turn_off     (o_pme_turn_off),
      .o_pme_turn_off_mask(o_pme_turn_off_mask)
  );

endmodule
