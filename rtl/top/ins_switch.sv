// Insular-PCIeSW top level
module ins_switch
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = 16,
    parameter int NUM_PLANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mgmt_rst_n,

    // Receive beats
    input logic                              i_rx_valid [NUM_PORTS],
    input logic [  BEAT_W-1:0]               i_rx_data  [NUM_PORTS],
    input logic [NUM_SEGS-1:0]               i_rx_sop   [NUM_PORTS],
    input logic [NUM_SEGS-1:0]               i_rx_eop   [NUM_PORTS],
    input logic [NUM_SEGS-1:0][DW_IDX_W-1:0] i_rx_eop_dw[NUM_PORTS],

    // Receive credits
    output logic [ HDR_CRED_W-1:0] o_rx_fc_ph  [NUM_PORTS][NUM_VCS],
    output logic [DATA_CRED_W-1:0] o_rx_fc_pd  [NUM_PORTS][NUM_VCS],
    output logic [ HDR_CRED_W-1:0] o_rx_fc_nph [NUM_PORTS][NUM_VCS],
    output logic [DATA_CRED_W-1:0] o_rx_fc_npd [NUM_PORTS][NUM_VCS],
    output logic [ HDR_CRED_W-1:0] o_rx_fc_cplh[NUM_PORTS][NUM_VCS],
    output logic [DATA_CRED_W-1:0] o_rx_fc_cpld[NUM_PORTS][NUM_VCS],
    output logic                   o_fc_hold   [NUM_PORTS],

    // Transmit beats
    output logic                              o_tx_valid [NUM_PORTS],
    output logic [  BEAT_W-1:0]               o_tx_data  [NUM_PORTS],
    output logic [NUM_SEGS-1:0]               o_tx_sop   [NUM_PORTS],
    output logic [NUM_SEGS-1:0]               o_tx_eop   [NUM_PORTS],
    output logic [NUM_SEGS-1:0][DW_IDX_W-1:0] o_tx_eop_dw[NUM_PORTS],
    input  logic                              i_tx_ready [NUM_PORTS],

    // Transmit credit limits
    input logic [ HDR_CRED_W-1:0] i_tx_fc_ph_limit     [NUM_PORTS][NUM_VCS],
    input logic [DATA_CRED_W-1:0] i_tx_fc_pd_limit     [NUM_PORTS][NUM_VCS],
    input logic [ HDR_CRED_W-1:0] i_tx_fc_nph_limit    [NUM_PORTS][NUM_VCS],
    input logic [DATA_CRED_W-1:0] i_tx_fc_npd_limit    [NUM_PORTS][NUM_VCS],
    input logic [ HDR_CRED_W-1:0] i_tx_fc_cplh_limit   [NUM_PORTS][NUM_VCS],
    input logic [DATA_CRED_W-1:0] i_tx_fc_cpld_limit   [NUM_PORTS][NUM_VCS],
    input logic [    NUM_VCS-1:0] i_tx_fc_ph_infinite  [NUM_PORTS],
    input logic [    NUM_VCS-1:0] i_tx_fc_pd_infinite  [NUM_PORTS],
    input logic [    NUM_VCS-1:0] i_tx_fc_nph_infinite [NUM_PORTS],
    input logic [    NUM_VCS-1:0] i_tx_fc_npd_infinite [NUM_PORTS],
    input logic [    NUM_VCS-1:0] i_tx_fc_cplh_infinite[NUM_PORTS],
    input logic [    NUM_VCS-1:0] i_tx_fc_cpld_infinite[NUM_PORTS],

    // Link state
    input  logic       i_link_up     [NUM_PORTS],
    input  logic [3:0] i_link_speed  [NUM_PORTS],
    input  logic [5:0] i_link_width  [NUM_PORTS],
    output logic       o_link_disable[NUM_PORTS],
    output logic       o_hot_reset   [NUM_PORTS],

    // Management
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq
);

  // Settings and routing state
  mgmt_cfg_t                     mgmt_cfg;
  bridge_cfg_t                   bridge                [ NUM_PORTS];
  logic         [ NUM_PORTS-1:0] ports_up;
  logic         [ NUM_PORTS-1:0] link_disable;
  logic         [ NUM_PORTS-1:0] hot_reset;

  // PME_Turn_Off broadcasts, per port and from the upstream port
  logic         [ NUM_PORTS-1:0] rx_pme_turn_off;
  logic         [ NUM_PORTS-1:0] rx_pme_turn_off_mask  [ NUM_PORTS];
  logic                          pme_turn_off;
  logic         [ NUM_PORTS-1:0] pme_turn_off_mask;

  // Ingress side
  rx_cell_t                      rx_cell               [ NUM_PORTS] [CELLS_PER_BEAT];
  rx_desc_t                      rx_desc               [ NUM_PORTS] [      NUM_SEGS];
  credit_ret_t                   credit_ret            [ NUM_PORTS] [       NUM_VCS] [NUM_CLASSES];
  prof_t                         prof                  [ NUM_PORTS] [      NUM_SEGS];
  rx_err_t                       rx_err                [ NUM_PORTS] [      NUM_SEGS];
  stat_t                         rx_stat               [ NUM_PORTS];
  voq_desc_t                     enq                   [ NUM_PORTS] [      NUM_SEGS];
  ready_push_t                   ready_push            [ NUM_PORTS] [      NUM_SEGS];
  local_head_t                   local_p               [ NUM_PORTS];
  local_head_t                   local_np              [ NUM_PORTS];
  logic         [ NUM_PORTS-1:0] local_p_pop;
  logic         [ NUM_PORTS-1:0] local_np_pop;

  // Reservations, indexed [ingress][egress]
  resv_req_t                     resv_req              [ NUM_PORTS] [     NUM_PORTS];
  resv_rsp_t                     resv_rsp              [ NUM_PORTS] [     NUM_PORTS];
  resv_req_t                     resv_req_eg           [ NUM_PORTS] [     NUM_PORTS];
  resv_rsp_t                     resv_rsp_eg           [ NUM_PORTS] [     NUM_PORTS];

  // Balancer
  bal_req_t                      bal_req               [ NUM_PORTS] [      NUM_SEGS];
  bal_rsp_t                      bal_rsp               [ NUM_PORTS] [      NUM_SEGS];
  logic         [NUM_PLANES-1:0] bind_pending          [ NUM_PORTS];
  logic         [NUM_PLANES-1:0] ready_empty           [ NUM_PORTS];
  logic         [NUM_PLANES-1:0] plane_enable;
  logic         [NUM_PLANES-1:0] plane_idle;
  plane_state_e                  plane_state           [NUM_PLANES];
  logic         [NUM_PLANES-1:0] plane_disabled_event;
  logic                          disable_refused_event;
  logic         [ NUM_PORTS-1:0] congested             [NUM_PLANES];

  // Plane connections, ingress view [ingress][plane]
  logic         [ NUM_PORTS-1:0] ib_req                [ NUM_PORTS] [    NUM_PLANES];
  logic         [  NCELLS_W-1:0] ib_req_cells          [ NUM_PORTS] [    NUM_PLANES] [  NUM_PORTS];
  logic         [NUM_PLANES-1:0] ib_grant              [ NUM_PORTS];
  logic         [    PORT_W-1:0] ib_grant_dst          [ NUM_PORTS] [    NUM_PLANES];
  cell_t                         ib_cell               [ NUM_PORTS] [    NUM_PLANES];
  logic         [NUM_PLANES-1:0] ib_cell_ready         [ NUM_PORTS];

  // Plane connections, plane view [plane][port]
  logic         [ NUM_PORTS-1:0] pl_req                [NUM_PLANES] [     NUM_PORTS];
  logic         [  NCELLS_W-1:0] pl_req_cells          [NUM_PLANES] [     NUM_PORTS] [  NUM_PORTS];
  logic         [ NUM_PORTS-1:0] pl_grant              [NUM_PLANES];
  logic         [    PORT_W-1:0] pl_grant_dst          [NUM_PLANES] [     NUM_PORTS];
  cell_t                         pl_cell_in            [NUM_PLANES] [     NUM_PORTS];
  logic         [ NUM_PORTS-1:0] pl_cell_ready         [NUM_PLANES];
  cell_t                         pl_cell_out           [NUM_PLANES] [     NUM_PORTS];
  logic         [ NUM_PORTS-1:0] pl_out_credit         [NUM_PLANES];
  logic         [    WAIT_W-1:0] pl_waiting            [NUM_PLANES] [     NUM_PORTS];

  // Egress side
  cell_t                         eg_cell               [ NUM_PORTS] [    NUM_PLANES];
  logic         [NUM_PLANES-1:0] eg_credit             [ NUM_PORTS];
  logic         [ NUM_PORTS-1:0] tx_cell_ready;
  cell_t                         tx_cell               [ NUM_PORTS] [CELLS_PER_BEAT];
  logic         [   DEPTH_W-1:0] tx_room               [ NUM_PORTS] [       NUM_VCS] [NUM_CLASSES];
  logic         [   DEPTH_W-1:0] reseq_depth           [ NUM_PORTS] [       NUM_VCS];
  logic         [   DEPTH_W-1:0] tx_depth              [ NUM_PORTS] [       NUM_VCS];
  cong_sample_t                  sample                [ NUM_PORTS];
  stat_t                         tx_stat               [ NUM_PORTS];
  tx_ur_t                        tx_ur                 [ NUM_PORTS];
  logic         [ NUM_PORTS-1:0] tx_ur_ready;

  // Local TLPs and notices
  local_tlp_t                    cfg_tlp               [ NUM_PORTS];
  logic         [ NUM_PORTS-1:0] cfg_tlp_ready;
  local_tlp_t                    cong_tlp              [ NUM_PORTS];
  logic         [ NUM_PORTS-1:0] cong_tlp_ready;
  notice_t                       notice;
  logic         [ NUM_PORTS-1:0] notice_event;
  err_log_t                      err_log;
  logic                          event_msi;

  // Core reset tree, indexed by unit
  localparam int RST_MID_STAGES = RST_TREE_CYCLES - 2;
  localparam int RST_RX = 0;
  localparam int RST_IBUF = 1;
  localparam int RST_SEQ = 2;
  localparam int RST_RESEQ = 3;
  localparam int RST_TX = 4;
  localparam int PORT_UNITS = 5;
  localparam int RST_BAL = 0;
  localparam int RST_CFG = 1;
  localparam int RST_CONG = 2;
  localparam int RST_MGMT = 3;
  localparam int SHARED_UNITS = 4;

  logic core_held;

  // Reset tree stages
  logic [ RST_TREE_CYCLES:0] rst_spine_r;
  logic [     NUM_PORTS-1:0] rst_port_r;
  logic [    NUM_PLANES-1:0] rst_plane_r;
  logic                      rst_shared_r;
  logic [RST_MID_STAGES-1:0] rst_port_mid_r  [   NUM_PORTS] [PORT_UNITS];
  logic [RST_MID_STAGES-1:0] rst_plane_mid_r [  NUM_PLANES];
  logic [RST_MID_STAGES-1:0] rst_shared_mid_r[SHARED_UNITS];
  logic                      port_rst_n_r    [   NUM_PORTS] [PORT_UNITS];
  logic [    NUM_PLANES-1:0] plane_rst_n_r;
  logic [  SHARED_UNITS-1:0] shared_rst_n_r;

  // Port signals gated while the core is held
  logic                  rx_valid       [NUM_PORTS];
  logic                  tx_valid       [NUM_PORTS];
  logic                  tx_ready       [NUM_PORTS];
  stat_t                 rx_stat_counted[NUM_PORTS];
  stat_t                 tx_stat_counted[NUM_PORTS];
  logic  [NUM_PORTS-1:0] notice_counted;

  if (RST_TREE_CYCLES < 3) begin : g_tree_too_short
    $error("the reset tree needs at least three stages below its first register");
  end

  // Register the reset pin, fan it out to a region, then through a chain to each unit. Every
  // path has the same depth, so all units leave reset at the same edge. Every stage also
  // takes the pin, so the whole tree clears at the first edge that samples it low.
  always_ff @(posedge i_clk) begin
    rst_spine_r <= {rst_spine_r[RST_TREE_CYCLES-1:0], 1'b1} & {(RST_TREE_CYCLES + 1) {i_rst_n}};
  end

  // Keep each copy apart from its equals, so that one can be placed beside every unit
  (* keep *)
  always_ff @(posedge i_clk) begin
    rst_port_r   <= {NUM_PORTS{rst_spine_r[0] && i_rst_n}};
    rst_plane_r  <= {NUM_PLANES{rst_spine_r[0] && i_rst_n}};
    rst_shared_r <= rst_spine_r[0] && i_rst_n;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int u = 0; u < PORT_UNITS; u++) begin
        rst_port_mid_r[p][u] <= RST_MID_STAGES'({rst_port_mid_r[p][u], rst_port_r[p]}) &
            {RST_MID_STAGES{i_rst_n}};
        port_rst_n_r[p][u] <= rst_port_mid_r[p][u][RST_MID_STAGES-1] && i_rst_n;
      end
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      rst_plane_mid_r[k] <= RST_MID_STAGES'({rst_plane_mid_r[k], rst_plane_r[k]}) &
          {RST_MID_STAGES{i_rst_n}};
      plane_rst_n_r[k] <= rst_plane_mid_r[k][RST_MID_STAGES-1] && i_rst_n;
    end
    for (int u = 0; u < SHARED_UNITS; u++) begin
      rst_shared_mid_r[u] <= RST_MID_STAGES'({rst_shared_mid_r[u], rst_shared_r}) &
          {RST_MID_STAGES{i_rst_n}};
      shared_rst_n_r[u] <= rst_shared_mid_r[u][RST_MID_STAGES-1] && i_rst_n;
    end
  end

  // Hold the core at its ports from the first edge that samples the pin low until the last
  // stage releases. The pin takes part directly, so outputs and beats are cut in that cycle.
  assign core_held = !i_rst_n || !(&rst_spine_r);

  // Gather per-port link signals, and cut the ports while the core is held
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_link
    assign ports_up[p]        = i_link_up[p];
    assign o_link_disable[p]  = link_disable[p];
    assign o_hot_reset[p]     = hot_reset[p] || (core_held && mgmt_cfg.role[p] != ROLE_UP);
    assign rx_valid[p]        = i_rx_valid[p] && !core_held;
    assign o_tx_valid[p]      = tx_valid[p] && !core_held;
    assign tx_ready[p]        = i_tx_ready[p] && !core_held;
    assign rx_stat_counted[p] = core_held ? '0 : rx_stat[p];
    assign tx_stat_counted[p] = core_held ? '0 : tx_stat[p];
    assign notice_counted[p]  = notice_event[p] && !core_held;
  end

  // Transpose reservations between ingress and egress views
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_resv_i
    for (genvar e = 0; e < NUM_PORTS; e++) begin : g_resv_e
      assign resv_req_eg[e][i] = resv_req[i][e];
      assign resv_rsp[i][e]    = resv_rsp_eg[e][i];
    end
  end

  // Transpose plane connections between ingress and plane views
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_conn_i
    for (genvar k = 0; k < NUM_PLANES; k++) begin : g_conn_k
      assign pl_req[k][i]        = ib_req[i][k];
      assign pl_req_cells[k][i]  = ib_req_cells[i][k];
      assign ib_grant[i][k]      = pl_grant[k][i];
      assign ib_grant_dst[i][k]  = pl_grant_dst[k][i];
      assign pl_cell_in[k][i]    = ib_cell[i][k];
      assign ib_cell_ready[i][k] = pl_cell_ready[k][i];
      assign eg_cell[i][k]       = pl_cell_out[k][i];
      assign pl_out_credit[k][i] = eg_credit[i][k];
    end
  end

  // Select the PME_Turn_Off report of the upstream port. Both ends are registered.
  always_comb begin
    pme_turn_off      = 1'b0;
    pme_turn_off_mask = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (mgmt_cfg.upstream_port == PORT_W'(p)) begin
        pme_turn_off      = rx_pme_turn_off[p];
        pme_turn_off_mask = rx_pme_turn_off_mask[p];
      end
    end
  end

  // Per-port units
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    ins_rx #(
        .NUM_PORTS(NUM_PORTS)
    ) u_rx (
        .i_clk              (i_clk),
        .i_rst_n            (port_rst_n_r[p][RST_RX]),
        .i_port_id          (PORT_W'(p)),
        .i_rx_valid         (rx_valid[p]),
        .i_rx_data          (i_rx_data[p]),
        .i_rx_sop           (i_rx_sop[p]),
        .i_rx_eop           (i_rx_eop[p]),
        .i_rx_eop_dw        (i_rx_eop_dw[p]),
        .i_link_up          (i_link_up[p]),
        .o_rx_fc_ph         (o_rx_fc_ph[p]),
        .o_rx_fc_pd         (o_rx_fc_pd[p]),
        .o_rx_fc_nph        (o_rx_fc_nph[p]),
        .o_rx_fc_npd        (o_rx_fc_npd[p]),
        .o_rx_fc_cplh       (o_rx_fc_cplh[p]),
        .o_rx_fc_cpld       (o_rx_fc_cpld[p]),
        .o_fc_hold          (o_fc_hold[p]),
        .i_bridge           (bridge),
        .i_cfg              (mgmt_cfg),
        .i_ports_up         (ports_up),
        .o_cell             (rx_cell[p]),
        .o_desc             (rx_desc[p]),
        .i_credit_ret       (credit_ret[p]),
        .o_prof             (prof[p]),
        .o_err              (rx_err[p]),
        .o_stat             (rx_stat[p]),
        .o_pme_turn_off     (rx_pme_turn_off[p]),
        .o_pme_turn_off_mask(rx_pme_turn_off_mask[p])
    );

    ins_ibuf #(
        .NUM_PORTS (NUM_PORTS),
        .NUM_PLANES(NUM_PLANES)
    ) u_ibuf (
        .i_clk             (i_clk),
        .i_rst_n           (port_rst_n_r[p][RST_IBUF]),
        .i_port_id         (PORT_W'(p)),
        .i_cell            (rx_cell[p]),
        .i_desc            (rx_desc[p]),
        .o_credit_ret      (credit_ret[p]),
        .o_enq             (enq[p]),
        .i_ready           (ready_push[p]),
        .o_plane_req       (ib_req[p]),
        .o_plane_req_cells (ib_req_cells[p]),
        .i_plane_grant     (ib_grant[p]),
        .i_plane_grant_dst (ib_grant_dst[p]),
        .o_plane_cell      (ib_cell[p]),
        .i_plane_cell_ready(ib_cell_ready[p]),
        .o_plane_empty     (ready_empty[p]),
        .o_local_p         (local_p[p]),
        .o_local_np        (local_np[p]),
        .i_local_p_pop     (local_p_pop[p]),
        .i_local_np_pop    (local_np_pop[p])
    );

    ins_seq #(
        .NUM_PORTS (NUM_PORTS),
        .NUM_PLANES(NUM_PLANES)
    ) u_seq (
        .i_clk         (i_clk),
        .i_rst_n       (port_rst_n_r[p][RST_SEQ]),
        .i_port_id     (PORT_W'(p)),
        .i_enq         (enq[p]),
        .o_resv_req    (resv_req[p]),
        .i_resv_rsp    (resv_rsp[p]),
        .o_bal_req     (bal_req[p]),
        .i_bal_rsp     (bal_rsp[p]),
        .o_ready       (ready_push[p]),
        .o_bind_pending(bind_pending[p])
    );

    ins_reseq #(
        .NUM_PORTS (NUM_PORTS),
        .NUM_PLANES(NUM_PLANES)
    ) u_reseq (
        .i_clk          (i_clk),
        .i_rst_n        (port_rst_n_r[p][RST_RESEQ]),
        .i_port_id      (PORT_W'(p)),
        .i_resv_req     (resv_req_eg[p]),
        .o_resv_rsp     (resv_rsp_eg[p]),
        .i_cell         (eg_cell[p]),
        .o_plane_credit (eg_credit[p]),
        .i_tx_room      (tx_room[p]),
        .o_tx_cell      (tx_cell[p]),
        .i_tx_cell_ready(tx_cell_ready[p]),
        .o_depth        (reseq_depth[p]),
        .o_sample       (sample[p])
    );

    ins_tx #(
        .NUM_PORTS(NUM_PORTS)
    ) u_tx (
        .i_clk              (i_clk),
        .i_rst_n            (port_rst_n_r[p][RST_TX]),
        .i_port_id          (PORT_W'(p)),
        .i_cfg              (mgmt_cfg),
        .i_cell             (tx_cell[p]),
        .o_cell_ready       (tx_cell_ready[p]),
        .o_room             (tx_room[p]),
        .i_local_cfg        (cfg_tlp[p]),
        .o_local_cfg_ready  (cfg_tlp_ready[p]),
        .i_local_cong       (cong_tlp[p]),
        .o_local_cong_ready (cong_tlp_ready[p]),
        .o_tx_valid         (tx_valid[p]),
        .o_tx_data          (o_tx_data[p]),
        .o_tx_sop           (o_tx_sop[p]),
        .o_tx_eop           (o_tx_eop[p]),
        .o_tx_eop_dw        (o_tx_eop_dw[p]),
        .i_tx_ready         (tx_ready[p]),
        .i_link_up          (i_link_up[p]),
        .i_ports_up         (ports_up),
        .i_bridge_id        (bridge[p].id),
        .i_pme_turn_off     (pme_turn_off),
        .i_pme_turn_off_mask(pme_turn_off_mask),
        .i_fc_ph_limit      (i_tx_fc_ph_limit[p]),
        .i_fc_pd_limit      (i_tx_fc_pd_limit[p]),
        .i_fc_nph_limit     (i_tx_fc_nph_limit[p]),
        .i_fc_npd_limit     (i_tx_fc_npd_limit[p]),
        .i_fc_cplh_limit    (i_tx_fc_cplh_limit[p]),
        .i_fc_cpld_limit    (i_tx_fc_cpld_limit[p]),
        .i_fc_ph_inf        (i_tx_fc_ph_infinite[p]),
        .i_fc_pd_inf        (i_tx_fc_pd_infinite[p]),
        .i_fc_nph_inf       (i_tx_fc_nph_infinite[p]),
        .i_fc_npd_inf       (i_tx_fc_npd_infinite[p]),
        .i_fc_cplh_inf      (i_tx_fc_cplh_infinite[p]),
        .i_fc_cpld_inf      (i_tx_fc_cpld_infinite[p]),
        .o_ur               (tx_ur[p]),
        .i_ur_ready         (tx_ur_ready[p]),
        .o_depth            (tx_depth[p]),
        .o_stat             (tx_stat[p])
    );
  end

  // Crossbar planes
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane
    ins_plane #(
        .NUM_PORTS(NUM_PORTS)
    ) u_plane (
        .i_clk       (i_clk),
        .i_rst_n     (plane_rst_n_r[k]),
        .i_enable    (plane_enable[k]),
        .i_req       (pl_req[k]),
        .i_req_cells (pl_req_cells[k]),
        .o_grant     (pl_grant[k]),
        .o_grant_dst (pl_grant_dst[k]),
        .i_cell      (pl_cell_in[k]),
        .o_cell_ready(pl_cell_ready[k]),
        .o_cell      (pl_cell_out[k]),
        .i_out_credit(pl_out_credit[k]),
        .o_waiting   (pl_waiting[k]),
        .o_idle      (plane_idle[k])
    );
  end

  // Shared units
  ins_bal #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_bal (
      .i_clk                  (i_clk),
      .i_rst_n                (shared_rst_n_r[RST_BAL]),
      .i_cfg                  (mgmt_cfg),
      .i_req                  (bal_req),
      .o_rsp                  (bal_rsp),
      .i_prof                 (prof),
      .i_bind_pending         (bind_pending),
      .i_ready_empty          (ready_empty),
      .i_plane_idle           (plane_idle),
      .i_congested            (congested),
      .o_plane_enable         (plane_enable),
      .o_plane_state          (plane_state),
      .o_plane_disabled_event (plane_disabled_event),
      .o_disable_refused_event(disable_refused_event)
  );

  ins_cfg #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
      .i_clk            (i_clk),
      .i_rst_n          (shared_rst_n_r[RST_CFG]),
      .i_cfg            (mgmt_cfg),
      .i_link_up        (ports_up),
      .i_link_speed     (i_link_speed),
      .i_link_width     (i_link_width),
      .o_link_disable   (link_disable),
      .o_hot_reset      (hot_reset),
      .o_bridge         (bridge),
      .i_local_p        (local_p),
      .i_local_np       (local_np),
      .o_local_p_pop    (local_p_pop),
      .o_local_np_pop   (local_np_pop),
      .o_local_tlp      (cfg_tlp),
      .i_local_tlp_ready(cfg_tlp_ready),
      .i_err            (rx_err),
      .i_ur             (tx_ur),
      .o_ur_ready       (tx_ur_ready),
      .o_notice         (notice),
      .o_err_log        (err_log),
      .i_event_msi      (event_msi)
  );

  ins_cong #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_cong (
      .i_clk            (i_clk),
      .i_rst_n          (shared_rst_n_r[RST_CONG]),
      .i_cfg            (mgmt_cfg),
      .i_bridge         (bridge),
      .i_reseq_depth    (reseq_depth),
      .i_tx_depth       (tx_depth),
      .i_sample         (sample),
      .i_waiting        (pl_waiting),
      .o_congested      (congested),
      .o_local_tlp      (cong_tlp),
      .i_local_tlp_ready(cong_tlp_ready),
      .i_notice         (notice),
      .o_notice_event   (notice_event)
  );

  ins_mgmt #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_mgmt (
      .i_clk                  (i_clk),
      .i_rst_n                (shared_rst_n_r[RST_MGMT]),
      .i_mgmt_rst_n           (i_mgmt_rst_n),
      .i_psel                 (i_psel),
      .i_penable              (i_penable),
      .i_pwrite               (i_pwrite),
      .i_paddr                (i_paddr),
      .i_pwdata               (i_pwdata),
      .i_pstrb                (i_pstrb),
      .o_prdata               (o_prdata),
      .o_pready               (o_pready),
      .o_pslverr              (o_pslverr),
      .o_irq                  (o_irq),
      .o_cfg                  (mgmt_cfg),
      .o_event_msi            (event_msi),
      .i_plane_state          (plane_state),
      .i_plane_disabled_event (plane_disabled_event),
      .i_disable_refused_event(disable_refused_event),
      .i_notice_event         (notice_counted),
      .i_notice               (notice),
      .i_err_log              (err_log),
      .i_rx_stat              (rx_stat_counted),
      .i_tx_stat              (tx_stat_counted)
  );

