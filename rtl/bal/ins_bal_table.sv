// Mapping table and lookups
module ins_bal_table
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS  = MAX_PORTS,
    parameter  int NUM_PLANES = MAX_PLANES,
    localparam int GROUP      = NUM_BUCKETS / NUM_PORTS,
    localparam int H_W        = $clog2(GROUP),
    localparam int FILL_W     = $clog2(NUM_PLANES + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [   NUM_VCS-1:0] i_adaptive,
    input logic [NUM_PLANES-1:0] i_accept_nxt,
    input logic [NUM_PLANES-1:0] i_accept_ahead,
    input logic [ NUM_PORTS-1:0] i_congested [NUM_PLANES],

    // Lookups
    input  bal_req_t                  i_req     [NUM_PORTS][NUM_SEGS],
    output bal_rsp_t                  o_rsp     [NUM_PORTS][NUM_SEGS],
    output logic     [NUM_PLANES-1:0] o_inflight,

    // Plan writes, one pair a cycle, and the fill reset at a window start
    input logic                i_clear,
    input logic                i_wr_valid,
    input logic [BUCKET_W-1:0] i_wr_bucket,
    input logic [ PLANE_W-1:0] i_wr_plane,

    // Row read for the planner, answered in the next cycle
    input  logic [BUCKET_W-1:0] i_rd_bucket,
    output logic [  FILL_W-1:0] o_rd_fill,
    output logic [ PLANE_W-1:0] o_rd_last
);

  localparam int SEL_W = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;
  localparam int PSEL_W = $clog2(NUM_PORTS);

  // Bucket index h modulo 3, the only plane count that is not a power of two
  // verilog_format: off
  localparam logic [1:0] MOD3[64] = '{
    2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0,
    2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1,
    2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2,
    2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0
  };
  // verilog_format: on

  typedef logic [PLANE_W-1:0] plane_t;

  // Row contents: entry 0 is the primary, computed from the accepting planes
  plane_t                 entry_r  [NUM_BUCKETS] [NUM_PLANES];
  logic     [ FILL_W-1:0] fill_r   [NUM_BUCKETS];
  logic     [PLANE_W-1:0] ptr_r    [NUM_BUCKETS];

  plane_t                 primary_r[      GROUP];
  logic     [    H_W-1:0] rd_h_r;
  logic     [ FILL_W-1:0] rd_fill_r;
  plane_t                 rd_entry_r;
  bal_req_t               req_r    [  NUM_PORTS] [  NUM_SEGS];
  bal_rsp_t               rsp_r    [  NUM_PORTS] [  NUM_SEGS];
  bal_rsp_t               rsp_nxt  [  NUM_PORTS] [  NUM_SEGS];
  logic     [PLANE_W-1:0] ptr_nxt  [  NUM_PORTS] [  NUM_SEGS];
  logic                   ptr_write[  NUM_PORTS] [  NUM_SEGS];
  plane_t                 cand     [  NUM_PORTS] [  NUM_SEGS] [NUM_PLANES];
  logic     [PLANE_W-1:0] row_ptr  [  NUM_PORTS] [  NUM_SEGS];
  logic     [PLANE_W-1:0] pos_from [  NUM_PORTS] [  NUM_SEGS] [NUM_PLANES];

  // Primary plane: the (h mod n)-th accepting plane
  function automatic plane_t primary(input logic [H_W-1:0] h, input logic [NUM_PLANES-1:0] accept);
    logic   [2:0] count;
    logic   [1:0] rank;
    logic   [5:0] h6;
    plane_t       plane;
    count = '0;
    for (int k = 0; k < NUM_PLANES; k++) begin
      count = count + 3'(accept[k]);
    end
    h6 = 6'(h);
    unique case (count)
      3'd2:    rank = {1'b0, h6[0]};
      3'd3:    rank = MOD3[h6];
      3'd4:    rank = h6[1:0];
      default: rank = '0;
    endcase
    plane = '0;
    for (int k = NUM_PLANES - 1; k >= 0; k--) begin
      logic [2:0] below;
      below = '0;
      for (int j = 0; j < k; j++) begin
        below = below + 3'(accept[j]);
      end
      if (accept[k] && below == 3'(rank)) begin
        plane = PLANE_W'(k);
      end
    end
    return plane;
  endfunction

  // Precompute the primaries of the accepting planes a cycle ahead
  always_ff @(posedge i_clk) begin
    for (int h = 0; h < GROUP; h++) begin
      primary_r[h] <= primary(H_W'(h), i_accept_ahead);
    end
  end

  // Register the requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int l = 0; l < NUM_SEGS; l++) begin
          req_r[p][l] <= '0;
          rsp_r[p][l] <= '0;
        end
      end
    end else begin
      req_r <= i_req;
      rsp_r <= rsp_nxt;
    end
  end

  // Find the usable entry at or after each start position, for every lane in parallel
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        logic [  BUCKET_W-1:0] row;
        logic [       H_W-1:0] h;
        logic [NUM_PLANES-1:0] valid;
        logic [NUM_PLANES-1:0] calm;
        logic [NUM_PLANES-1:0] usable;

        h   = req_r[p][l].bucket[H_W-1:0];
        row = BUCKET_W'(p * GROUP) | BUCKET_W'(h);
        for (int j = 0; j < NUM_PLANES; j++) begin
          cand[p][l][j] = (j == 0) ? primary_r[h] : entry_r[row][j];
          valid[j] = (FILL_W'(j) < fill_r[row]) && i_accept_nxt[cand[p][l][j][SEL_W-1:0]];
          calm[j] = valid[j] &&
              !i_congested[cand[p][l][j][SEL_W-1:0]][req_r[p][l].egress[PSEL_W-1:0]];
        end
        usable = (calm != '0) ? calm : valid;
        row_ptr[p][l] = ptr_r[row];

        for (int first = 0; first < NUM_PLANES; first++) begin
          logic [PLANE_W-1:0] start;
          logic               found;
          start = PLANE_W'(first);
          if (FILL_W'(start) >= fill_r[row]) begin
            start = '0;
          end
          found = 1'b0;
          pos_from[p][l][first] = '0;
          for (int step = 0; step < NUM_PLANES; step++) begin
            logic [PLANE_W:0] at;
            at = {1'b0, start} + (PLANE_W + 1)'(step);
            if (at >= (PLANE_W + 1)'(NUM_PLANES)) begin
              at = at - (PLANE_W + 1)'(NUM_PLANES);
            end
            if (!found && usable[at[SEL_W-1:0]]) begin
              found = 1'b1;
              pos_from[p][l][first] = at[PLANE_W-1:0];
            end
          end
        end
      end
    end
  end

  // Pick a plane per lane, lane 1 continuing from lane 0 on a shared row
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [  SEL_W-1:0] carry_ptr;
      logic               carry;
      carry     = 1'b0;
      carry_ptr = '0;
      for (int l = 0; l < NUM_SEGS; l++) begin
        logic [  SEL_W-1:0] start;
        logic [PLANE_W-1:0] pos;

        start = row_ptr[p][l][SEL_W-1:0];
        if (carry && l > 0 && req_r[p][0].bucket == req_r[p][l].bucket) begin
          start = carry_ptr;
        end
        pos = pos_from[p][l][start];

        rsp_nxt[p][l].valid = req_r[p][l].valid;
        ptr_write[p][l]     = 1'b0;
        ptr_nxt[p][l]       = '0;
        if (i_adaptive[req_r[p][l].vc]) begin
          rsp_nxt[p][l].plane = cand[p][l][pos[SEL_W-1:0]];
          ptr_write[p][l]     = req_r[p][l].valid;
          ptr_nxt[p][l]       = (32'(pos) == NUM_PLANES - 1) ? '0 : pos + 1'b1;
          carry               = req_r[p][l].valid;
          carry_ptr           = ptr_nxt[p][l][SEL_W-1:0];
        end else begin
          rsp_nxt[p][l].plane = cand[p][l][0];
        end
      end
    end
  end

  // Update rows: window clear, plan writes and round-robin pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        fill_r[b] <= FILL_W'(1);
        ptr_r[b]  <= '0;
      end
    end else begin
      if (i_clear) begin
        for (int b = 0; b < NUM_BUCKETS; b++) begin
          fill_r[b] <= FILL_W'(1);
        end
      end else if (i_wr_valid && fill_r[i_wr_bucket] != FILL_W'(NUM_PLANES)) begin
        fill_r[i_wr_bucket] <= fill_r[i_wr_bucket] + 1'b1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int l = 0; l < NUM_SEGS; l++) begin
          if (ptr_write[p][l]) begin
            ptr_r[BUCKET_W'(p*GROUP)|BUCKET_W'(req_r[p][l].bucket[H_W-1:0])] <= ptr_nxt[p][l];
          end
        end
      end
    end
  end

  // Plane entries are data, written only below the fill count
  always_ff @(posedge i_clk) begin
    if (i_wr_valid && !i_clear && fill_r[i_wr_bucket] != FILL_W'(NUM_PLANES)) begin
      entry_r[i_wr_bucket][fill_r[i_wr_bucket][SEL_W-1:0]] <= i_wr_plane;
    end
  end

  // Read a row for the planner a cycle after its bucket. The primary is taken in the cycle
  // of the answer, so that it follows the planes that accept then.
  always_ff @(posedge i_clk) begin
    rd_h_r     <= i_rd_bucket[H_W-1:0];
    rd_fill_r  <= fill_r[i_rd_bucket];
    rd_entry_r <= entry_r[i_rd_bucket][SEL_W'(fill_r[i_rd_bucket]-1'b1)];
  end

  assign o_rd_fill = rd_fill_r;
  assign o_rd_last = (rd_fill_r == FILL_W'(1)) ? primary_r[rd_h_r] : rd_entry_r;

  // Report lookup answers still inside the balancer
  always_comb begin
    o_inflight = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        if (rsp_r[p][l].valid) begin
          o_inflight[rsp_r[p][l].plane[SEL_W-1:0]] = 1'b1;
        end
      end
    end
  end

  assign o_rsp = rsp_r;

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    for (genvar l = 0; l < NUM_SEGS; l++) begin : g_lane
      a_bucket_in_group :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[p][l].valid |-> 32'(i_req[p][l].bucket[BUCKET_W-1:H_W]) == p);
      a_answer_accepts :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rsp_nxt[p][l].valid |-> i_accept_nxt[rsp_nxt[p][l].plane[SEL_W-1:0]]);
    end
  end
`endif

endmodule
