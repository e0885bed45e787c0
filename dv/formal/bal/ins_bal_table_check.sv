// Balancer table checks for the simulator
module ins_bal_table_check
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS  = MAX_PORTS,
    parameter  int NUM_PLANES = MAX_PLANES,
    localparam int FILL_W     = $clog2(NUM_PLANES + 1),
    localparam int SEL_W      = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic     [   NUM_VCS-1:0] i_adaptive,
    input logic     [NUM_PLANES-1:0] i_accept,
    input logic     [ NUM_PORTS-1:0] i_congested[NUM_PLANES],
    input bal_req_t                  i_req      [ NUM_PORTS] [  NUM_SEGS],
    input bal_rsp_t                  i_choice   [ NUM_PORTS] [  NUM_SEGS],
    input bal_rsp_t                  i_rsp      [ NUM_PORTS] [  NUM_SEGS],
    input logic                      i_clear,
    input logic                      i_wr_valid,
    input logic     [  BUCKET_W-1:0] i_wr_bucket,
    input logic     [   PLANE_W-1:0] i_wr_plane,
    input logic     [    FILL_W-1:0] i_fill     [NUM_BUCKETS],
    input logic     [   PLANE_W-1:0] i_entry    [NUM_BUCKETS] [NUM_PLANES],
    input logic     [   PLANE_W-1:0] i_ptr      [NUM_BUCKETS]
);

  // Check every row against the rules
  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : g_row
    ins_bal_row_check #(
        .NUM_PORTS (NUM_PORTS),
        .NUM_PLANES(NUM_PLANES)
    ) u_row (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_row      (BUCKET_W'(b)),
        .i_adaptive (i_adaptive),
        .i_accept   (i_accept),
        .i_congested(i_congested),
        .i_req      (i_req),
        .i_choice   (i_choice),
        .i_clear    (i_clear),
        .i_wr_valid (i_wr_valid),
        .i_wr_bucket(i_wr_bucket),
        .i_wr_plane (i_wr_plane),
        .i_fill     (i_fill[b]),
        .i_entry    (i_entry[b]),
        .i_ptr      (i_ptr[b])
    );
  end

  // Answers leave two cycles after the request, on planes that accepted when chosen
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar l = 0; l < NUM_SEGS; l++) begin : g_lane
      a_answer_latency :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_req[p][l].valid |=> i_rsp[p][l].valid && i_rsp[p][l].plane == $past(i_choice[p][l].plane));
      a_answer_accepted :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_req[p][l].valid |-> i_accept[i_choice[p][l].plane[SEL_W-1:0]]);
    end
  end

endmodule
