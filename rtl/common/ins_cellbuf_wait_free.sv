// Free cells of the waiting cell buffer
module ins_cellbuf_wait_free #(
    parameter  int BANKS      = 8,
    parameter  int BANK_DEPTH = 64,
    parameter  int WRITES     = 4,
    parameter  int FREES      = 4,
    localparam int ADDR_W     = $clog2(BANKS * BANK_DEPTH),
    localparam int COUNT_W    = $clog2(BANKS * BANK_DEPTH + 1),
    localparam int INDEX_W    = $clog2(BANK_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Writes placed this cycle
    input logic [ BANKS-1:0] i_bank_written,
    input logic [WRITES-1:0] i_write_taken,

    // Freed cells
    input logic [ FREES-1:0] i_free_valid,
    input logic [ADDR_W-1:0] i_free_addr [FREES],

    // Lowest free cell of each bank, and the banks in order of free count
    output logic [   INDEX_W-1:0] o_first_free[BANKS],
    output logic [     BANKS-1:0] o_has_free,
    output logic [     BANKS-1:0] o_order     [BANKS],
    output logic [BANK_DEPTH-1:0] o_free_map  [BANKS],
    output logic [   COUNT_W-1:0] o_free_cells
);

  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int LANE_W = (WRITES > 1) ? $clog2(WRITES) : 1;
  localparam int FREE_SUM_W = $clog2(FREES + 1);

  // Free bitmaps and the two lowest free cells
  logic [  BANK_DEPTH-1:0] free_map_r     [BANKS];
  logic [  BANK_DEPTH-1:0] free_map_nxt   [BANKS];
  logic [  BANK_DEPTH-1:0] free_map       [BANKS];
  logic [     INDEX_W-1:0] written_index_r[BANKS];
  logic [     INDEX_W-1:0] lowest_r       [BANKS];
  logic [     INDEX_W-1:0] second_r       [BANKS];
  logic [     INDEX_W-1:0] lowest_nxt     [BANKS];
  logic [     INDEX_W-1:0] second_nxt     [BANKS];
  logic [     INDEX_W-1:0] first_free     [BANKS];
  logic [       BANKS-1:0] has_free_r;
  logic [       BANKS-1:0] has_free_nxt;
  logic [       BANKS-1:0] has_two_free;
  logic [       BANKS-1:0] bank_taken_r;
  logic [  FREE_SUM_W-1:0] bank_freed     [BANKS];

  // Free counts, and the bank order built from counts a cycle behind the bitmaps
  logic [     COUNT_W-1:0] free_base_r;
  logic [        LANE_W:0] taken_count_r;
  logic [BANK_COUNT_W-1:0] bank_free_r    [BANKS];
  logic [  FREE_SUM_W-1:0] bank_freed_r   [BANKS];
  logic [       BANKS-1:0] order_r        [BANKS];
  logic [       BANKS-1:0] order_nxt      [BANKS];

  // Find the lowest set bit with a tree of muxes, one level per index bit
  function automatic logic [INDEX_W-1:0] lowest_set(input logic [BANK_DEPTH-1:0] vec);
    logic [BANK_DEPTH-1:0] any;
    logic [   INDEX_W-1:0] index[BANK_DEPTH];
    any = vec;
    for (int i = 0; i < BANK_DEPTH; i++) begin
      index[i] = '0;
    end
    for (int level = 0; level < INDEX_W; level++) begin
      for (int n = 0; n < (BANK_DEPTH >> (level + 1)); n++) begin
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

  // Find the two lowest set bits with a tree of muxes, one level per index bit
  function automatic logic [1:0][INDEX_W-1:0] lowest_two(input logic [BANK_DEPTH-1:0] vec);
    logic [BANK_DEPTH-1:0] any;
    logic [BANK_DEPTH-1:0] two;
    logic [   INDEX_W-1:0] first_index   [BANK_DEPTH];
    logic [   INDEX_W-1:0] second_index[BANK_DEPTH];
    any = vec;
    two = '0;
    for (int i = 0; i < BANK_DEPTH; i++) begin
      first_index[i]  = '0;
      second_index[i] = '0;
    end
    for (int level = 0; level < INDEX_W; level++) begin
      for (int n = 0; n < (BANK_DEPTH >> (level + 1)); n++) begin
        logic [INDEX_W-1:0] first_upper;
        logic [INDEX_W-1:0] second_upper;
        first_upper         = first_index[2*n+1];
        second_upper        = second_index[2*n+1];
        first_upper[level]  = 1'b1;
        second_upper[level] = 1'b1;
        if (two[2*n]) begin
          second_index[n] = second_index[2*n];
        end else if (any[2*n]) begin
          second_index[n] = first_upper;
        end else begin
          second_index[n] = second_upper;
        end
        first_index[n] = any[2*n] ? first_index[2*n] : first_upper;
        two[n] = two[2*n] | two[2*n+1] | (any[2*n] & any[2*n+1]);
        any[n] = any[2*n] | any[2*n+1];
      end
    end
    return {second_index[0], first_index[0]};
  endfunction

  // Tell whether a vector has two or more set bits, with a tree
  function automatic logic more_than_one(input logic [BANK_DEPTH-1:0] vec);
    logic [BANK_DEPTH-1:0] any;
    logic [BANK_DEPTH-1:0] two;
    any = vec;
    two = '0;
    for (int level = 0; level < INDEX_W; level++) begin
      for (int n = 0; n < (BANK_DEPTH >> (level + 1)); n++) begin
        two[n] = two[2*n] | two[2*n+1] | (any[2*n] & any[2*n+1]);
        any[n] = any[2*n] | any[2*n+1];
      end
    end
    return two[0];
  endfunction

  // Clear the bit of the cell written last cycle here, from a registered index,
  // so that the write placement does not drive the bitmap flops of its bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      free_map[b] = free_map_r[b];
      if (bank_taken_r[b]) begin
        free_map[b][written_index_r[b]] = 1'b0;
      end
    end
  end

  // Take the lowest free cell of every bank from the two lowest of the last map, skipping the
  // cell written last cycle, so that no search of the bitmap sits before the bank address
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      if (bank_taken_r[b] && (lowest_r[b] == written_index_r[b])) begin
        first_free[b] = second_r[b];
      end else begin
        first_free[b] = lowest_r[b];
      end
      has_two_free[b] = more_than_one(free_map[b]);
    end
  end

  assign o_first_free = first_free;
  assign o_has_free   = has_free_r;
  assign o_order      = order_r;
  assign o_free_map   = free_map;

  // Count frees per bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [FREES-1:0] hits;
      for (int f = 0; f < FREES; f++) begin
        hits[f] = i_free_valid[f] && (i_free_addr[f][ADDR_W-1:INDEX_W] == BANK_W'(unsigned'(b)));
      end
      bank_freed[b] = FREE_SUM_W'($countones(hits));
    end
  end

  // Update the bitmaps
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      free_map_nxt[b] = free_map[b];
    end
    for (int f = 0; f < FREES; f++) begin
      if (i_free_valid[f]) begin
        free_map_nxt[i_free_addr[f][ADDR_W-1:INDEX_W]][i_free_addr[f][INDEX_W-1:0]] = 1'b1;
      end
    end

    // Keep a registered copy of which banks have a free cell, so that no wide
    // OR sits in front of the placement
    for (int b = 0; b < BANKS; b++) begin
      has_free_nxt[b] = (bank_freed[b] != '0) ||
                        (i_bank_written[b] ? has_two_free[b] : has_free_r[b]);
    end

    // Find the two lowest free cells for the next cycle, before this cycle's write
    for (int b = 0; b < BANKS; b++) begin
      {second_nxt[b], lowest_nxt[b]} = lowest_two(free_map_nxt[b]);
    end
  end

  // Order banks by free count, ties to the lower index
  always_comb begin
    logic [BANK_W-1:0] rank[BANKS];
    for (int b = 0; b < BANKS; b++) begin
      rank[b] = '0;
      for (int c = 0; c < BANKS; c++) begin
        if ((bank_free_r[c] > bank_free_r[b]) || ((bank_free_r[c] == bank_free_r[b]) && (c < b))) begin
          rank[b] = rank[b] + 1'b1;
        end
      end
    end
    for (int p = 0; p < BANKS; p++) begin
      for (int b = 0; b < BANKS; b++) begin
        order_nxt[p][b] = (rank[b] == BANK_W'(unsigned'(p)));
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        free_map_r[b]      <= '1;
        written_index_r[b] <= '0;
        lowest_r[b]        <= '0;
        second_r[b]        <= INDEX_W'(1);
        has_free_r[b]      <= 1'b1;
        bank_free_r[b]     <= BANK_COUNT_W'(BANK_DEPTH);
        bank_freed_r[b]    <= '0;
        order_r[b]         <= BANKS'(1) << b;
      end
      free_base_r   <= COUNT_W'(BANKS * BANK_DEPTH);
      taken_count_r <= '0;
      bank_taken_r  <= '0;
    end else begin
      free_map_r    <= free_map_nxt;
      has_free_r    <= has_free_nxt;
      free_base_r   <= free_base_r + COUNT_W'($countones(i_free_valid)) - COUNT_W'(taken_count_r);
      taken_count_r <= (LANE_W + 1)'($countones(i_write_taken));
      bank_taken_r  <= i_bank_written;
      for (int b = 0; b < BANKS; b++) begin
        bank_freed_r[b]    <= bank_freed[b];
        written_index_r[b] <= first_free[b];
        lowest_r[b]        <= lowest_nxt[b];
        second_r[b]        <= second_nxt[b];
        bank_free_r[b]     <= bank_free_r[b] - BANK_COUNT_W'(bank_taken_r[b]) +
                              BANK_COUNT_W'(bank_freed_r[b]);
        order_r[b]         <= order_nxt[b];
      end
    end
  end

  // Count free cells, taking the last cycle's writes off here rather than in the
  // register, to keep the write placement out of the adder
  assign o_free_cells = free_base_r - COUNT_W'(taken_count_r);

