// Output class queue
module ins_tx_queue
  import ins_pkg::*;
  import ins_tx_pkg::*;
#(
    parameter int  RING_DEPTH = 128,
    parameter int  DESC_DEPTH = 32,
    parameter bit  ORDERED    = 1'b0,
    parameter bit  RO_EXEMPT  = 1'b0,
    localparam int RING_PTR_W = $clog2(RING_DEPTH),
    localparam int RING_CNT_W = $clog2(RING_DEPTH + 1),
    localparam int DESC_PTR_W = $clog2(DESC_DEPTH),
    localparam int DESC_CNT_W = $clog2(DESC_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cell addresses and descriptors, by lane
    input logic     [CELLS_PER_BEAT-1:0] i_addr_push,
    input logic     [    TXQ_ADDR_W-1:0] i_addr     [CELLS_PER_BEAT],
    input logic     [CELLS_PER_BEAT-1:0] i_desc_push,
    input tx_desc_t                      i_desc     [CELLS_PER_BEAT],

    // Head TLP and its next cells
    output logic                      o_head_valid,
    output tx_desc_t                  o_head,
    output logic                      o_head_met,
    output logic                      o_head_stale,
    output logic                      o_second_valid,
    output tx_desc_t                  o_second,
    output logic                      o_second_met,
    input  logic     [           1:0] i_desc_pops,
    output logic     [TXQ_ADDR_W-1:0] o_head_addr   [CELLS_PER_BEAT],
    input  logic     [           2:0] i_addr_pop,

    // Posted TLPs of the VC that have left
    input logic [POST_TAG_W-1:0] i_posted_left,

    // Link state
    input logic                      i_link_fall,
    input logic [CELLS_PER_BEAT-1:0] i_desc_stale,

    output logic [DESC_CNT_W-1:0] o_desc_count
);

  logic     [TXQ_ADDR_W-1:0] ring_r         [RING_DEPTH];
  logic     [RING_PTR_W-1:0] ring_wr_r;
  logic     [RING_PTR_W-1:0] ring_rd_r;
  logic     [RING_CNT_W-1:0] ring_count_r;
  logic     [           2:0] ring_pushes;

  tx_desc_t                  desc_r         [DESC_DEPTH];
  logic     [DESC_PTR_W-1:0] desc_wr_r;
  logic     [DESC_PTR_W-1:0] desc_rd_r;
  logic     [DESC_CNT_W-1:0] desc_count_r;
  logic     [DESC_CNT_W-1:0] desc_count_nxt;
  logic     [           2:0] desc_pushes;
  logic     [           2:0] stale_pushes;

  logic     [DESC_CNT_W-1:0] met_count_r;
  logic     [DESC_CNT_W-1:0] met_count_nxt;
  logic     [DESC_CNT_W-1:0] stale_r;
  logic     [DESC_CNT_W-1:0] stale_nxt;
  logic     [DESC_PTR_W-1:0] walk_ptr;
  // Only the tag and the RO bit of the walked entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  tx_desc_t                  walk_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [POST_TAG_W-1:0] walk_gap;
  logic                      walk_met;

  // Count pushes ahead of each lane
  function automatic logic [2:0] ones_below(input logic [CELLS_PER_BEAT-1:0] vec, input int lane);
    logic [2:0] total;
    total = '0;
    for (int l = 0; l < lane; l++) begin
      total = total + 3'(vec[l]);
    end
    return total;
  endfunction

  assign ring_pushes = ones_below(i_addr_push, CELLS_PER_BEAT);
  assign desc_pushes = ones_below(i_desc_push, CELLS_PER_BEAT);
  assign stale_pushes = ones_below(i_desc_push & i_desc_stale, CELLS_PER_BEAT);

  // Append addresses in lane order
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < CELLS_PER_BEAT; l++) begin
      if (i_addr_push[l]) begin
        ring_r[ring_wr_r+RING_PTR_W'(ones_below(i_addr_push, l))] <= i_addr[l];
      end
    end
  end

  // Append descriptors in lane order
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < CELLS_PER_BEAT; l++) begin
      if (i_desc_push[l]) begin
        desc_r[desc_wr_r+DESC_PTR_W'(ones_below(i_desc_push, l))] <= i_desc[l];
      end
    end
  end

  // Present the head
  for (genvar c = 0; c < CELLS_PER_BEAT; c++) begin : g_head_addr
    assign o_head_addr[c] = ring_r[ring_rd_r+RING_PTR_W'(unsigned'(c))];
  end

  assign o_head_valid = (desc_count_r != '0);
  assign o_head = desc_r[desc_rd_r];
  assign o_second_valid = (desc_count_r > DESC_CNT_W'(1'b1));
  assign o_second = desc_r[desc_rd_r+1'b1];
  assign o_head_stale = (stale_r != '0);
  assign o_desc_count = desc_count_r;

  // Walk the queue marking TLPs whose earlier posted TLPs have left
  // Keep the walk position as a register, equal to the head plus the marked count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_ptr <= '0;
    end else if (DESC_CNT_W'(i_desc_pops) > met_count_r) begin
      walk_ptr <= desc_rd_r + DESC_PTR_W'(i_desc_pops);
    end else begin
      walk_ptr <= walk_ptr + DESC_PTR_W'(walk_met);
    end
  end

  assign walk_desc = desc_r[walk_ptr];
  assign walk_gap = i_posted_left - walk_desc.posted_tag;
  assign walk_met  = (met_count_r < desc_count_r) &&
                     ((RO_EXEMPT && walk_desc.ro) || !walk_gap[POST_TAG_W-1]);

  always_comb begin
    if (!ORDERED) begin
      met_count_nxt = '0;
    end else if (DESC_CNT_W'(i_desc_pops) > met_count_r) begin
      met_count_nxt = '0;
    end else begin
      met_count_nxt = met_count_r - DESC_CNT_W'(i_desc_pops) + DESC_CNT_W'(walk_met);
    end
  end

  assign o_head_met = !ORDERED || (met_count_r != '0);
  assign o_second_met = !ORDERED || (met_count_r > DESC_CNT_W'(1'b1));

  // Mark everything queued at a link fall, and every stale arrival, for discard
  assign desc_count_nxt = desc_count_r + DESC_CNT_W'(desc_pushes) - DESC_CNT_W'(i_desc_pops);

  always_comb begin
    stale_nxt = stale_r;
    if (DESC_CNT_W'(i_desc_pops) > stale_r) begin
      stale_nxt = '0;
    end else begin
      stale_nxt = stale_r - DESC_CNT_W'(i_desc_pops);
    end
    stale_nxt = stale_nxt + DESC_CNT_W'(stale_pushes);
    if (i_link_fall) begin
      stale_nxt = desc_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_wr_r    <= '0;
      ring_rd_r    <= '0;
      ring_count_r <= '0;
      desc_wr_r    <= '0;
      desc_rd_r    <= '0;
      desc_count_r <= '0;
      met_count_r  <= '0;
      stale_r      <= '0;
    end else begin
      ring_wr_r    <= ring_wr_r + RING_PTR_W'(ring_pushes);
      ring_rd_r    <= ring_rd_r + RING_PTR_W'(i_addr_pop);
      ring_count_r <= ring_count_r + RING_CNT_W'(ring_pushes) - RING_CNT_W'(i_addr_pop);
      desc_wr_r    <= desc_wr_r + DESC_PTR_W'(desc_pushes);
      desc_rd_r    <= desc_rd_r + DESC_PTR_W'(i_desc_pops);
      desc_count_r <= desc_count_nxt;
      met_count_r  <= met_count_nxt;
      stale_r      <= stale_nxt;
    end
  end

`ifndef SYNTHESIS
  a_ring_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(ring_count_r) + 32'(ring_pushes)) <= RING_DEPTH);
  a_ring_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_addr_pop) <= 32'(ring_count_r));
  a_desc_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(desc_count_r) + 32'(desc_pushes)) <= DESC_DEPTH);
  a_desc_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_desc_pops) <= 32'(desc_count_r));
  a_met_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) met_count_r <= desc_count_r);
  a_walk_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ORDERED || (walk_ptr == desc_rd_r + DESC_PTR_W'(met_count_r)));
  a_stale_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r <= desc_count_r);
`endif

endmodule