`ifndef SYNTHESIS
  // The spine shifts the pin through RST_TREE_CYCLES + 1 stages, clearing on a low pin, and
  // every unit's reset equals its last stage. These compare registers only, so a pin that
  // changes at a clock edge in the testbench can't make them disagree.
  for (genvar k = 1; k <= RST_TREE_CYCLES; k++) begin : g_spine_check
    a_spine_shift :
    assert property (@(posedge i_clk) rst_spine_r[k] == ($past(
        rst_spine_r[k-1]
    ) && rst_spine_r[0]));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_rst_check
    for (genvar u = 0; u < PORT_UNITS; u++) begin : g_unit
      a_port_unit_rst_depth :
      assert property (@(posedge i_clk) port_rst_n_r[p][u] == rst_spine_r[RST_TREE_CYCLES]);
    end
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane_rst_check
    a_plane_rst_depth :
    assert property (@(posedge i_clk) plane_rst_n_r[k] == rst_spine_r[RST_TREE_CYCLES]);
  end

  for (genvar u = 0; u < SHARED_UNITS; u++) begin : g_shared_rst_check
    a_shared_rst_depth :
    assert property (@(posedge i_clk) shared_rst_n_r[u] == rst_spine_r[RST_TREE_CYCLES]);
  end

  // Port behaviour while the core is held and at the first edge after the tree releases
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_held_check
    a_tx_quiet_held :
    assert property (@(posedge i_clk) core_held |-> !o_tx_valid[p]);
    a_tx_quiet_at_release :
    assert property (@(posedge i_clk) $rose(&rst_spine_r) |-> !o_tx_valid[p]);
    a_hot_reset_held :
    assert property (@(posedge i_clk) core_held |-> o_hot_reset[p] || mgmt_cfg.role[p] == ROLE_UP);
    a_hot_reset_released :
    assert property (@(posedge i_clk) $rose(&rst_spine_r) && i_rst_n |-> !o_hot_reset[p]);
  end
`endif

endmodule
