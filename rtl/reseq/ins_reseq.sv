// Egress reorder buffer
module ins_reseq
  import ins_pkg::*;
#(
  parameter int NUM_PORTS  = MAX_PORTS,
  parameter int NUM_PLANES = MAX_PLANES
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic [PORT_W-1:0]    i_port_id,

  // Reservations from every ingress
  input  resv_req_t            i_resv_req [NUM_PORTS],
  output resv_rsp_t            o_resv_rsp [NUM_PORTS],

  // Cells from the planes
  input  cell_t                i_cell     [NUM_PLANES],

  // Release to ins_tx
  input  logic [DEPTH_W-1:0]   i_tx_room  [NUM_VCS][NUM_CLASSES],
  output cell_t                o_tx_cell  [CELLS_PER_BEAT],

  // Congestion inputs
  output logic [DEPTH_W-1:0]   o_depth    [NUM_VCS],
  output cong_sample_t         o_sample
);

endmodule
