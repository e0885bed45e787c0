// Transmit unit harness
module tb_tx
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [   PORT_W-1:0] i_port_id,
    input logic [   PORT_W-1:0] i_upstream_port,
    input logic [NUM_VCS*4-1:0] i_vc_weight,
    input logic [  NUM_TCS-1:0] i_tc_vc,

    // Cells, one field vector per lane
    input  logic [             CELLS_PER_BEAT-1:0] i_cell_valid,
    input  logic [             CELLS_PER_BEAT-1:0] i_cell_first,
    input  logic [             CELLS_PER_BEAT-1:0] i_cell_last,
    input  logic [      CELLS_PER_BEAT*PORT_W-1:0] i_cell_src,
    input  logic [             CELLS_PER_BEAT-1:0] i_cell_vc,
    input  logic [           CELLS_PER_BEAT*2-1:0] i_cell_cls,
    input  logic [             CELLS_PER_BEAT-1:0] i_cell_ro,
    input  logic [    CELLS_PER_BEAT*NCELLS_W-1:0] i_cell_ncells,
    input  logic [    CELLS_PER_BEAT*TLP_DW_W-1:0] i_cell_dwords,
    input  logic [      CELLS_PER_BEAT*CELL_W-1:0] i_cell_data,
    output logic                                   o_cell_ready,
    output logic [NUM_VCS*NUM_CLASSES*DEPTH_W-1:0] o_room,

    // Cell-store writes held back this cycle, as a lost bank would hold them
    input logic [CELLS_PER_BEAT-1:0] i_write_stall,

    // Local TLPs
    input  logic              i_cfg_valid,
    input  logic [       1:0] i_cfg_cls,
    input  logic [       3:0] i_cfg_dwords,
    input  logic [CELL_W-1:0] i_cfg_data,
    output logic              o_cfg_ready,
    input  logic              i_cong_valid,
    input  logic [       1:0] i_cong_cls,
    input  logic [       3:0] i_cong_dwords,
    input  logic [CELL_W-1:0] i_cong_data,
    output logic              o_cong_ready,

    // Link
    output logic                         o_tx_valid,
    output logic [           BEAT_W-1:0] o_tx_data,
    output logic [         NUM_SEGS-1:0] o_tx_sop,
    output logic [         NUM_SEGS-1:0] o_tx_eop,
    output logic [NUM_SEGS*DW_IDX_W-1:0] o_tx_eop_dw,
    input  logic                         i_tx_ready,
    input  logic                         i_link_up,
    input  logic [        NUM_PORTS-1:0] i_ports_up,
    input  logic [                 15:0] i_bridge_id,
    input  logic                         i_pme_turn_off,
    input  logic [        NUM_PORTS-1:0] i_pme_turn_off_mask,

    // Credit limits, VC0 in the low bits
    input logic [ NUM_VCS*HDR_CRED_W-1:0] i_ph_limit,
    input logic [NUM_VCS*DATA_CRED_W-1:0] i_pd_limit,
    input logic [ NUM_VCS*HDR_CRED_W-1:0] i_nph_limit,
    input logic [NUM_VCS*DATA_CRED_W-1:0] i_npd_limit,
    input logic [ NUM_VCS*HDR_CRED_W-1:0] i_cplh_limit,
    input logic [NUM_VCS*DATA_CRED_W-1:0] i_cpld_limit,
    input logic [          NUM_VCS*6-1:0] i_inf,

    // UR entries, depth and counts
    output logic                       o_ur_valid,
    output logic [         PORT_W-1:0] o_ur_src,
    output logic [         CELL_W-1:0] o_ur_data,
    input  logic                       i_ur_ready,
    output logic [NUM_VCS*DEPTH_W-1:0] o_depth,
    output logic [                1:0] o_stat_tlps,
    output logic [                7:0] o_stat_dwords,
    output logic [                1:0] o_stat_drops
);

  mgmt_cfg_t                                  cfg;
  cell_t                                      lane_cell  [CELLS_PER_BEAT];
  logic       [    DEPTH_W-1:0]               room       [       NUM_VCS] [NUM_CLASSES];
  local_tlp_t                                 local_cfg;
  local_tlp_t                                 local_cong;
  logic       [ HDR_CRED_W-1:0]               ph_limit   [       NUM_VCS];
  logic       [DATA_CRED_W-1:0]               pd_limit   [       NUM_VCS];
  logic       [ HDR_CRED_W-1:0]               nph_limit  [       NUM_VCS];
  logic       [DATA_CRED_W-1:0]               npd_limit  [       NUM_VCS];
  logic       [ HDR_CRED_W-1:0]               cplh_limit [       NUM_VCS];
  logic       [DATA_CRED_W-1:0]               cpld_limit [       NUM_VCS];
  tx_ur_t                                     ur;
  logic       [    DEPTH_W-1:0]               depth      [       NUM_VCS];
  stat_t                                      stat;
  logic       [   NUM_SEGS-1:0][DW_IDX_W-1:0] eop_dw;

  // Settings
  always_comb begin
    cfg               = '0;
    cfg.upstream_port = i_upstream_port;
    cfg.tc_vc         = i_tc_vc;
    for (int v = 0; v < NUM_VCS; v++) begin
      cfg.vc_weight[v] = i_vc_weight[v*4+:4];
    end
  end

  // Unpack cells
  for (genvar l = 0; l < CELLS_PER_BEAT; l++) begin : g_cell
    always_comb begin
      lane_cell[l]             = '0;
      lane_cell[l].valid       = i_cell_valid[l];
      lane_cell[l].first       = i_cell_first[l];
      lane_cell[l].last        = i_cell_last[l];
      lane_cell[l].meta.src    = i_cell_src[l*PORT_W+:PORT_W];
      lane_cell[l].meta.dst    = i_port_id;
      lane_cell[l].meta.vc     = i_cell_vc[l];
      lane_cell[l].meta.cls    = tlp_class_e'(i_cell_cls[l*2+:2]);
      lane_cell[l].meta.ro     = i_cell_ro[l];
      lane_cell[l].meta.ncells = i_cell_ncells[l*NCELLS_W+:NCELLS_W];
      lane_cell[l].meta.dwords = i_cell_dwords[l*TLP_DW_W+:TLP_DW_W];
      lane_cell[l].data        = i_cell_data[l*CELL_W+:CELL_W];
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    assign ph_limit[v] = i_ph_limit[v*HDR_CRED_W+:HDR_CRED_W];
    assign pd_limit[v] = i_pd_limit[v*DATA_CRED_W+:DATA_CRED_W];
    assign nph_limit[v] = i_nph_limit[v*HDR_CRED_W+:HDR_CRED_W];
    assign npd_limit[v] = i_npd_limit[v*DATA_CRED_W+:DATA_CRED_W];
    assign cplh_limit[v] = i_cplh_limit[v*HDR_CRED_W+:HDR_CRED_W];
    assign cpld_limit[v] = i_cpld_limit[v*DATA_CRED_W+:DATA_CRED_W];
    assign o_depth[v*DEPTH_W+:DEPTH_W] = depth[v];
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
      assign o_room[(v*NUM_CLASSES+c)*DEPTH_W+:DEPTH_W] = room[v][c];
    end
  end

  assign local_cfg = '{
          valid: i_cfg_valid,
          cls: tlp_class_e'(i_cfg_cls),
          dwords: i_cfg_dwords,
          data: i_cfg_data
      };
  assign local_cong = '{
          valid: i_cong_valid,
          cls: tlp_class_e'(i_cong_cls),
          dwords: i_cong_dwords,
          data: i_cong_data
      };

  ins_tx #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_port_id          (i_port_id),
      .i_cfg              (cfg),
      .i_cell             (lane_cell),
      .o_cell_ready       (o_cell_ready),
      .o_room             (room),
      .i_local_cfg        (local_cfg),
      .o_local_cfg_ready  (o_cfg_ready),
      .i_local_cong       (local_cong),
      .o_local_cong_ready (o_cong_ready),
      .o_tx_valid         (o_tx_valid),
      .o_tx_data          (o_tx_data),
      .o_tx_sop           (o_tx_sop),
      .o_tx_eop           (o_tx_eop),
      .o_tx_eop_dw        (eop_dw),
      .i_tx_ready         (i_tx_ready),
      .i_link_up          (i_link_up),
      .i_ports_up         (i_ports_up),
      .i_bridge_id        (i_bridge_id),
      .i_pme_turn_off     (i_pme_turn_off),
      .i_pme_turn_off_mask(i_pme_turn_off_mask),
      .i_fc_ph_limit      (ph_limit),
      .i_fc_pd_limit      (pd_limit),
      .i_fc_nph_limit     (nph_limit),
      .i_fc_npd_limit     (npd_limit),
      .i_fc_cplh_limit    (cplh_limit),
      .i_fc_cpld_limit    (cpld_limit),
      .i_fc_ph_inf        (i_inf[0*NUM_VCS+:NUM_VCS]),
      .i_fc_pd_inf        (i_inf[1*NUM_VCS+:NUM_VCS]),
      .i_fc_nph_inf       (i_inf[2*NUM_VCS+:NUM_VCS]),
      .i_fc_npd_inf       (i_inf[3*NUM_VCS+:NUM_VCS]),
      .i_fc_cplh_inf      (i_inf[4*NUM_VCS+:NUM_VCS]),
      .i_fc_cpld_inf      (i_inf[5*NUM_VCS+:NUM_VCS]),
      .o_ur               (ur),
      .i_ur_ready         (i_ur_ready),
      .o_depth            (depth),
      .o_stat             (stat)
  );

  // Hold the chosen writes away from the cell store, so that they wait as for a busy bank.
  // The offered lanes are rebuilt here from the skid registers, because the write module's
  // own offer net is the forced net after port collapsing. The force is renewed at every
  // falling edge, because Verilator evaluates its right-hand side once.
  logic [CELLS_PER_BEAT-1:0] skid_offer;

  always_comb begin
    for (int p = 0; p < CELLS_PER_BEAT; p++) begin
      logic [1:0] offset;
      logic [2:0] entry;
      offset        = 2'(p) - u_dut.u_write.head_r[1:0];
      entry         = u_dut.u_write.head_r + 3'(offset);
      skid_offer[p] = (4'(offset) < u_dut.u_write.count_r) && !u_dut.u_write.skid_written_r[entry];
    end
  end

  // A write the store has seen and not taken must stay offered, so only new offers are held
  logic [CELLS_PER_BEAT-1:0] store_waiting_r;

  always_ff @(posedge i_clk) begin
    store_waiting_r <= i_rst_n ? (u_dut.u_store.i_wr_valid & ~u_dut.u_store.o_wr_taken) : '0;
  end

  always @(negedge i_clk) begin
    force u_dut.u_store.i_wr_valid = skid_offer & ~(i_write_stall & ~store_waiting_r);
  end

  assign o_tx_eop_dw   = eop_dw;
  assign o_ur_valid    = ur.valid;
  assign o_ur_src      = ur.src;
  assign o_ur_data     = ur.data;
  assign o_stat_tlps   = stat.tlps;
  assign o_stat_dwords = stat.dwords;
  assign o_stat_drops  = stat.drops;

endmodule
