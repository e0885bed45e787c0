// Ingress sequencing and reservation
module ins_seq
  import ins_pkg::*;
#(
  parameter int NUM_PORTS  = MAX_PORTS,
  parameter int NUM_PLANES = MAX_PLANES
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic [PORT_W-1:0]     i_port_id,

  // Enqueue from ins_ibuf
  input  voq_desc_t             i_enq      [NUM_SEGS],

  // Reservations with every egress
  output resv_req_t             o_resv_req [NUM_PORTS],
  input  resv_rsp_t             i_resv_rsp [NUM_PORTS],

  // Plane lookup
  output bal_req_t              o_bal_req  [NUM_SEGS],
  input  bal_rsp_t              i_bal_rsp  [NUM_SEGS],

  // Bound TLPs to the ready FIFOs
  output ready_push_t           o_ready    [NUM_SEGS],
  output logic [NUM_PLANES-1:0] o_bind_pending
);

endmodule
