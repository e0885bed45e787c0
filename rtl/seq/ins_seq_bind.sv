// Plane binding of granted TLPs
module ins_seq_bind
  import ins_pkg::*;
#(
    parameter int NUM_PLANES = MAX_PLANES,
    parameter int DEPTH      = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Granted TLPs in grant order, lane 0 first
    input logic        [NUM_SEGS-1:0] i_push,
    input ready_push_t                i_tlp   [NUM_SEGS],
    input logic        [BUCKET_W-1:0] i_bucket[NUM_SEGS],

    // Plane lookup
    output bal_req_t o_bal_req[NUM_SEGS],
    input  bal_rsp_t i_bal_rsp[NUM_SEGS],

    // Ready FIFO pushes
    output ready_push_t                  o_ready       [NUM_SEGS],
    output logic        [NUM_PLANES-1:0] o_bind_pending
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int STAGES = BAL_LATENCY + 1;

  ready_push_t                queue_r       [   DEPTH];
  logic        [BUCKET_W-1:0] queue_bucket_r[   DEPTH];
  logic        [   PTR_W-1:0] rd_ptr_r;
  logic        [   PTR_W-1:0] wr_ptr_r;
  logic        [   CNT_W-1:0] count_r;
  logic        [         1:0] pop_n;
  logic        [         1:0] push_n;
  logic                       overflow;

  ready_push_t                stage_r       [  STAGES] [NUM_SEGS];
  ready_push_t                ready_r       [NUM_SEGS];

  // Count pushes and pops
  assign push_n = 2'(i_push[0]) + 2'(i_push[1]);
  always_comb begin
    pop_n = 2'd0;
    if (count_r >= CNT_W'(unsigned'(2))) begin
      pop_n = 2'd2;
    end else if (count_r == CNT_W'(unsigned'(1))) begin
      pop_n = 2'd1;
    end
  end

  // Queue the granted TLPs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop_n);
      wr_ptr_r <= wr_ptr_r + PTR_W'(push_n);
      count_r  <= count_r + CNT_W'(push_n) - CNT_W'(pop_n);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push[0]) begin
      queue_r[wr_ptr_r]        <= i_tlp[0];
      queue_bucket_r[wr_ptr_r] <= i_bucket[0];
    end
    if (i_push[1]) begin
      queue_r[wr_ptr_r+PTR_W'(i_push[0])]        <= i_tlp[1];
      queue_bucket_r[wr_ptr_r+PTR_W'(i_push[0])] <= i_bucket[1];
    end
  end

  // Issue lookups and carry the TLPs beside them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        for (int l = 0; l < NUM_SEGS; l++) begin
          stage_r[s][l].valid <= 1'b0;
        end
      end
    end else begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        stage_r[0][l]       <= queue_r[rd_ptr_r+PTR_W'(unsigned'(l))];
        stage_r[0][l].valid <= (pop_n > 2'(unsigned'(l)));
      end
      for (int s = 1; s < STAGES; s++) begin
        stage_r[s] <= stage_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        o_bal_req[l].valid <= 1'b0;
      end
    end else begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        o_bal_req[l].valid  <= (pop_n > 2'(unsigned'(l)));
        o_bal_req[l].bucket <= queue_bucket_r[rd_ptr_r+PTR_W'(unsigned'(l))];
        o_bal_req[l].egress <= queue_r[rd_ptr_r+PTR_W'(unsigned'(l))].meta.dst;
        o_bal_req[l].vc     <= queue_r[rd_ptr_r+PTR_W'(unsigned'(l))].meta.vc;
      end
    end
  end

  // Push with the answered plane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        ready_r[l].valid <= 1'b0;
      end
    end else begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        ready_r[l]       <= stage_r[STAGES-1][l];
        ready_r[l].plane <= i_bal_rsp[l].plane;
      end
    end
  end

  assign o_ready = ready_r;

  // Report planes named by answers not yet pushed
  always_comb begin
    o_bind_pending = '0;
    for (int l = 0; l < NUM_SEGS; l++) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (i_bal_rsp[l].valid && i_bal_rsp[l].plane == PLANE_W'(unsigned'(k))) begin
          o_bind_pending[k] = 1'b1;
        end
        if (ready_r[l].valid && ready_r[l].plane == PLANE_W'(unsigned'(k))) begin
          o_bind_pending[k] = 1'b1;
        end
      end
    end
  end

  assign overflow = (count_r + CNT_W'(push_n) - CNT_W'(pop_n)) > CNT_W'(unsigned'(DEPTH));

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow);
  a_in_order_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push[1] && !i_push[0]));
  for (genvar l = 0; l < NUM_SEGS; l++) begin : g_check
    a_answer_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bal_rsp[l].valid == stage_r[STAGES-1][l].valid);
    a_answer_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bal_rsp[l].valid |-> (int'(i_bal_rsp[l].plane) < NUM_PLANES));
  end
`endif

endmodule
