// Reservation accounting proof harness
module fv_resv
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int RETURNS   = CELLS_PER_BEAT
) (
    input logic i_clk,

    // Free choices of the environment
    input resv_req_t                i_req      [NUM_PORTS],
    input logic       [  SEQ_W-1:0] i_next_seq [NUM_PORTS][NUM_VCS][NUM_CLASSES],
    input logic       [RETURNS-1:0] i_ret_valid,
    input cell_meta_t               i_ret_meta [  RETURNS],
    input logic       [        1:0] i_rel_valid,
    input cell_meta_t               i_rel_meta [        2]
);

  // Reset in the first two cycles
  logic [1:0] reset_count_r = '0;
  logic       rst_n;
  assign rst_n = reset_count_r[1];
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      reset_count_r <= reset_count_r + 1'b1;
    end
  end

  resv_rsp_t             rsp       [NUM_PORTS];
  logic      [SEQ_W-1:0] next_grant[NUM_PORTS] [NUM_VCS][NUM_CLASSES];

  ins_reseq_resv #(
      .NUM_PORTS(NUM_PORTS),
      .SHARED_CELLS(RESEQ_CELLS - NUM_PORTS * RESEQ_FLOOR < RESEQ_SHARED ?
                    RESEQ_CELLS - NUM_PORTS * RESEQ_FLOOR : RESEQ_SHARED),
      .RETURNS(RETURNS),
      .RELEASES(2)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_resv_req  (i_req),
      .o_resv_rsp  (rsp),
      .i_next_seq  (i_next_seq),
      .i_ret_valid (i_ret_valid),
      .i_ret_meta  (i_ret_meta),
      .o_next_grant(next_grant),
      .i_rel_valid (i_rel_valid),
      .i_rel_meta  (i_rel_meta)
  );

  // Requests and returns name a real class and at most the largest TLP. That the buffer
  // returns only cells it holds is assumed inside the unit, where the counts are.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      assume (i_req[i].cls != 2'd3);
      assume (i_req[i].ncells != '0 && i_req[i].ncells <= NCELLS_W'(MAX_TLP_CELLS));
    end
    for (int r = 0; r < RETURNS; r++) begin
      assume (i_ret_meta[r].cls != 2'd3);
      assume (i_ret_meta[r].ncells != '0 && i_ret_meta[r].ncells <= NCELLS_W'(MAX_TLP_CELLS));
      assume (i_ret_meta[r].src < PORT_W'(NUM_PORTS));
    end
    for (int r = 0; r < 2; r++) begin
      assume (i_rel_meta[r].cls != 2'd3);
      assume (i_rel_meta[r].src < PORT_W'(NUM_PORTS));
    end
  end

endmodule
