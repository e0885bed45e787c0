// Bucket profiler and greedy planner
module ins_bal_plan
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS  = MAX_PORTS,
    parameter  int NUM_PLANES = MAX_PLANES,
    localparam int GROUP      = NUM_BUCKETS / NUM_PORTS,
    localparam int H_W        = $clog2(GROUP),
    localparam int FILL_W     = $clog2(NUM_PLANES + 1)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic  [          15:0] i_window,
    input logic  [          15:0] i_window_ahead,
    input logic  [           7:0] i_tolerance,
    input logic  [           7:0] i_pair_limit,
    input logic  [NUM_PLANES-1:0] i_accept_nxt,
    input prof_t                  i_prof      [NUM_PORTS][NUM_SEGS],

    // Table writes, and the row of o_rd_bucket a cycle later
    output logic                o_clear,
    output logic                o_wr_valid,
    output logic [BUCKET_W-1:0] o_wr_bucket,
    output logic [ PLANE_W-1:0] o_wr_plane,
    output logic [BUCKET_W-1:0] o_rd_bucket,
    input  logic [  FILL_W-1:0] i_rd_fill,
    input  logic [ PLANE_W-1:0] i_rd_last
);

  localparam int COUNT_W = 24;
  localparam int LOW_W = TLP_BYTES_W + 1;
  localparam int HIGH_W = COUNT_W - LOW_W;
  localparam int HALF_W = COUNT_W / 2;
  localparam int PART_W = HALF_W + 8;
  localparam int SEL_W = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;
  localparam int TREE_LAT = 8;
  localparam int NODES = NUM_BUCKETS - 1;
  localparam int SETTLE_W = $clog2(TREE_LAT + 2);

  typedef struct packed {
    logic [COUNT_W-1:0]  share;
    logic [BUCKET_W-1:0] bucket;
  } node_t;

  logic  [        15:0] window_r;
  logic                 window_end;
  logic                 window_end_r;
  logic                 restart_r;
  logic  [        15:0] window_nxt;
  logic  [   LOW_W-1:0] low_r       [NUM_BUCKETS];
  logic                 carry_r     [NUM_BUCKETS];
  logic  [  HIGH_W-1:0] high_r      [NUM_BUCKETS];
  logic                 over_r      [NUM_BUCKETS];
  logic  [ COUNT_W-1:0] count       [NUM_BUCKETS];
  logic  [ COUNT_W-1:0] share_r     [NUM_BUCKETS];
  logic  [ COUNT_W-1:0] threshold_r;
  logic  [        15:0] product_low_r;
  logic  [        15:0] product_high_r;

  node_t                node_r      [      NODES];
  node_t                best_r;

  logic                 running_r;
  logic  [SETTLE_W-1:0] settle_r;
  logic  [         7:0] pairs_r;
  logic                 decide;
  logic                 attach;
  logic                 row_full;
  logic  [         2:0] accepting;
  logic  [ PLANE_W-1:0] next_plane;
  logic  [ COUNT_W-1:0] reduced;
  logic  [BUCKET_W-1:0] step_bucket_r;
  logic  [ COUNT_W-1:0] step_share_r;
  logic  [  PART_W-1:0] step_low_171_r;
  logic  [  PART_W-1:0] step_high_171_r;
  logic  [ COUNT_W-1:0] step_three_fourths_r;

  // Larger of two, the earlier one on a tie
  function automatic node_t larger(input node_t a, input node_t b);
    return (b.share > a.share) ? b : a;
  endfunction

  // Count profiler windows; a window of zero stops planning
  assign window_end = window_end_r;
  assign window_nxt = (!i_rst_n || window_end || i_window == '0) ? '0 : window_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r    <= '0;
      threshold_r    <= '0;
      product_low_r  <= '0;
      product_high_r <= '0;
    end else begin
      window_r    <= window_nxt;
      // Multiply in two halves over two cycles, since one 8 x 16 product does not fit
      product_low_r  <= 16'(i_tolerance) * 16'(i_window[7:0]);
      product_high_r <= 16'(i_tolerance) * 16'(i_window[15:8]);
      threshold_r    <= COUNT_W'(({product_high_r, 8'h00} + 24'(product_low_r)) >> 1);
    end
  end

  // Decide the window end a cycle ahead from the next count and the next window setting,
  // because the end fans out to every byte counter. Reset loads the first cycle's value.
  always_ff @(posedge i_clk) begin
    window_end_r <= (i_window_ahead != '0) && (window_nxt >= i_window_ahead - 1'b1);
    restart_r    <= (i_window_ahead == '0) ||
        ((i_window_ahead != '0) && (window_nxt >= i_window_ahead - 1'b1));
  end

  // Count bytes per bucket, restarting at each window end. The low bits take the bytes, and
  // their carry reaches the high bits a cycle later, because the input path has no time for
  // the whole count. The count is whole again, saturated, where the shares load.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        low_r[b]   <= '0;
        carry_r[b] <= 1'b0;
        high_r[b]  <= '0;
        over_r[b]  <= 1'b0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int h = 0; h < GROUP; h++) begin
          logic [ LOW_W:0] low;
          logic [HIGH_W:0] high;
          low = restart_r ? '0 : {1'b0, low_r[p*GROUP+h]};
          for (int l = 0; l < NUM_SEGS; l++) begin
            if (i_prof[p][l].valid && i_prof[p][l].bucket[H_W-1:0] == H_W'(h)) begin
              low = low + (LOW_W + 1)'(i_prof[p][l].bytes);
            end
          end
          high = {1'b0, high_r[p*GROUP+h]} + (HIGH_W + 1)'(carry_r[p*GROUP+h]);
          low_r[p*GROUP+h]   <= low[LOW_W-1:0];
          carry_r[p*GROUP+h] <= low[LOW_W];
          high_r[p*GROUP+h]  <= restart_r ? '0 : high[HIGH_W-1:0];
          over_r[p*GROUP+h]  <= !restart_r && (over_r[p*GROUP+h] || high[HIGH_W]);
        end
      end
    end
  end

  // Join the count parts, saturating
  always_comb begin
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      logic [HIGH_W:0] high;
      high = {1'b0, high_r[b]} + (HIGH_W + 1)'(carry_r[b]);
      count[b] = (over_r[b] || high[HIGH_W]) ? '1 : {high[HIGH_W-1:0], low_r[b]};
    end
  end

  // Find the largest share, one tree level per stage. Level l of the tree holds
  // NUM_BUCKETS >> (l + 1) nodes, stored after the nodes of the levels below it.
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_BUCKETS / 2; n++) begin
      node_r[n] <= larger(node_t'{share: share_r[2*n], bucket: BUCKET_W'(2 * n)},
                          node_t'{share: share_r[2*n+1], bucket: BUCKET_W'(2 * n + 1)});
    end
    for (int level = 1; level < TREE_LAT; level++) begin
      int below;
      int base;
      below = NUM_BUCKETS - (NUM_BUCKETS >> (level - 1));
      base  = NUM_BUCKETS - (NUM_BUCKETS >> level);
      for (int n = 0; n < (NUM_BUCKETS >> (level + 1)); n++) begin
        node_r[base+n] <= larger(node_r[below+2*n], node_r[below+2*n+1]);
      end
    end
  end

  assign best_r = node_r[NODES-1];

  // Next accepting plane after the row's last one
  always_comb begin
    accepting = '0;
    for (int k = 0; k < NUM_PLANES; k++) begin
      accepting = accepting + 3'(i_accept_nxt[k]);
    end
    next_plane = i_rd_last;
    for (int d = NUM_PLANES - 1; d > 0; d--) begin
      logic [PLANE_W:0] k;
      k = {1'b0, i_rd_last} + (PLANE_W + 1)'(d);
      if (k >= (PLANE_W + 1)'(NUM_PLANES)) begin
        k = k - (PLANE_W + 1)'(NUM_PLANES);
      end
      if (i_accept_nxt[k[SEL_W-1:0]]) begin
        next_plane = k[PLANE_W-1:0];
      end
    end
  end

  // Register the root and the parts of the shares it can shrink to a cycle ahead of each
  // decision, while the table reads its row, because the row read, the product and the share
  // write do not fit one cycle. The root has settled a cycle before a decision and holds, so the copy is the
  // root that the decision sees.
  assign o_rd_bucket = best_r.bucket;

  always_ff @(posedge i_clk) begin
    step_bucket_r        <= best_r.bucket;
    step_share_r         <= best_r.share;
    step_low_171_r       <= PART_W'(best_r.share[HALF_W-1:0]) * PART_W'(171);
    step_high_171_r      <= PART_W'(best_r.share[COUNT_W-1:HALF_W]) * PART_W'(171);
    step_three_fourths_r <= best_r.share - (best_r.share >> 2);
  end

  // Share after one more plane joins the row: f/(f+1) of the old share. The product by
  // 171/256 is taken in two halves of the share, because one whole product fills a cycle.
  always_comb begin
    unique case (i_rd_fill)
      FILL_W'(1): reduced = step_share_r >> 1;
      FILL_W'(2): reduced = COUNT_W'(({step_high_171_r, HALF_W'(0)} + 32'(step_low_171_r)) >> 8);
      default:    reduced = step_three_fourths_r;
    endcase
  end

  // Decide one step once the tree has seen the last update
  assign decide = running_r && (settle_r == '0) && !window_end;
  assign row_full = 3'(i_rd_fill) >= accepting;
  assign attach = decide && (step_share_r > threshold_r) && (pairs_r != i_pair_limit) && !row_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      settle_r  <= '0;
      pairs_r   <= '0;
    end else if (window_end) begin
      running_r <= 1'b1;
      settle_r  <= SETTLE_W'(TREE_LAT + 1);
      pairs_r   <= '0;
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end else if (decide) begin
      if (step_share_r <= threshold_r || pairs_r == i_pair_limit) begin
        running_r <= 1'b0;
      end else begin
        settle_r <= SETTLE_W'(TREE_LAT + 1);
        if (attach) begin
          pairs_r <= pairs_r + 1'b1;
        end
      end
    end
  end

  // Load shares at the window end, then shrink the attached or full row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        share_r[b] <= '0;
      end
    end else if (window_end) begin
      share_r <= count;
    end else if (decide && step_share_r > threshold_r && pairs_r != i_pair_limit) begin
      share_r[step_bucket_r] <= row_full ? '0 : reduced;
    end
  end

  assign o_clear     = window_end;
  assign o_wr_valid  = attach;
  assign o_wr_bucket = step_bucket_r;
  assign o_wr_plane  = next_plane;

`ifndef SYNTHESIS
  a_one_write_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> !o_clear);
  a_write_accepting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> i_accept_nxt[o_wr_plane[SEL_W-1:0]] && o_wr_plane != i_rd_last);
  a_step_is_root :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide |-> step_bucket_r == best_r.bucket && step_share_r == best_r.share);
`endif

endmodule
