// Management block harness with flat ports
module tb_mgmt
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_mgmt_rst_n,
    input  logic                         i_psel,
    input  logic                         i_penable,
    input  logic                         i_pwrite,
    input  logic [       APB_ADDR_W-1:0] i_paddr,
    input  logic [       APB_DATA_W-1:0] i_pwdata,
    input  logic [                  3:0] i_pstrb,
    output logic [       APB_DATA_W-1:0] o_prdata,
    output logic                         o_pready,
    output logic                         o_pslverr,
    output logic                         o_irq,
    output logic                         o_event_msi,
    output logic [$bits(mgmt_cfg_t)-1:0] o_cfg_bits,
    input  logic [     2*NUM_PLANES-1:0] i_plane_state_bits,
    input  logic [       NUM_PLANES-1:0] i_plane_disabled_event,
    input  logic                         i_disable_refused_event,
    input  logic [        NUM_PORTS-1:0] i_notice_event,
    input  logic                         i_notice_valid,
    input  logic [           PORT_W-1:0] i_notice_port,
    input  logic [                 31:0] i_notice_payload,
    input  logic                         i_err_valid,
    input  logic [           PORT_W-1:0] i_err_port,
    input  logic [                  2:0] i_err_kind,
    input  logic [            HDR_W-1:0] i_err_hdr,
    input  logic                         i_err1_valid,
    input  logic [           PORT_W-1:0] i_err1_port,
    input  logic [                  2:0] i_err1_kind,
    input  logic [            HDR_W-1:0] i_err1_hdr,
    input  logic [       ERR_LOST_W-1:0] i_err_lost,
    input  logic [     12*NUM_PORTS-1:0] i_rx_stat_bits,
    input  logic [     12*NUM_PORTS-1:0] i_tx_stat_bits
);

  mgmt_cfg_t    cfg;
  plane_state_e plane_state[NUM_PLANES];
  err_log_t     err_log;
  notice_t      notice;
  stat_t        rx_stat    [ NUM_PORTS];
  stat_t        tx_stat    [ NUM_PORTS];

  // Unpack the flat inputs
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane
    assign plane_state[k] = plane_state_e'(i_plane_state_bits[2*k+:2]);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign rx_stat[p] = i_rx_stat_bits[12*p+:12];
    assign tx_stat[p] = i_tx_stat_bits[12*p+:12];
  end

  assign err_log.entry[0].valid = i_err_valid;
  assign err_log.entry[0].port  = i_err_port;
  assign err_log.entry[0].kind  = err_kind_e'(i_err_kind);
  assign err_log.entry[0].hdr   = i_err_hdr;
  assign err_log.entry[1].valid = i_err1_valid;
  assign err_log.entry[1].port  = i_err1_port;
  assign err_log.entry[1].kind  = err_kind_e'(i_err1_kind);
  assign err_log.entry[1].hdr   = i_err1_hdr;
  assign err_log.lost           = i_err_lost;
  assign o_cfg_bits    = cfg;

  always_comb begin
    notice             = '0;
    notice.valid       = i_notice_valid;
    notice.port        = i_notice_port;
    notice.data[127:96] = i_notice_payload;
  end

  ins_mgmt #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_mgmt (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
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
      .o_event_msi            (o_event_msi),
      .o_cfg                  (cfg),
      .i_plane_state          (plane_state),
      .i_plane_disabled_event (i_plane_disabled_event),
      .i_disable_refused_event(i_disable_refused_event),
      .i_notice_event         (i_notice_event),
      .i_notice               (notice),
      .i_err_log              (err_log),
      .i_rx_stat              (rx_stat),
      .i_tx_stat              (tx_stat)
  );

endmodule
