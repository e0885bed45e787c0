// Cell crossbar plane
module ins_plane
  import ins_pkg::*;
#(
  parameter int NUM_PORTS = MAX_PORTS
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_enable,

  // Requests and grants per ingress
  input  logic [NUM_PORTS-1:0]  i_req       [NUM_PORTS],
  input  logic [NCELLS_W-1:0]   i_req_cells [NUM_PORTS][NUM_PORTS],
  output logic [NUM_PORTS-1:0]  o_grant,
  output logic [PORT_W-1:0]     o_grant_dst [NUM_PORTS],

  // Cells in per ingress, out per egress
  input  cell_t                 i_cell      [NUM_PORTS],
  output logic [NUM_PORTS-1:0]  o_cell_ready,
  output cell_t                 o_cell      [NUM_PORTS],

  // Status
  output logic [WAIT_W-1:0]     o_waiting   [NUM_PORTS],
  output logic                  o_idle
);

endmodule
