// Balancer row reference and checks
module ins_bal_row_check
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS  = MAX_PORTS,
    parameter  int NUM_PLANES = MAX_PLANES,
    localparam int GROUP      = NUM_BUCKETS / NUM_PORTS,
    localparam int H_W        = $clog2(GROUP),
    localparam int FILL_W     = $clog2(NUM_PLANES + 1),
    localparam int SEL_W      = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1,
    localparam int PSEL_W     = $clog2(NUM_PORTS)
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [BUCKET_W-1:0] i_row,

    // Lookup inputs and the choices made in the cycle before the answer
    input logic     [   NUM_VCS-1:0] i_adaptive,
    input logic     [NUM_PLANES-1:0] i_accept,
    input logic     [ NUM_PORTS-1:0] i_congested[NUM_PLANES],
    input bal_req_t                  i_req      [ NUM_PORTS] [NUM_SEGS],
    input bal_rsp_t                  i_choice   [ NUM_PORTS] [NUM_SEGS],

    // Plan writes
    input logic                i_clear,
    input logic                i_wr_valid,
    input logic [BUCKET_W-1:0] i_wr_bucket,
    input logic [ PLANE_W-1:0] i_wr_plane,

    // The row as the table holds it
    input logic [ FILL_W-1:0] i_fill,
    input logic [PLANE_W-1:0] i_entry[NUM_PLANES],
    input logic [PLANE_W-1:0] i_ptr
);

  logic [    PSEL_W-1:0] owner;
  logic [       H_W-1:0] h;
  logic [ PLANE_W-1:0] primary;
  logic [ FILL_W-1:0] fill_r;
  logic [PLANE_W-1:0] entry_r     [NUM_PLANES];
  logic [PLANE_W-1:0] ptr_r;
  logic [PLANE_W-1:0] ptr_nxt;
  logic [PLANE_W-1:0] expected    [ NUM_SEGS];
  logic                  asked       [ NUM_SEGS];
  logic                  some_usable [ NUM_SEGS];
  logic                  entries_ok;

  assign owner = i_row[BUCKET_W-1:H_W];
  assign h     = i_row[H_W-1:0];

  // Take the (h mod n)-th accepting plane in ascending order
  always_comb begin
    logic [FILL_W-1:0] count;
    logic [FILL_W-1:0] rank;
    logic [FILL_W-1:0] seen;
    count = '0;
    for (int k = 0; k < NUM_PLANES; k++) begin
      count = count + FILL_W'(i_accept[k]);
    end
    rank    = (count == '0) ? '0 : FILL_W'(h % H_W'(count));
    seen    = '0;
    primary = '0;
    for (int k = 0; k < NUM_PLANES; k++) begin
      if (i_accept[k]) begin
        if (seen == rank) begin
          primary = PLANE_W'(k);
        end
        seen = seen + 1'b1;
      end
    end
  end

  // Answer the owner's lookups of this row in lane order, as the rules state
  always_comb begin
    logic [PLANE_W-1:0] plane  [NUM_PLANES];
    logic [PLANE_W-1:0] cursor;
    cursor = ptr_r;
    for (int j = 0; j < NUM_PLANES; j++) begin
      plane[j] = (j == 0) ? primary : entry_r[j];
    end
    for (int l = 0; l < NUM_SEGS; l++) begin
      logic [NUM_PLANES-1:0] valid;
      logic [NUM_PLANES-1:0] calm;
      logic [NUM_PLANES-1:0] usable;
      logic [PLANE_W-1:0]    start;
      logic [PLANE_W-1:0]    pos;
      logic                  found;

      asked[l] = i_req[owner][l].valid && i_req[owner][l].bucket == i_row;
      for (int j = 0; j < NUM_PLANES; j++) begin
        valid[j] = (FILL_W'(j) < fill_r) && i_accept[plane[j][SEL_W-1:0]];
        calm[j]  = valid[j] && !i_congested[plane[j][SEL_W-1:0]][i_req[owner][l].egress[PSEL_W-1:0]];
      end
      usable         = (calm != '0) ? calm : valid;
      some_usable[l] = (usable != '0);

      start = (FILL_W'(cursor) < fill_r) ? cursor : '0;
      pos   = '0;
      found = 1'b0;
      for (int step = 0; step < NUM_PLANES; step++) begin
        logic [PLANE_W:0] at;
        at = {1'b0, start} + (PLANE_W + 1)'(step);
        if (at >= (PLANE_W + 1)'(NUM_PLANES)) begin
          at = at - (PLANE_W + 1)'(NUM_PLANES);
        end
        if (!found && usable[at[SEL_W-1:0]]) begin
          found = 1'b1;
          pos   = at[PLANE_W-1:0];
        end
      end

      if (i_adaptive[i_req[owner][l].vc]) begin
        expected[l] = plane[pos[SEL_W-1:0]];
        if (asked[l]) begin
          cursor = (32'(pos) == NUM_PLANES - 1) ? '0 : pos + 1'b1;
        end
      end else begin
        expected[l] = primary;
      end
    end
    ptr_nxt = cursor;
  end

  // Keep the row as the rules write it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= FILL_W'(1);
      ptr_r  <= '0;
    end else begin
      if (i_clear) begin
        fill_r <= FILL_W'(1);
      end else if (i_wr_valid && i_wr_bucket == i_row && fill_r != FILL_W'(NUM_PLANES)) begin
        fill_r                     <= fill_r + 1'b1;
        entry_r[fill_r[SEL_W-1:0]] <= i_wr_plane;
      end
      ptr_r <= ptr_nxt;
    end
  end

  // Compare the attached entries below the fill count
  always_comb begin
    entries_ok = 1'b1;
    for (int j = 1; j < NUM_PLANES; j++) begin
      if (FILL_W'(j) < fill_r && i_entry[j] != entry_r[j]) begin
        entries_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assert (i_fill == fill_r);
      assert (fill_r >= FILL_W'(1) && fill_r <= FILL_W'(NUM_PLANES));
      assert (entries_ok);
      assert (i_ptr == ptr_r);
      for (int l = 0; l < NUM_SEGS; l++) begin
        if (asked[l]) begin
          assert (some_usable[l]);
          assert (i_choice[owner][l].plane == expected[l]);
        end
      end
    end
  end
`else
  a_fill_follows_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill == fill_r);
  a_fill_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_r >= FILL_W'(1) && fill_r <= FILL_W'(NUM_PLANES));
  a_one_entry_a_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear && !(i_wr_valid && i_wr_bucket == i_row) |=> $stable(i_fill));
  a_entries_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entries_ok);
  a_pointer_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ptr == ptr_r);
  for (genvar l = 0; l < NUM_SEGS; l++) begin : g_lane
    a_usable_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) asked[l] |-> some_usable[l]);
    a_answer_by_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        asked[l] |-> i_choice[owner][l].plane == expected[l]);
  end
`endif

endmodule
