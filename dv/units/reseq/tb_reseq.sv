// Reorder buffer harness with flat ports
module tb_reseq
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int PORT_ID    = NUM_PORTS - 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic [       NUM_PORTS*$bits(resv_req_t)-1:0] resv_req,
    output logic [       NUM_PORTS*$bits(resv_rsp_t)-1:0] resv_rsp,
    input  logic [          NUM_PLANES*$bits(cell_t)-1:0] cells,
    input  logic [       NUM_VCS*NUM_CLASSES*DEPTH_W-1:0] tx_room,
    output logic [      CELLS_PER_BEAT*$bits(cell_t)-1:0] tx_cells,
    input  logic                                          tx_ready,
    output logic [                        NUM_PLANES-1:0] plane_credit,
    output logic [                        NUM_PLANES-1:0] write_wait,
    output logic [                    CELLS_PER_BEAT-1:0] read_lost,
    output logic [                                   9:0] free_cells,
    output logic [                        NUM_PLANES-1:0] cell_written,
    output logic [    NUM_PLANES*$clog2(RESEQ_CELLS)-1:0] cell_written_addr,
    output logic [                    CELLS_PER_BEAT-1:0] cell_freed,
    output logic [CELLS_PER_BEAT*$clog2(RESEQ_CELLS)-1:0] cell_freed_addr,
    output logic [                   NUM_VCS*DEPTH_W-1:0] depth,
    output logic [              $bits(cong_sample_t)-1:0] sample
);

  localparam int REQ_W = $bits(resv_req_t);
  localparam int RSP_W = $bits(resv_rsp_t);
  localparam int CELL_T = $bits(cell_t);
  localparam int SLOT_W = $clog2(RESEQ_CELLS);

  resv_req_t                  req_in     [     NUM_PORTS];
  resv_rsp_t                  rsp_out    [     NUM_PORTS];
  cell_t                      cell_in    [    NUM_PLANES];
  logic         [DEPTH_W-1:0] room_in    [       NUM_VCS] [NUM_CLASSES];
  cell_t                      cell_out   [CELLS_PER_BEAT];
  logic         [DEPTH_W-1:0] depth_out  [       NUM_VCS];
  cong_sample_t               sample_out;

  // Unpack and pack the flat ports
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
    assign req_in[i]                = resv_req[i*REQ_W+:REQ_W];
    assign resv_rsp[i*RSP_W+:RSP_W] = rsp_out[i];
  end
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane
    assign cell_in[k] = cells[k*CELL_T+:CELL_T];
  end
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
      assign room_in[v][c] = tx_room[(v*NUM_CLASSES+c)*DEPTH_W+:DEPTH_W];
    end
    assign depth[v*DEPTH_W+:DEPTH_W] = depth_out[v];
  end
  for (genvar j = 0; j < CELLS_PER_BEAT; j++) begin : g_lane
    assign tx_cells[j*CELL_T+:CELL_T] = cell_out[j];
  end
  assign sample = sample_out;

  // Show writes that wait and reads that lose their bank to a write
  assign write_wait = u_dut.wr_valid & ~u_dut.wr_taken;
  assign read_lost = u_dut.rd_valid & ~u_dut.rd_grant;
  assign free_cells = u_dut.free_cells;

  // Show every cell written and freed, for the testbench's own cell accounting
  assign cell_written = u_dut.wr_taken;
  assign cell_freed = u_dut.free_valid;
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_written
    assign cell_written_addr[k*SLOT_W+:SLOT_W] = u_dut.wr_addr[k];
  end
  for (genvar j = 0; j < CELLS_PER_BEAT; j++) begin : g_freed
    assign cell_freed_addr[j*SLOT_W+:SLOT_W] = u_dut.free_addr[j];
  end

  ins_reseq #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_port_id      (PORT_W'(PORT_ID)),
      .i_resv_req     (req_in),
      .o_resv_rsp     (rsp_out),
      .i_cell         (cell_in),
      .i_tx_room      (room_in),
      .o_tx_cell      (cell_out),
      .i_tx_cell_ready(tx_ready),
      .o_plane_credit (plane_credit),
      .o_depth        (depth_out),
      .o_sample       (sample_out)
  );

endmodule