`ifndef SYNTHESIS
  // Frees
  for (genvar f = 0; f < FREES; f++) begin : g_free_checks
    a_free_is_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid[f] |-> !free_map[i_free_addr[f][ADDR_W-1:INDEX_W]][i_free_addr[f][INDEX_W-1:0]]);
    for (genvar g = f + 1; g < FREES; g++) begin : g_pair
      a_free_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_free_valid[f] && i_free_valid[g]) |-> (i_free_addr[f] != i_free_addr[g]));
    end
  end

  // Free flags
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    a_has_free_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) has_free_r[b] == (free_map[b] != '0));
    a_first_free_lowest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      has_free_r[b] |-> (first_free[b] == lowest_set(
        free_map[b]
    )));
    a_written_bank_has_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bank_written[b] |-> free_map[b][first_free[b]]);
  end

  // Bank order
  for (genvar p = 0; p < BANKS; p++) begin : g_order_checks
    a_order_one_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(order_r[p]));
    for (genvar q = p + 1; q < BANKS; q++) begin : g_pair
      a_order_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) order_r[p] != order_r[q]);
    end
  end

  // Counts
  a_depth_power_of_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (BANK_DEPTH & (BANK_DEPTH - 1)) == 0);
  a_banks_power_of_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (BANKS & (BANKS - 1)) == 0);
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_free_cells) <= BANKS * BANK_DEPTH);
`endif

endmodule
