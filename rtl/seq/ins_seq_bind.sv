// Plane binding of granted TLPs
module ins_seq_bind
  import ins_pkg::*;
#(
    parameter int NUM_PLANES = MAX_PLANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fields of every enqueued TLP, by tag, one copy per enqueue lane
    input logic      [  NUM_SEGS-1:0] i_info_we,
    input logic      [DESC_TAG_W-1:0] i_info_tag[NUM_SEGS],
    input seq_info_t                  i_info    [NUM_SEGS],

    // Granted TLPs, lane 0 first, with the copy that holds their fields
    input logic        [NUM_SEGS-1:0] i_push,
    input logic        [NUM_SEGS-1:0] i_copy,
    input ready_push_t                i_tlp [NUM_SEGS],

    // Plane lookup
    output bal_req_t o_bal_req[NUM_SEGS],
    input  bal_rsp_t i_bal_rsp[NUM_SEGS],

    // Ready FIFO pushes, in the cycle of the lookup answer
    output ready_push_t                  o_ready       [NUM_SEGS],
    output logic        [NUM_PLANES-1:0] o_bind_pending
);

  localparam int INFO_W = $bits(seq_info_t);
  localparam int STAGES = BAL_LATENCY + 1;

  logic        [    INFO_W-1:0] info_wdata[NUM_SEGS];
  logic        [    INFO_W-1:0] info_rdata[NUM_SEGS];
  seq_info_t                    info_rd   [NUM_SEGS];
  logic        [DESC_TAG_W-1:0] info_raddr[NUM_SEGS];
  ready_push_t                  grant_r   [NUM_SEGS];
  ready_push_t                  bound     [NUM_SEGS];
  ready_push_t                  stage_r   [  STAGES] [NUM_SEGS];

  // Keep the fields of every tag
  always_comb begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      info_wdata[l] = i_info[l];
      info_rd[l]    = seq_info_t'(info_rdata[l]);
      info_raddr[l] = i_tlp[l].tag;
    end
  end

  ins_seq_table #(
      .WIDTH    (INFO_W),
      .NUM_READS(NUM_SEGS),
      .TAG_W    (DESC_TAG_W)
  ) u_info (
      .i_clk  (i_clk),
      .i_we   (i_info_we),
      .i_waddr(i_info_tag),
      .i_wdata(info_wdata),
      .i_re   (i_push),
      .i_rcopy(i_copy),
      .i_raddr(info_raddr),
      .o_rdata(info_rdata)
  );

  // Hold the grants while their fields are read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        grant_r[l].valid <= 1'b0;
      end
    end else begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        grant_r[l]       <= i_tlp[l];
        grant_r[l].valid <= i_push[l];
      end
    end
  end

  // Complete the metadata, keeping the restamped barrier of NP and CPL
  always_comb begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      bound[l]             = grant_r[l];
      bound[l].meta.ro     = info_rd[l].ro;
      bound[l].meta.ido    = info_rd[l].ido;
      bound[l].meta.dwords = info_rd[l].dwords;
      if (grant_r[l].meta.cls == CLS_P || (grant_r[l].meta.cls == CLS_CPL && info_rd[l].ro)) begin
        bound[l].meta.barrier = info_rd[l].barrier;
      end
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
      for (int l = 0; l < NUM_SEGS; l++) begin
        o_bal_req[l].valid <= 1'b0;
      end
    end else begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        stage_r[0][l]       <= bound[l];
        o_bal_req[l].valid  <= grant_r[l].valid;
        o_bal_req[l].bucket <= info_rd[l].bucket;
        o_bal_req[l].egress <= grant_r[l].meta.dst;
        o_bal_req[l].vc     <= grant_r[l].meta.vc;
      end
      for (int s = 1; s < STAGES; s++) begin
        stage_r[s] <= stage_r[s-1];
      end
    end
  end

  // Push with the answered plane
  always_comb begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      o_ready[l]       = stage_r[STAGES-1][l];
      o_ready[l].plane = i_bal_rsp[l].plane;
    end
  end

  // Report planes named by answers, which are pushed in the same cycle
  always_comb begin
    o_bind_pending = '0;
    for (int l = 0; l < NUM_SEGS; l++) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (i_bal_rsp[l].valid && i_bal_rsp[l].plane == PLANE_W'(unsigned'(k))) begin
          o_bind_pending[k] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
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
