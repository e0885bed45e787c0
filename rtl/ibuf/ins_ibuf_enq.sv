// Enqueue, broadcast fan-out and tags
module ins_ibuf_enq
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS     = MAX_PORTS,
    parameter  int NUM_PLANES    = MAX_PLANES,
    parameter  int PENDING_DEPTH = 256,
    localparam int ADDR_W        = IBUF_ADDR_W,
    localparam int TAGS          = IBUF_TAGS,
    localparam int COPIES_W      = $clog2(MAX_PORTS + 1)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [PORT_W-1:0] i_port_id,

    // Paired forward and broadcast TLPs with their cells, lane 0 first
    input logic     [                NUM_SEGS-1:0]             i_valid,
    input rx_desc_t                                            i_desc [NUM_SEGS],
    input logic     [MAX_TLP_CELLS-1:0][ADDR_W-1:0]            i_cells[NUM_SEGS],

    // Enqueue to ins_seq
    output voq_desc_t o_enq[NUM_SEGS],

    // Descriptor writes, the two of a cycle to tags of different parity
    output logic       [  NUM_SEGS-1:0] o_desc_we,
    output logic       [DESC_TAG_W-1:0] o_desc_tag[NUM_SEGS],
    output ibuf_desc_t                  o_desc    [NUM_SEGS],

    // Copy count of a broadcast TLP, and the slots still counting
    output logic                        o_copies_we,
    output logic [     IBUF_SLOT_W-1:0] o_copies_slot,
    output logic [        COPIES_W-1:0] o_copies,
    input  logic [IBUF_BCAST_SLOTS-1:0] i_slot_busy,

    // Tags released after their last cell was read
    input logic [NUM_PLANES-1:0] i_tag_free,
    input logic [DESC_TAG_W-1:0] i_tag_free_tag[NUM_PLANES]
);

  localparam int GROUP = NUM_BUCKETS / NUM_PORTS;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int PORT_SEL_W = $clog2(NUM_PORTS);
  localparam int PEND_CNT_W = 4;
  localparam int PEND_TOTAL_W = $clog2(PENDING_DEPTH + 9);

  // The broadcast flag and mask lead, because the queue keeps them in head registers
  typedef struct packed {
    logic                   bcast;
    logic [MAX_PORTS-1:0]   dest_mask;
    logic [PORT_W-1:0]      egress;
    logic [VC_W-1:0]        vc;
    tlp_class_e             cls;
    logic                   ro;
    logic                   ido;
    logic [RID_HASH_W-1:0]  rid_hash;
    logic [BUCKET_W-1:0]    bucket;
    logic [NCELLS_W-1:0]    ncells;
    logic [TLP_DW_W-1:0]    dwords;
    logic [TLP_DCRED_W-1:0] dcred;
    logic [MAX_TLP_CELLS-1:0][ADDR_W-1:0] cells;
  } pending_t;

  localparam int PEND_W = $bits(pending_t);
  localparam int CTL_W = 1 + MAX_PORTS;

  // Pending TLPs in arrival order
  logic      [           1:0] pend_push;
  logic      [    PEND_W-1:0] pend_in             [       2];
  logic      [    PEND_W-1:0] pend_out            [       2];
  logic      [           1:0] pend_pop_count;
  logic      [PEND_CNT_W-1:0] pend_count;
  pending_t                   head                [       2];
  logic      [     CTL_W-1:0] head_ctl            [       2];
  logic      [           1:0] head_bcast;
  logic      [ MAX_PORTS-1:0] head_mask;

  // Fan-out of the head broadcast
  logic                       fan_active_r;
  logic                       fan_active_nxt;
  logic      [ MAX_PORTS-1:0] fan_mask_r;
  logic      [ MAX_PORTS-1:0] fan_mask_nxt;
  logic      [ MAX_PORTS-1:0] fan_mask;
  logic      [ MAX_PORTS-1:0] fan_pick;
  logic      [    PORT_W-1:0] fan_dest;
  logic      [IBUF_SLOT_W-1:0] fan_slot_r;
  logic [IBUF_BCAST_SLOTS-1:0] slot_free;
  logic      [IBUF_SLOT_W-1:0] slot_pick;
  logic [PEND_TOTAL_W-1:0] pend_total;

  // Tag free list
  logic      [      TAGS-1:0] tag_free_r;
  logic      [      TAGS-1:0] tag_free_nxt;
  logic      [DESC_TAG_W-1:0] tag_low;
  logic      [DESC_TAG_W-1:0] tag_high;
  logic                       tag_any;
  logic                       tag_two;
  logic      [DESC_TAG_W-1:0] cand_low_r;
  logic      [DESC_TAG_W-1:0] cand_low_nxt;
  logic      [DESC_TAG_W-1:0] cand_high_r;
  logic      [DESC_TAG_W-1:0] cand_high_nxt;
  logic                       cand_low_valid_r;
  logic                       cand_low_valid_nxt;
  logic                       cand_high_valid_r;
  logic                       cand_high_valid_nxt;

  // Enqueue decisions
  logic      [  NUM_SEGS-1:0] take;
  voq_desc_t                  enq_nxt             [NUM_SEGS];
  voq_desc_t                  enq_r               [NUM_SEGS];

  // Queue forwarded and broadcast TLPs
  always_comb begin
    for (int p = 0; p < NUM_SEGS; p++) begin
      pending_t entry;
      entry.bcast     = (i_desc[p].action == ACT_BCAST);
      entry.egress    = i_desc[p].egress;
      entry.dest_mask = i_desc[p].dest_mask;
      entry.vc        = i_desc[p].vc;
      entry.cls       = i_desc[p].cls;
      entry.ro        = i_desc[p].ro;
      entry.ido       = i_desc[p].ido;
      entry.rid_hash  = rid_hash(i_desc[p].rid);
      entry.bucket    = i_desc[p].bucket;
      entry.ncells    = i_desc[p].ncells;
      entry.dwords    = i_desc[p].dwords;
      entry.dcred     = i_desc[p].data_credits;
      entry.cells     = i_cells[p];
      pend_in[p]      = entry;
    end
  end

  assign pend_push = i_valid;

  ins_ibuf_rfifo #(
      .WIDTH(PEND_W),
      .DEPTH(PENDING_DEPTH),
      .CTL_W(CTL_W)
  ) u_pending (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (pend_push),
      .i_data     (pend_in),
      .i_pop_count(pend_pop_count),
      .o_data     (pend_out),
      .o_count    (pend_count),
      .o_total    (pend_total),
      .o_ctl      (head_ctl)
  );

  assign head[0]       = pending_t'(pend_out[0]);
  assign head[1]       = pending_t'(pend_out[1]);
  assign head_bcast[0] = head_ctl[0][CTL_W-1];
  assign head_bcast[1] = head_ctl[1][CTL_W-1];
  assign head_mask     = head_ctl[0][MAX_PORTS-1:0];

  // Find the lowest set bit with a tree of muxes, over a power-of-two span
  localparam int SPAN = 1 << (DESC_TAG_W - 1);

  function automatic logic [DESC_TAG_W-2:0] lowest_set(input logic [SPAN-1:0] vec);
    logic [    SPAN-1:0] any;
    logic [DESC_TAG_W-2:0] index[SPAN];
    any = vec;
    for (int i = 0; i < SPAN; i++) begin
      index[i] = '0;
    end
    for (int level = 0; level < DESC_TAG_W - 1; level++) begin
      for (int n = 0; n < (SPAN >> (level + 1)); n++) begin
        if (any[2*n]) begin
          index[n] = index[2*n];
        end else begin
          index[n]        = index[2*n+1];
          index[n][level] = 1'b1;
        end
        any[n] = any[2*n] | any[2*n+1];
      end
    end
    return index[0];
  endfunction

  // Pick an even and an odd candidate tag a cycle ahead, leaving out the current ones.
  // Tags freed this cycle are seen next cycle, which keeps the read path off the search.
  always_comb begin
    logic [SPAN-1:0] even_avail;
    logic [SPAN-1:0] odd_avail;
    even_avail = '0;
    odd_avail  = '0;
    for (int t = 0; t < TAGS / 2; t++) begin
      even_avail[t] = tag_free_r[2*t];
      odd_avail[t]  = tag_free_r[2*t+1];
    end
    if (cand_low_valid_r) begin
      even_avail[cand_low_r[DESC_TAG_W-1:1]] = 1'b0;
    end
    if (cand_high_valid_r) begin
      odd_avail[cand_high_r[DESC_TAG_W-1:1]] = 1'b0;
    end
    cand_low_nxt        = {lowest_set(even_avail), 1'b0};
    cand_high_nxt       = {lowest_set(odd_avail), 1'b1};
    cand_low_valid_nxt  = (even_avail != '0);
    cand_high_valid_nxt = (odd_avail != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_low_r        <= '0;
      cand_high_r       <= 1;
      cand_low_valid_r  <= 1'b0;
      cand_high_valid_r <= 1'b0;
    end else begin
      cand_low_r        <= cand_low_nxt;
      cand_high_r       <= cand_high_nxt;
      cand_low_valid_r  <= cand_low_valid_nxt;
      cand_high_valid_r <= cand_high_valid_nxt;
    end
  end

  // Lane 0 takes an even tag, or an odd one when no even tag is free, and lane 1 then waits.
  // The descriptor writes of a cycle thus always go to different banks.
  assign tag_low  = cand_low_valid_r ? cand_low_r : cand_high_r;
  assign tag_high = cand_high_r;
  assign tag_any  = cand_low_valid_r || cand_high_valid_r;
  assign tag_two  = cand_low_valid_r && cand_high_valid_r;

  // Lowest free broadcast slot
  always_comb begin
    slot_free = ~i_slot_busy;
    slot_pick = '0;
    for (int q = IBUF_BCAST_SLOTS - 1; q >= 0; q--) begin
      if (slot_free[q]) begin
        slot_pick = IBUF_SLOT_W'(q);
      end
    end
  end

  // Pick the next destination of a broadcast
  always_comb begin
    fan_mask = fan_active_r ? fan_mask_r : head_mask;
    fan_mask = fan_mask & MAX_PORTS'((64'(1) << NUM_PORTS) - 1);
    fan_pick = fan_mask & (~fan_mask + 1'b1);
    fan_dest = '0;
    for (int e = 0; e < NUM_PORTS; e++) begin
      if (fan_pick[e]) begin
        fan_dest = PORT_W'(unsigned'(e));
      end
    end
  end

  function automatic logic [BUCKET_W-1:0] copy_bucket(
      input logic [PORT_W-1:0] port, input logic [PORT_W-1:0] egress, input logic ido,
      input logic [RID_HASH_W-1:0] hash);
    logic [PORT_SEL_W-1:0] base;
    logic [GROUP_W-1:0]    h;
    base = PORT_SEL_W'(egress - port - 1'b1);
    h    = GROUP_W'(base);
    if (ido) begin
      h = h + GROUP_W'(hash);
    end
    return BUCKET_W'({port[PORT_SEL_W-1:0], h});
  endfunction

  // Enqueue up to two TLPs, one broadcast destination a cycle
  always_comb begin
    take           = '0;
    pend_pop_count = '0;
    fan_active_nxt = fan_active_r;
    fan_mask_nxt   = fan_mask_r;
    o_copies_we    = 1'b0;
    o_copies_slot  = fan_active_r ? fan_slot_r : slot_pick;
    o_copies       = COPIES_W'($countones(fan_mask));
    for (int p = 0; p < NUM_SEGS; p++) begin
      enq_nxt[p]          = '0;
      enq_nxt[p].egress   = head[p].egress;
      enq_nxt[p].vc       = head[p].vc;
      enq_nxt[p].cls      = head[p].cls;
      enq_nxt[p].ro       = head[p].ro;
      enq_nxt[p].ido      = head[p].ido;
      enq_nxt[p].rid_hash = head[p].rid_hash;
      enq_nxt[p].bucket   = head[p].bucket;
      enq_nxt[p].ncells   = head[p].ncells;
      enq_nxt[p].dwords   = head[p].dwords;
    end
    enq_nxt[0].tag = tag_low;
    enq_nxt[1].tag = tag_high;

    if ((pend_count != '0) && tag_any && (!head_bcast[0] || fan_active_r || (slot_free != '0))) begin
      take[0] = 1'b1;
      if (!head_bcast[0]) begin
        pend_pop_count = 2'd1;
      end else begin
        enq_nxt[0].egress = fan_dest;
        enq_nxt[0].bucket = copy_bucket(i_port_id, fan_dest, head[0].ido, head[0].rid_hash);
        o_copies_we       = !fan_active_r;
        if ((fan_mask & ~fan_pick) == '0) begin
          pend_pop_count = 2'd1;
          fan_active_nxt = 1'b0;
        end else begin
          fan_active_nxt = 1'b1;
          fan_mask_nxt   = fan_mask & ~fan_pick;
        end
      end
    end

    // A second forwarded TLP follows only a finished head
    if (take[0] && (pend_pop_count == 2'd1) && (int'(pend_count) >= 2) && !head_bcast[1] && tag_two) begin
      take[1]        = 1'b1;
      pend_pop_count = 2'd2;
    end

    // Keep idle lanes at zero
    for (int p = 0; p < NUM_SEGS; p++) begin
      if (!take[p]) begin
        enq_nxt[p] = '0;
      end
    end
    for (int p = 0; p < NUM_SEGS; p++) begin
      enq_nxt[p].valid = take[p];
    end
  end

  // Update the tag free list
  always_comb begin
    tag_free_nxt = tag_free_r;
    if (take[0]) begin
      tag_free_nxt[tag_low] = 1'b0;
    end
    if (take[1]) begin
      tag_free_nxt[tag_high] = 1'b0;
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      if (i_tag_free[k]) begin
        tag_free_nxt[i_tag_free_tag[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fan_active_r <= 1'b0;
      fan_slot_r   <= '0;
      fan_mask_r   <= '0;
      tag_free_r   <= '1;
      for (int p = 0; p < NUM_SEGS; p++) begin
        enq_r[p] <= '0;
      end
    end else begin
      fan_active_r <= fan_active_nxt;
      if (o_copies_we) begin
        fan_slot_r <= slot_pick;
      end
      fan_mask_r   <= fan_mask_nxt;
      tag_free_r   <= tag_free_nxt;
      enq_r        <= enq_nxt;
    end
  end

  assign o_enq = enq_r;

  // Record every new tag
  always_comb begin
    for (int p = 0; p < NUM_SEGS; p++) begin
      o_desc_we[p]     = take[p];
      o_desc_tag[p]    = (p == 0) ? tag_low : tag_high;
      o_desc[p].cells  = head[p].cells;
      o_desc[p].dcred  = head[p].dcred;
      o_desc[p].bcast  = head[p].bcast;
      o_desc[p].slot   = (p == 0) ? o_copies_slot : '0;
    end
  end

`ifndef SYNTHESIS
  a_pending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(pend_total) + int'(i_valid[0]) + int'(i_valid[1]) <= PENDING_DEPTH);
  // The tag space covers every TLP that credits admit and every broadcast copy
  a_tag_for_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((pend_count != '0) && (!head_bcast[0] || fan_active_r || (slot_free != '0))) |-> tag_any);
  a_tag_low_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take[0] |-> tag_free_r[tag_low]);
  a_tag_high_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take[1] |-> tag_free_r[tag_high]);
  a_bcast_has_destination :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take[0] && head[0].bcast) |-> (fan_mask != '0));
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_tag_checks
    a_tag_free_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tag_free[k] |-> !tag_free_r[i_tag_free_tag[k]]);
  end
`endif

endmodule
