// Port transmit
module ins_tx
  import ins_pkg::*;
  import ins_tx_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic      [PORT_W-1:0] i_port_id,
    // Only the upstream port, the TC-to-VC map and the VC weights are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mgmt_cfg_t              i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Cells from ins_reseq
    input  cell_t               i_cell[CELLS_PER_BEAT],
    output logic                o_cell_ready,
    output logic  [DEPTH_W-1:0] o_room[       NUM_VCS][NUM_CLASSES],

    // Switch-generated TLPs
    input  local_tlp_t i_local_cfg,
    output logic       o_local_cfg_ready,
    input  local_tlp_t i_local_cong,
    output logic       o_local_cong_ready,

    // Link transmit beat
    output logic                              o_tx_valid,
    output logic [  BEAT_W-1:0]               o_tx_data,
    output logic [NUM_SEGS-1:0]               o_tx_sop,
    output logic [NUM_SEGS-1:0]               o_tx_eop,
    output logic [NUM_SEGS-1:0][DW_IDX_W-1:0] o_tx_eop_dw,
    input  logic                              i_tx_ready,
    input  logic                              i_link_up,

    // Every port's link, and this port's bridge ID, for PME_TO_Ack on the upstream port
    input logic [NUM_PORTS-1:0] i_ports_up,
    input logic [    RID_W-1:0] i_bridge_id,

    // PME_Turn_Off broadcast on the upstream port, with the ports its copies go to
    input logic                 i_pme_turn_off,
    input logic [NUM_PORTS-1:0] i_pme_turn_off_mask,

    // Link partner credit limits
    input logic [ HDR_CRED_W-1:0] i_fc_ph_limit  [NUM_VCS],
    input logic [DATA_CRED_W-1:0] i_fc_pd_limit  [NUM_VCS],
    input logic [ HDR_CRED_W-1:0] i_fc_nph_limit [NUM_VCS],
    input logic [DATA_CRED_W-1:0] i_fc_npd_limit [NUM_VCS],
    input logic [ HDR_CRED_W-1:0] i_fc_cplh_limit[NUM_VCS],
    input logic [DATA_CRED_W-1:0] i_fc_cpld_limit[NUM_VCS],
    input logic [    NUM_VCS-1:0] i_fc_ph_inf,
    input logic [    NUM_VCS-1:0] i_fc_pd_inf,
    input logic [    NUM_VCS-1:0] i_fc_nph_inf,
    input logic [    NUM_VCS-1:0] i_fc_npd_inf,
    input logic [    NUM_VCS-1:0] i_fc_cplh_inf,
    input logic [    NUM_VCS-1:0] i_fc_cpld_inf,

    // Discarded requests for UR completion
    output tx_ur_t o_ur,
    input  logic   i_ur_ready,

    // Congestion and statistics
    output logic  [DEPTH_W-1:0] o_depth[NUM_VCS],
    output stat_t               o_stat
);

  localparam int LANES = CELLS_PER_BEAT;

  if (NUM_VCS * (CAP_P + CAP_NP + CAP_CPL) > TXQ_CELLS) begin : g_cap_check
    $error("output queue caps exceed the cell store");
  end

  // Link state and settings
  logic                                   link_up_r;
  logic                                   link_fall;
  logic                                   link_rise;
  logic                                   upstream;
  logic         [   NUM_TCS-1:0]          tc_vc_r;
  logic         [   NUM_VCS-1:0][    3:0] vc_weight_r;
  logic         [ NUM_PORTS-1:0]          ports_up_r;
  logic         [ NUM_PORTS-1:0]          downstream_r;
  logic         [     RID_W-1:0]          bridge_id_r;
  logic                                   pme_turn_off_r;
  logic         [ NUM_PORTS-1:0]          pme_turn_off_mask_r;

  // Link partner infinite credits, registered
  logic         [   NUM_VCS-1:0]          fc_ph_inf_r;
  logic         [   NUM_VCS-1:0]          fc_pd_inf_r;
  logic         [   NUM_VCS-1:0]          fc_nph_inf_r;
  logic         [   NUM_VCS-1:0]          fc_npd_inf_r;
  logic         [   NUM_VCS-1:0]          fc_cplh_inf_r;
  logic         [   NUM_VCS-1:0]          fc_cpld_inf_r;

  // Write side
  logic         [     LANES-1:0]          wr_valid;
  logic         [    CELL_W-1:0]          wr_data       [     LANES];
  logic         [     LANES-1:0]          wr_taken;
  logic         [TXQ_ADDR_W-1:0]          wr_addr       [     LANES];
  tx_ret_t                                ret           [     LANES];

  // Queue heads
  logic         [NUM_QUEUES-1:0]          head_valid;
  tx_desc_t                               head          [NUM_QUEUES];
  logic         [NUM_QUEUES-1:0]          head_met;
  logic         [NUM_QUEUES-1:0]          head_stale;
  logic         [NUM_QUEUES-1:0]          second_valid;
  tx_desc_t                               second        [NUM_QUEUES];
  logic         [NUM_QUEUES-1:0]          second_met;
  logic         [TXQ_DESC_PTR_W-1:0]      head_place    [NUM_QUEUES];
  logic         [           1:0]          desc_pops     [NUM_QUEUES];

  // Output stage
  logic                                   job_valid;
  logic                                   job_ready;
  tx_job_t                                job;
  logic         [    CELL_W-1:0]          job_data;
  logic                                   list_re;
  logic         [   QUEUE_W-1:0]          list_queue;
  logic         [TXQ_DESC_PTR_W-1:0]      list_place;
  tx_list_t                               list          [LIST_BANKS];
  logic         [     LANES-1:0]          rd_valid;
  logic         [TXQ_ADDR_W-1:0]          rd_addr       [     LANES];
  logic         [     LANES-1:0]          rd_grant;
  logic         [     LANES-1:0]          rd_data_valid;
  logic         [    CELL_W-1:0]          rd_data       [     LANES];
  logic         [     LANES-1:0]          free_valid;
  logic         [TXQ_ADDR_W-1:0]          free_addr     [     LANES];
  logic         [   QUEUE_W-1:0]          free_queue    [     LANES];
  logic         [           1:0]          sent_tlps;
  logic         [           7:0]          sent_dwords;
  logic         [           2:0]          out_dropped;
  logic         [           2:0]          local_dropped;
  logic         [           3:0]          drops_owed_r;

  // Follow the link
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= 1'b0;
    end else begin
      link_up_r <= i_link_up;
    end
  end

  assign link_fall = link_up_r && !i_link_up;
  assign link_rise = !link_up_r && i_link_up;

  // Register the settings used here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upstream     <= 1'b0;
      tc_vc_r      <= '0;
      vc_weight_r  <= '0;
      ports_up_r   <= '0;
      downstream_r <= '0;
      bridge_id_r  <= '0;
    end else begin
      upstream    <= (i_cfg.upstream_port == i_port_id);
      tc_vc_r     <= i_cfg.tc_vc;
      vc_weight_r <= i_cfg.vc_weight;
      ports_up_r  <= i_ports_up;
      bridge_id_r <= i_bridge_id;
      for (int p = 0; p < NUM_PORTS; p++) begin
        downstream_r[p] <= (i_cfg.upstream_port != PORT_W'(p));
      end
    end
  end

  // Register the PME_Turn_Off report. Only the upstream port gathers PME_TO_Ack.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pme_turn_off_r <= 1'b0;
    end else begin
      pme_turn_off_r <= i_pme_turn_off && upstream;
    end
  end

  always_ff @(posedge i_clk) begin
    pme_turn_off_mask_r <= i_pme_turn_off_mask;
  end

  // Register the partner's infinite flags. The limits are taken into the scheduler's
  // credit balances, a cycle late as well. A limit seen late only holds TLPs back, and at
  // a rising link the new limits are in place before the link is seen up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fc_ph_inf_r   <= '0;
      fc_pd_inf_r   <= '0;
      fc_nph_inf_r  <= '0;
      fc_npd_inf_r  <= '0;
      fc_cplh_inf_r <= '0;
      fc_cpld_inf_r <= '0;
    end else begin
      fc_ph_inf_r   <= i_fc_ph_inf;
      fc_pd_inf_r   <= i_fc_pd_inf;
      fc_nph_inf_r  <= i_fc_nph_inf;
      fc_npd_inf_r  <= i_fc_npd_inf;
      fc_cplh_inf_r <= i_fc_cplh_inf;
      fc_cpld_inf_r <= i_fc_cpld_inf;
    end
  end

  ins_tx_write u_write (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_link_up   (link_up_r),
      .i_link_fall (link_fall),
      .i_cell      (i_cell),
      .o_cell_ready(o_cell_ready),
      .o_room      (o_room),
      .o_wr_valid  (wr_valid),
      .o_wr_data   (wr_data),
      .i_wr_taken  (wr_taken),
      .i_wr_addr   (wr_addr),
      .o_ret       (ret),
      .i_free_valid(free_valid),
      .i_free_queue(free_queue),
      .i_desc_pops (desc_pops),
      .o_depth     (o_depth)
  );

  // The free count is not needed, since room is counted per queue
  /* verilator lint_off PINCONNECTEMPTY */
  ins_cellbuf_wait #(
      .BANKS     (TXQ_BANKS),
      .BANK_DEPTH(TXQ_BANK_DEPTH),
      .WRITES    (LANES),
      .READS     (LANES),
      .FREES     (LANES),
      .DATA_W    (CELL_W)
  ) u_store (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (wr_valid),
      .i_wr_data      (wr_data),
      .o_wr_taken     (wr_taken),
      .o_wr_addr      (wr_addr),
      .i_rd_valid     (rd_valid),
      .i_rd_addr      (rd_addr),
      .o_rd_grant     (rd_grant),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data      (rd_data),
      .i_free_valid   (free_valid),
      .i_free_addr    (free_addr),
      .o_free_cells   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  ins_tx_queues u_queues (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_upstream    (upstream),
      .i_link_fall   (link_fall),
      .i_ret         (ret),
      .o_head_valid  (head_valid),
      .o_head        (head),
      .o_head_met    (head_met),
      .o_head_stale  (head_stale),
      .o_second_valid(second_valid),
      .o_second      (second),
      .o_second_met  (second_met),
      .i_desc_pops   (desc_pops),
      .o_head_place  (head_place),
      .i_list_re     (list_re),
      .i_list_queue  (list_queue),
      .i_list_place  (list_place),
      .o_list        (list)
  );

  ins_tx_sched #(
      .NUM_PORTS(NUM_PORTS)
  ) u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tc_vc            (tc_vc_r),
      .i_vc_weight        (vc_weight_r),
      .i_link_up          (link_up_r),
      .i_link_rise        (link_rise),
      .i_link_fall        (link_fall),
      .i_ports_up         (ports_up_r),
      .i_downstream       (downstream_r),
      .i_bridge_id        (bridge_id_r),
      .i_pme_turn_off     (pme_turn_off_r),
      .i_pme_turn_off_mask(pme_turn_off_mask_r),
      .i_head_valid       (head_valid),
      .i_head             (head),
      .i_head_met         (head_met),
      .i_head_stale       (head_stale),
      .i_second_valid     (second_valid),
      .i_second           (second),
      .i_second_met       (second_met),
      .i_head_place       (head_place),
      .o_desc_pops        (desc_pops),
      .i_local_cfg        (i_local_cfg),
      .o_local_cfg_ready  (o_local_cfg_ready),
      .i_local_cong       (i_local_cong),
      .o_local_cong_ready (o_local_cong_ready),
      .o_local_dropped    (local_dropped),
      .i_fc_ph_limit      (i_fc_ph_limit),
      .i_fc_pd_limit      (i_fc_pd_limit),
      .i_fc_nph_limit     (i_fc_nph_limit),
      .i_fc_npd_limit     (i_fc_npd_limit),
      .i_fc_cplh_limit    (i_fc_cplh_limit),
      .i_fc_cpld_limit    (i_fc_cpld_limit),
      .i_fc_ph_inf        (fc_ph_inf_r),
      .i_fc_pd_inf        (fc_pd_inf_r),
      .i_fc_nph_inf       (fc_nph_inf_r),
      .i_fc_npd_inf       (fc_npd_inf_r),
      .i_fc_cplh_inf      (fc_cplh_inf_r),
      .i_fc_cpld_inf      (fc_cpld_inf_r),
      .o_job_valid        (job_valid),
      .o_job              (job),
      .o_job_data         (job_data),
      .i_job_ready        (job_ready)
  );

  ins_tx_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_valid    (job_valid),
      .i_job          (job),
      .i_job_data     (job_data),
      .o_job_ready    (job_ready),
      .o_list_re      (list_re),
      .o_list_queue   (list_queue),
      .o_list_place   (list_place),
      .i_list         (list),
      .o_rd_valid     (rd_valid),
      .o_rd_addr      (rd_addr),
      .i_rd_grant     (rd_grant),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data      (rd_data),
      .o_free_valid   (free_valid),
      .o_free_addr    (free_addr),
      .o_free_queue   (free_queue),
      .i_link_up      (link_up_r),
      .i_link_fall    (link_fall),
      .o_tx_valid     (o_tx_valid),
      .o_tx_data      (o_tx_data),
      .o_tx_sop       (o_tx_sop),
      .o_tx_eop       (o_tx_eop),
      .o_tx_eop_dw    (o_tx_eop_dw),
      .i_tx_ready     (i_tx_ready),
      .o_ur           (o_ur),
      .i_ur_ready     (i_ur_ready),
      .o_sent_tlps    (sent_tlps),
      .o_sent_dwords  (sent_dwords),
      .o_dropped      (out_dropped)
  );

  // Spread bursts of drops over later cycles, three a cycle at most
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_owed_r <= '0;
      o_stat       <= '0;
    end else begin
      logic [3:0] owed;
      owed = drops_owed_r + 4'(out_dropped) + 4'(local_dropped);
      o_stat.tlps   <= sent_tlps;
      o_stat.dwords <= sent_dwords;
      o_stat.drops  <= (owed > 4'd3) ? 2'd3 : owed[1:0];
      drops_owed_r  <= (owed > 4'd3) ? owed - 4'd3 : '0;
    end
  end

`ifndef SYNTHESIS
  a_ur_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ur.valid && !i_ur_ready |=> o_ur.valid && $stable(
      o_ur.data
  ));
`endif

endmodule
