// Ingress buffer
module ins_ibuf
  import ins_pkg::*;
#(
  parameter int NUM_PORTS  = MAX_PORTS,
  parameter int NUM_PLANES = MAX_PLANES
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic [PORT_W-1:0]           i_port_id,

  // From ins_rx
  input  rx_cell_t                    i_cell            [CELLS_PER_BEAT],
  input  rx_desc_t                    i_desc            [NUM_SEGS],
  output credit_ret_t                 o_credit_ret      [NUM_VCS][NUM_CLASSES],

  // Enqueue to ins_seq, ready TLPs back from it
  output voq_desc_t                   o_enq             [NUM_SEGS],
  input  ready_push_t                 i_ready           [NUM_SEGS],

  // Plane connections
  output logic [NUM_PORTS-1:0]        o_plane_req       [NUM_PLANES],
  output logic [NCELLS_W-1:0]         o_plane_req_cells [NUM_PLANES][NUM_PORTS],
  input  logic [NUM_PLANES-1:0]       i_plane_grant,
  input  logic [PORT_W-1:0]           i_plane_grant_dst [NUM_PLANES],
  output cell_t                       o_plane_cell      [NUM_PLANES],
  input  logic [NUM_PLANES-1:0]       i_plane_cell_ready,
  output logic [NUM_PLANES-1:0]       o_plane_empty,

  // Local queues read by ins_cfg
  output local_head_t                 o_local_p,
  output local_head_t                 o_local_np,
  input  logic                        i_local_p_pop,
  input  logic                        i_local_np_pop
);

endmodule
