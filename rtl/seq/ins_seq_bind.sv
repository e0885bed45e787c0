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

    // Field reads a cycle before the answers, and the granted TLPs of each lane
    input logic        [NUM_SEGS-1:0] i_info_re,
    input seq_ptr_t                   i_info_ptr[NUM_SEGS],
    input ready_push_t                i_tlp     [NUM_SEGS],

    // Plane lookup
    output bal_req_t o_bal_req[NUM_SEGS],
    input  bal_rsp_t i_bal_rsp[NUM_SEGS],

    // Ready FIFO pushes, in the cycle of the lookup answer
    output ready_push_t                  o_ready       [NUM_SEGS],
    output logic        [NUM_PLANES-1:0] o_bind_pending
);

  localparam int INFO_W = $bits(seq_info_t);
  localparam int INFO_RAM_W = (INFO_W < 47) ? 47 : INFO_W;
  localparam int STAGES = BAL_LATENCY + 1;

  logic        [    INFO_W-1:0] info_wdata [NUM_SEGS];
  logic        [    INFO_W-1:0] info_rdata [NUM_SEGS];
  seq_info_t                    info_rd    [NUM_SEGS];
  logic        [DESC_TAG_W-1:0] info_raddr [NUM_SEGS];
  ready_push_t                  grant      [NUM_SEGS];
  seq_info_t                    grant_info [NUM_SEGS];
  ready_push_t                  bound      [NUM_SEGS];
  ready_push_t                  stage_r    [  STAGES] [NUM_SEGS];

  // Keep the fields of every tag
  always_comb begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      info_wdata[l] = i_info[l];
      info_rd[l]    = seq_info_t'(info_rdata[l]);
      info_raddr[l] = i_info_ptr[l].tag;
    end
  end

  // The two enqueues of a cycle carry tags of different parity, so their writes never meet on
  // a bank and none is held. A copy per bind lane serves two binds a cycle.
  logic       info_none_slot [2];
  logic [DESC_TAG_W-1:0] info_none_addr [2];

  assign info_none_slot = '{default: 1'b0};
  assign info_none_addr = '{default: '0};

  ins_seq_table #(
      .WIDTH     (INFO_W),
      .RAM_W     (INFO_RAM_W),
      .TAGS      (IBUF_TAGS),
      .TAG_W     (DESC_TAG_W),
      .COPIES    (NUM_SEGS)
  ) u_info (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we       (i_info_we),
      .i_waddr    (i_info_tag),
      .i_wdata    (info_wdata),
      .i_wturn    (2'b00),
      .i_wslot    (info_none_slot),
      .i_wbank    (2'b00),
      .i_drop     (2'b00),
      .i_drop_slot(info_none_slot),
      .i_drop_addr(info_none_addr),
      .i_re       (i_info_re),
      .i_raddr    (info_raddr),
      .i_rslot    (info_none_slot),
      .o_rdata    (info_rdata)
  );

  // Move a lone grant of lane 1 to lane 0, so that lookups and pushes fill lane 0 first
  always_comb begin
    grant      = i_tlp;
    grant_info = info_rd;
    if (!i_tlp[0].valid) begin
      grant[0]       = i_tlp[1];
      grant_info[0]  = info_rd[1];
      grant[1].valid = 1'b0;
    end
  end

  // Complete the metadata, keeping the restamped barrier of NP and CPL
  always_comb begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      bound[l]             = grant[l];
      bound[l].meta.ro     = grant_info[l].ro;
      bound[l].meta.ido    = grant_info[l].ido;
      bound[l].meta.dwords = grant_info[l].dwords;
      if (grant[l].meta.cls == CLS_P || (grant[l].meta.cls == CLS_CPL && grant_info[l].ro)) begin
        bound[l].meta.barrier = grant_info[l].barrier;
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
        o_bal_req[l].valid  <= grant[l].valid;
        o_bal_req[l].bucket <= grant_info[l].bucket;
        o_bal_req[l].egress <= grant[l].meta.dst;
        o_bal_req[l].vc     <= grant[l].meta.vc;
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
  a_fields_never_meet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_info_we[0] && i_info_we[1]) |-> (i_info_tag[0][0] != i_info_tag[1][0]));
  a_in_order_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_bal_req[1].valid && !o_bal_req[0].valid));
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
