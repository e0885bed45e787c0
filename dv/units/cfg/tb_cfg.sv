// Virtual bridge harness with flat ports
module tb_cfg
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic [      2*NUM_PORTS-1:0] i_role_bits,
    input  logic [           PORT_W-1:0] i_upstream_port,
    input  logic [        NUM_PORTS-1:0] i_link_up,
    input  logic [      4*NUM_PORTS-1:0] i_link_speed_bits,
    input  logic [      6*NUM_PORTS-1:0] i_link_width_bits,
    output logic [        NUM_PORTS-1:0] o_link_disable,
    output logic [        NUM_PORTS-1:0] o_hot_reset,
    output logic [    157*NUM_PORTS-1:0] o_bridge_bits,
    input  logic [        NUM_PORTS-1:0] i_p_valid,
    input  logic [      2*NUM_PORTS-1:0] i_p_cls,
    input  logic [ CELL_W*NUM_PORTS-1:0] i_p_data,
    input  logic [        NUM_PORTS-1:0] i_np_valid,
    input  logic [        NUM_PORTS-1:0] i_np_ur,
    input  logic [      2*NUM_PORTS-1:0] i_np_cls,
    input  logic [ CELL_W*NUM_PORTS-1:0] i_np_data,
    output logic [        NUM_PORTS-1:0] o_local_p_pop,
    output logic [        NUM_PORTS-1:0] o_local_np_pop,
    output logic [        NUM_PORTS-1:0] o_tlp_valid,
    output logic [      2*NUM_PORTS-1:0] o_tlp_cls,
    output logic [      4*NUM_PORTS-1:0] o_tlp_dwords,
    output logic [ CELL_W*NUM_PORTS-1:0] o_tlp_data,
    input  logic [        NUM_PORTS-1:0] i_tlp_ready,
    input  logic [      2*NUM_PORTS-1:0] i_err_valid,
    input  logic [      6*NUM_PORTS-1:0] i_err_kind,
    input  logic [2*HDR_W*NUM_PORTS-1:0] i_err_hdr,
    input  logic [        NUM_PORTS-1:0] i_ur_valid,
    input  logic [ PORT_W*NUM_PORTS-1:0] i_ur_src,
    input  logic [ CELL_W*NUM_PORTS-1:0] i_ur_data,
    output logic [        NUM_PORTS-1:0] o_ur_ready,
    input  logic                         i_event_msi,
    output logic                         o_notice_valid,
    output logic [           PORT_W-1:0] o_notice_port,
    output logic [           CELL_W-1:0] o_notice_data,
    output logic [         NUM_SEGS-1:0] o_log_valid,
    output logic [  NUM_SEGS*PORT_W-1:0] o_log_port,
    output logic [       NUM_SEGS*3-1:0] o_log_kind,
    output logic [   NUM_SEGS*HDR_W-1:0] o_log_hdr,
    output logic [       ERR_LOST_W-1:0] o_log_lost
);

  mgmt_cfg_t         cfg;
  logic        [3:0] link_speed[NUM_PORTS];
  logic        [5:0] link_width[NUM_PORTS];
  bridge_cfg_t       bridge    [NUM_PORTS];
  local_head_t       local_p   [NUM_PORTS];
  local_head_t       local_np  [NUM_PORTS];
  local_tlp_t        local_tlp [NUM_PORTS];
  rx_err_t           err       [NUM_PORTS] [NUM_SEGS];
  tx_ur_t            ur        [NUM_PORTS];
  notice_t           notice;
  err_log_t          err_log;

  // Settings read by the unit
  always_comb begin
    cfg               = '0;
    cfg.upstream_port = i_upstream_port;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.role[p] = port_role_e'(i_role_bits[2*p+:2]);
    end
  end

  // Unpack and pack per-port signals
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign link_speed[p]                = i_link_speed_bits[4*p+:4];
    assign link_width[p]                = i_link_width_bits[6*p+:6];
    assign o_bridge_bits[157*p+:157]    = bridge[p];
    assign local_p[p].valid             = i_p_valid[p];
    assign local_p[p].cls               = tlp_class_e'(i_p_cls[2*p+:2]);
    assign local_p[p].ur                = 1'b0;
    assign local_p[p].dwords            = '0;
    assign local_p[p].data              = i_p_data[CELL_W*p+:CELL_W];
    assign local_np[p].valid            = i_np_valid[p];
    assign local_np[p].cls              = tlp_class_e'(i_np_cls[2*p+:2]);
    assign local_np[p].ur               = i_np_ur[p];
    assign local_np[p].dwords           = '0;
    assign local_np[p].data             = i_np_data[CELL_W*p+:CELL_W];
    assign o_tlp_valid[p]               = local_tlp[p].valid;
    assign o_tlp_cls[2*p+:2]            = local_tlp[p].cls;
    assign o_tlp_dwords[4*p+:4]         = local_tlp[p].dwords;
    assign o_tlp_data[CELL_W*p+:CELL_W] = local_tlp[p].data;
    assign ur[p].valid                  = i_ur_valid[p];
    assign ur[p].src                    = i_ur_src[PORT_W*p+:PORT_W];
    assign ur[p].data                   = i_ur_data[CELL_W*p+:CELL_W];
    for (genvar s = 0; s < NUM_SEGS; s++) begin : g_seg
      assign err[p][s].valid = i_err_valid[2*p+s];
      assign err[p][s].kind  = err_kind_e'(i_err_kind[3*(2*p+s)+:3]);
      assign err[p][s].hdr   = i_err_hdr[HDR_W*(2*p+s)+:HDR_W];
    end
  end

  assign o_notice_valid = notice.valid;
  assign o_notice_port  = notice.port;
  assign o_notice_data  = notice.data;
  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_log
    assign o_log_valid[s]              = err_log.entry[s].valid;
    assign o_log_port[s*PORT_W+:PORT_W] = err_log.entry[s].port;
    assign o_log_kind[s*3+:3]          = err_log.entry[s].kind;
    assign o_log_hdr[s*HDR_W+:HDR_W]   = err_log.entry[s].hdr;
  end
  assign o_log_lost = err_log.lost;

  ins_cfg #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_link_up        (i_link_up),
      .i_link_speed     (link_speed),
      .i_link_width     (link_width),
      .o_link_disable   (o_link_disable),
      .o_hot_reset      (o_hot_reset),
      .o_bridge         (bridge),
      .i_local_p        (local_p),
      .i_local_np       (local_np),
      .o_local_p_pop    (o_local_p_pop),
      .o_local_np_pop   (o_local_np_pop),
      .o_local_tlp      (local_tlp),
      .i_local_tlp_ready(i_tlp_ready),
      .i_err            (err),
      .i_ur             (ur),
      .o_ur_ready       (o_ur_ready),
      .i_event_msi      (i_event_msi),
      .o_notice         (notice),
      .o_err_log        (err_log)
  );

endmodule
