// Ingress buffer test harness
module tb_ibuf
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS  = MAX_PORTS,
    parameter  int NUM_PLANES = MAX_PLANES,
    localparam int CELL_IN_W  = $bits(rx_cell_t),
    localparam int DESC_W     = $bits(rx_desc_t),
    localparam int CREDIT_W   = $bits(credit_ret_t),
    localparam int ENQ_W      = $bits(voq_desc_t),
    localparam int READY_W    = $bits(ready_push_t),
    localparam int CELL_OUT_W = $bits(cell_t)
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic        [                       PORT_W-1:0] i_port_id,
    input  logic        [     CELLS_PER_BEAT*CELL_IN_W-1:0] i_cell,
    input  logic        [              NUM_SEGS*DESC_W-1:0] i_desc,
    output logic        [ NUM_VCS*NUM_CLASSES*CREDIT_W-1:0] o_credit_ret,
    output logic        [               NUM_SEGS*ENQ_W-1:0] o_enq,
    input  logic        [             NUM_SEGS*READY_W-1:0] i_ready,
    output logic        [         NUM_PLANES*NUM_PORTS-1:0] o_plane_req,
    output logic        [NUM_PLANES*NUM_PORTS*NCELLS_W-1:0] o_plane_req_cells,
    input  logic        [                   NUM_PLANES-1:0] i_plane_grant,
    input  logic        [            NUM_PLANES*PORT_W-1:0] i_plane_grant_dst,
    output logic        [        NUM_PLANES*CELL_OUT_W-1:0] o_plane_cell,
    input  logic        [                   NUM_PLANES-1:0] i_plane_cell_ready,
    output logic        [                   NUM_PLANES-1:0] o_plane_empty,
    output local_head_t                                     o_local_p,
    output local_head_t                                     o_local_np,
    input  logic                                            i_local_p_pop,
    input  logic                                            i_local_np_pop
);

  rx_cell_t                    rx_cell    [CELLS_PER_BEAT];
  rx_desc_t                    desc       [      NUM_SEGS];
  credit_ret_t                 credit_ret [       NUM_VCS] [NUM_CLASSES];
  voq_desc_t                   enq        [      NUM_SEGS];
  ready_push_t                 ready      [      NUM_SEGS];
  logic        [NUM_PORTS-1:0] plane_req  [    NUM_PLANES];
  logic        [ NCELLS_W-1:0] plane_cells[    NUM_PLANES] [  NUM_PORTS];
  logic        [   PORT_W-1:0] grant_dst  [    NUM_PLANES];
  cell_t                       plane_cell [    NUM_PLANES];

  // Flatten the array ports
  for (genvar w = 0; w < CELLS_PER_BEAT; w++) begin : g_cell
    assign rx_cell[w] = rx_cell_t'(i_cell[w*CELL_IN_W+:CELL_IN_W]);
  end
  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_seg
    assign desc[s]               = rx_desc_t'(i_desc[s*DESC_W+:DESC_W]);
    assign ready[s]              = ready_push_t'(i_ready[s*READY_W+:READY_W]);
    assign o_enq[s*ENQ_W+:ENQ_W] = enq[s];
  end
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
      assign o_credit_ret[(v*NUM_CLASSES+c)*CREDIT_W+:CREDIT_W] = credit_ret[v][c];
    end
  end
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane
    assign o_plane_req[k*NUM_PORTS+:NUM_PORTS]    = plane_req[k];
    assign grant_dst[k]                           = i_plane_grant_dst[k*PORT_W+:PORT_W];
    assign o_plane_cell[k*CELL_OUT_W+:CELL_OUT_W] = plane_cell[k];
    for (genvar e = 0; e < NUM_PORTS; e++) begin : g_egress
      assign o_plane_req_cells[(k*NUM_PORTS+e)*NCELLS_W+:NCELLS_W] = plane_cells[k][e];
    end
  end

  // Probes for the placement tests: write addresses and free cells
  logic [CELLS_PER_BEAT*IBUF_ADDR_W-1:0] probe_wr_addr;
  logic [                          10:0] probe_free_cells;

  for (genvar w = 0; w < CELLS_PER_BEAT; w++) begin : g_probe
    assign probe_wr_addr[w*IBUF_ADDR_W+:IBUF_ADDR_W] = u_dut.wr_addr[w];
  end
  assign probe_free_cells = 11'(u_dut.u_cells.total_free_r);

  ins_ibuf #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_port_id         (i_port_id),
      .i_cell            (rx_cell),
      .i_desc            (desc),
      .o_credit_ret      (credit_ret),
      .o_enq             (enq),
      .i_ready           (ready),
      .o_plane_req       (plane_req),
      .o_plane_req_cells (plane_cells),
      .i_plane_grant     (i_plane_grant),
      .i_plane_grant_dst (grant_dst),
      .o_plane_cell      (plane_cell),
      .i_plane_cell_ready(i_plane_cell_ready),
      .o_plane_empty     (o_plane_empty),
      .o_local_p         (o_local_p),
      .o_local_np        (o_local_np),
      .i_local_p_pop     (i_local_p_pop),
      .i_local_np_pop    (i_local_np_pop)
  );

endmodule
