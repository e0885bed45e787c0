// Congestion unit harness
module tb_cong
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [DEPTH_W-1:0] i_cong_threshold,
    input logic [DEPTH_W-1:0] i_cong_hysteresis,
    input logic [ WAIT_W-1:0] i_flag_threshold,
    input logic [ WAIT_W-1:0] i_flag_hysteresis,
    input logic [       15:0] i_notice_interval,
    input logic [       15:0] i_notice_global_interval,
    input logic [       15:0] i_notice_vendor_id,
    input logic [2*NUM_PORTS-1:0] i_role,
    input logic [NUM_PORTS*RID_W-1:0] i_bridge_id,

    // Depths, egress-major then VC
    input logic [NUM_PORTS*NUM_VCS*DEPTH_W-1:0] i_reseq_depth,
    input logic [NUM_PORTS*NUM_VCS*DEPTH_W-1:0] i_tx_depth,
    input logic [                NUM_PORTS-1:0] i_sample_valid,
    input logic [         NUM_PORTS*PORT_W-1:0] i_sample_src,
    input logic [                NUM_PORTS-1:0] i_sample_vc,
    input logic [          NUM_PORTS*RID_W-1:0] i_sample_rid,

    // Backlog, plane-major then egress
    input  logic [NUM_PLANES*NUM_PORTS*WAIT_W-1:0] i_waiting,
    output logic [       NUM_PLANES*NUM_PORTS-1:0] o_congested,

    // Notices
    output logic [       NUM_PORTS-1:0] o_local_valid,
    output logic [NUM_PORTS*CELL_W-1:0] o_local_data,
    output logic [     NUM_PORTS*4-1:0] o_local_dwords,
    input  logic [       NUM_PORTS-1:0] i_local_ready,
    input  logic                        i_notice_valid,
    input  logic [          PORT_W-1:0] i_notice_port,
    input  logic [          CELL_W-1:0] i_notice_data,
    output logic [       NUM_PORTS-1:0] o_notice_event
);

  mgmt_cfg_t                    cfg;
  logic         [  DEPTH_W-1:0] reseq_depth[ NUM_PORTS] [  NUM_VCS];
  logic         [  DEPTH_W-1:0] tx_depth   [ NUM_PORTS] [  NUM_VCS];
  cong_sample_t                 sample     [ NUM_PORTS];
  logic         [   WAIT_W-1:0] waiting    [NUM_PLANES] [NUM_PORTS];
  logic         [NUM_PORTS-1:0] congested  [NUM_PLANES];
  local_tlp_t                   local_tlp  [ NUM_PORTS];
  notice_t                      notice;
  bridge_cfg_t                  bridge     [ NUM_PORTS];

  always_comb begin
    cfg                        = '0;
    cfg.cong_threshold         = i_cong_threshold;
    cfg.cong_hysteresis        = i_cong_hysteresis;
    cfg.flag_threshold         = i_flag_threshold;
    cfg.flag_hysteresis        = i_flag_hysteresis;
    cfg.notice_interval        = i_notice_interval;
    cfg.notice_global_interval = i_notice_global_interval;
    cfg.notice_vendor_id       = i_notice_vendor_id;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.role[p] = port_role_e'(i_role[2*p+:2]);
    end
  end

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_port
    always_comb begin
      bridge[e]    = '0;
      bridge[e].id = i_bridge_id[e*RID_W+:RID_W];
    end
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign reseq_depth[e][v] = i_reseq_depth[(e*NUM_VCS+v)*DEPTH_W+:DEPTH_W];
      assign tx_depth[e][v]    = i_tx_depth[(e*NUM_VCS+v)*DEPTH_W+:DEPTH_W];
    end
    assign sample[e] = '{
            valid: i_sample_valid[e],
            src: i_sample_src[e*PORT_W+:PORT_W],
            vc: i_sample_vc[e],
            rid: i_sample_rid[e*RID_W+:RID_W]
        };
    assign o_local_valid[e] = local_tlp[e].valid;
    assign o_local_data[e*CELL_W+:CELL_W] = local_tlp[e].data;
    assign o_local_dwords[e*4+:4] = local_tlp[e].dwords;
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane
    for (genvar e = 0; e < NUM_PORTS; e++) begin : g_port
      assign waiting[k][e]              = i_waiting[(k*NUM_PORTS+e)*WAIT_W+:WAIT_W];
      assign o_congested[k*NUM_PORTS+e] = congested[k][e];
    end
  end

  assign notice = '{valid: i_notice_valid, port: i_notice_port, data: i_notice_data};

  ins_cong #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_bridge         (bridge),
      .i_reseq_depth    (reseq_depth),
      .i_tx_depth       (tx_depth),
      .i_sample         (sample),
      .i_waiting        (waiting),
      .o_congested      (congested),
      .o_local_tlp      (local_tlp),
      .i_local_tlp_ready(i_local_ready),
      .i_notice         (notice),
      .o_notice_event   (o_notice_event)
  );

endmodule
