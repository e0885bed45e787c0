// Plane test harness
module tb_plane
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS = MAX_PORTS,
    parameter  int GRANTS    = PLANE_GRANTS,
    localparam int CELL_BITS = $bits(cell_t)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_enable,
    input  logic [         NUM_PORTS*NUM_PORTS-1:0] i_req_flat,
    input  logic [NUM_PORTS*NUM_PORTS*NCELLS_W-1:0] i_req_cells_flat,
    input  logic [         NUM_PORTS*CELL_BITS-1:0] i_cell_flat,
    input  logic [                   NUM_PORTS-1:0] i_out_credit,
    output logic [                   NUM_PORTS-1:0] o_grant,
    output logic [            NUM_PORTS*PORT_W-1:0] o_grant_dst_flat,
    output logic [                   NUM_PORTS-1:0] o_cell_ready,
    output logic [         NUM_PORTS*CELL_BITS-1:0] o_cell_flat,
    output logic [            NUM_PORTS*WAIT_W-1:0] o_waiting_flat,
    output logic                                    o_idle
);

  logic  [NUM_PORTS-1:0] req      [NUM_PORTS];
  logic  [ NCELLS_W-1:0] req_cells[NUM_PORTS] [NUM_PORTS];
  cell_t                 cell_in  [NUM_PORTS];
  cell_t                 cell_out [NUM_PORTS];
  logic  [   PORT_W-1:0] grant_dst[NUM_PORTS];
  logic  [   WAIT_W-1:0] waiting  [NUM_PORTS];

  // Unpack and pack the port arrays
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
    assign req[i]                              = i_req_flat[i*NUM_PORTS+:NUM_PORTS];
    assign cell_in[i]                          = i_cell_flat[i*CELL_BITS+:CELL_BITS];
    assign o_cell_flat[i*CELL_BITS+:CELL_BITS] = cell_out[i];
    assign o_grant_dst_flat[i*PORT_W+:PORT_W]  = grant_dst[i];
    assign o_waiting_flat[i*WAIT_W+:WAIT_W]    = waiting[i];
    for (genvar e = 0; e < NUM_PORTS; e++) begin : g_dst
      assign req_cells[i][e] = i_req_cells_flat[(i*NUM_PORTS+e)*NCELLS_W+:NCELLS_W];
    end
  end

  ins_plane #(
      .NUM_PORTS(NUM_PORTS),
      .GRANTS   (GRANTS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_req       (req),
      .i_req_cells (req_cells),
      .o_grant     (o_grant),
      .o_grant_dst (grant_dst),
      .i_cell      (cell_in),
      .o_cell_ready(o_cell_ready),
      .o_cell      (cell_out),
      .i_out_credit(i_out_credit),
      .o_waiting   (waiting),
      .o_idle      (o_idle)
  );

endmodule
