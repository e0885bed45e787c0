// Banked cell buffer with waiting writers
module ins_cellbuf_wait #(
    parameter  int BANKS      = 8,
    parameter  int BANK_DEPTH = 64,
    parameter  int WRITES     = 4,
    parameter  int READS      = 4,
    parameter  int FREES      = 4,
    parameter  int DATA_W     = 256,
    localparam int ADDR_W     = $clog2(BANKS * BANK_DEPTH),
    localparam int COUNT_W    = $clog2(BANKS * BANK_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Writes: held until taken, address given with the take
    input  logic [WRITES-1:0] i_wr_valid,
    input  logic [DATA_W-1:0] i_wr_data [WRITES],
    output logic [WRITES-1:0] o_wr_taken,
    output logic [ADDR_W-1:0] o_wr_addr [WRITES],

    // Reads: granted in the request cycle, data one cycle later
    input  logic [ READS-1:0] i_rd_valid,
    input  logic [ADDR_W-1:0] i_rd_addr      [READS],
    output logic [ READS-1:0] o_rd_grant,
    output logic [ READS-1:0] o_rd_data_valid,
    output logic [DATA_W-1:0] o_rd_data      [READS],

    // Freed cells return to their bank
    input logic [ FREES-1:0] i_free_valid,
    input logic [ADDR_W-1:0] i_free_addr [FREES],

    // Free space
    output logic [COUNT_W-1:0] o_free_cells
);

  localparam int BANK_W = $clog2(BANKS);
  localparam int INDEX_W = $clog2(BANK_DEPTH);
  localparam int BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int LANE_W = (WRITES > 1) ? $clog2(WRITES) : 1;
  localparam int READ_W = (READS > 1) ? $clog2(READS) : 1;
  localparam int FREE_SUM_W = $clog2(FREES + 1);

  // Cycles a write waits before it takes a bank ahead of the reads
  localparam int URGENT_WAIT = 2;

  // Free bitmaps and counts
  logic [  BANK_DEPTH-1:0]             free_map_r     [ BANKS];
  logic [  BANK_DEPTH-1:0]             free_map_nxt   [ BANKS];
  logic [  BANK_DEPTH-1:0]             free_map       [ BANKS];
  logic [     INDEX_W-1:0]             written_index_r[ BANKS];
  logic [     INDEX_W-1:0]             lowest_r       [ BANKS];
  logic [     INDEX_W-1:0]             second_r       [ BANKS];
  logic [     INDEX_W-1:0]             lowest_nxt     [ BANKS];
  logic [     INDEX_W-1:0]             second_nxt     [ BANKS];
  logic [     COUNT_W-1:0]             free_base_r;
  logic [        LANE_W:0]             taken_count_r;

  // Bank preference, built from counts a cycle behind the bitmaps
  logic [BANK_COUNT_W-1:0]             bank_free_r    [ BANKS];
  logic [       BANKS-1:0]             bank_taken_r;
  logic [  FREE_SUM_W-1:0]             bank_freed_r   [ BANKS];
  logic [       BANKS-1:0]             order_r        [ BANKS];
  logic [       BANKS-1:0]             order_nxt      [ BANKS];

  // Write waiting state
  logic [             1:0]             wait_r         [WRITES];
  logic [      LANE_W-1:0]             lane_prio_r;
  logic [      WRITES-1:0]             urgent;
  logic [      WRITES-1:0]             normal;
  logic [      WRITES-1:0][WRITES-1:0] urgent_rank;
  logic [      WRITES-1:0][WRITES-1:0] normal_rank;

  // Places: the banks in order of preference
  logic [     INDEX_W-1:0]             first_free     [ BANKS];
  logic [       BANKS-1:0]             has_free_r;
  logic [       BANKS-1:0]             has_free_nxt;
  logic [       BANKS-1:0]             has_two_free;
  logic [       BANKS-1:0]             place_free;
  logic [      ADDR_W-1:0]             place_addr     [ BANKS];
  logic [       BANKS-1:0]             place_read;
  logic [       BANKS-1:0]             place_urgent;
  logic [       BANKS-1:0]             place_idle;
  logic [       BANKS-1:0]             place_normal;
  logic [      WRITES-1:0][ BANKS-1:0] urgent_pick;
  logic [      WRITES-1:0][ BANKS-1:0] normal_pick;
  logic [       BANKS-1:0]             write_place    [WRITES];
  logic [      WRITES-1:0]             write_taken;

  // Banks
  logic [       BANKS-1:0]             bank_place     [ BANKS];
  logic [      WRITES-1:0]             bank_lane      [ BANKS];
  logic [       BANKS-1:0]             bank_written;
  logic [       BANKS-1:0]             bank_urgent;
  logic [  FREE_SUM_W-1:0]             bank_freed     [ BANKS];

  // Read arbitration
  logic [      READ_W-1:0]             read_prio_r;
  logic [      BANK_W-1:0]             read_bank      [ READS];
  logic [       READS-1:0]             read_grant;
  logic [       BANKS-1:0]             bank_read;
  logic [      READ_W-1:0]             bank_reader    [ BANKS];
  logic [       READS-1:0]             read_done_r;
  logic [      BANK_W-1:0]             read_bank_r    [ READS];

  // Bank ports
  logic [       BANKS-1:0]             ram_ce;
  logic [     INDEX_W-1:0]             ram_addr       [ BANKS];
  logic [      DATA_W-1:0]             ram_wdata      [ BANKS];
  logic [      DATA_W-1:0]             ram_rdata      [ BANKS];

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

  // Pick the n-th set place for every n below WRITES. A thermometer counts the
  // set places seen so far, so no adder sits in the path.
  function automatic logic [WRITES-1:0][BANKS-1:0] nth_place(input logic [BANKS-1:0] mask);
    logic [WRITES:0] seen;
    logic [WRITES-1:0][BANKS-1:0] pick;
    seen = '0;
    seen[0] = 1'b1;
    pick = '0;
    for (int p = 0; p < BANKS; p++) begin
      for (int n = 0; n < WRITES; n++) begin
        pick[n][p] = mask[p] && seen[n] && !seen[n+1];
      end
      if (mask[p]) begin
        seen = {seen[WRITES-1:0], 1'b1};
      end
    end
    return pick;
  endfunction

  // Give every set lane its one-hot rank among the set lanes below it
  function automatic logic [WRITES-1:0][WRITES-1:0] lane_ranks(input logic [WRITES-1:0] mask);
    logic [WRITES:0] seen;
    logic [WRITES-1:0][WRITES-1:0] rank;
    seen = '0;
    seen[0] = 1'b1;
    rank = '0;
    for (int w = 0; w < WRITES; w++) begin
      for (int n = 0; n < WRITES; n++) begin
        rank[w][n] = mask[w] && seen[n] && !seen[n+1];
      end
      if (mask[w]) begin
        seen = {seen[WRITES-1:0], 1'b1};
      end
    end
    return rank;
  endfunction

  // Tell for every n below WRITES whether more than n lanes are set
  function automatic logic [WRITES-1:0] lane_count(input logic [WRITES-1:0] mask);
    logic [WRITES:0] seen;
    seen = '0;
    seen[0] = 1'b1;
    for (int w = 0; w < WRITES; w++) begin
      if (mask[w]) begin
        seen = {seen[WRITES-1:0], 1'b1};
      end
    end
    return seen[WRITES:1];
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
    for (int p = 0; p < BANKS; p++) begin
      place_free[p] = |(order_r[p] & has_free_r);
      place_addr[p] = '0;
      for (int b = 0; b < BANKS; b++) begin
        bank_place[b][p] = order_r[p][b];
        if (order_r[p][b]) begin
          place_addr[p] = place_addr[p] | {BANK_W'(unsigned'(b)), first_free[b]};
        end
      end
    end
  end

  // Rank the urgent writes from a rotating lane, so that none starves
  always_comb begin
    logic [WRITES-1:0] rotated;
    logic [WRITES-1:0][WRITES-1:0] rotated_rank;
    for (int w = 0; w < WRITES; w++) begin
      urgent[w] = i_wr_valid[w] && wait_r[w][1];
      normal[w] = i_wr_valid[w] && !wait_r[w][1];
    end
    rotated = '0;
    for (int q = 0; q < WRITES; q++) begin
      if (lane_prio_r == LANE_W'(unsigned'(q))) begin
        for (int k = 0; k < WRITES; k++) begin
          rotated[k] = urgent[(q+k)%WRITES];
        end
      end
    end
    rotated_rank = lane_ranks(rotated);
    urgent_rank  = '0;
    for (int q = 0; q < WRITES; q++) begin
      if (lane_prio_r == LANE_W'(unsigned'(q))) begin
        for (int w = 0; w < WRITES; w++) begin
          urgent_rank[w] = rotated_rank[(w+WRITES-q)%WRITES];
        end
      end
    end
    normal_rank = lane_ranks(normal);
  end

  // Place urgent writes on banks with a free cell, most free first, whether or
  // not a reader wants them. The places they fill follow from their count alone,
  // so the other writes need not wait for the lane ranking.
  always_comb begin
    logic [WRITES-1:0] urgent_more;
    logic [WRITES-1:0] normal_more;
    logic [WRITES-1:0] free_more;
    logic [WRITES-1:0] idle_more;
    urgent_more  = lane_count(urgent);
    normal_more  = lane_count(normal);
    urgent_pick  = nth_place(place_free);
    place_urgent = '0;
    for (int n = 0; n < WRITES; n++) begin
      free_more[n] = |urgent_pick[n];
      if (urgent_more[n]) begin
        place_urgent = place_urgent | urgent_pick[n];
      end
    end
    for (int w = 0; w < WRITES; w++) begin
      write_place[w] = '0;
      for (int n = 0; n < WRITES; n++) begin
        if (urgent_rank[w][n]) begin
          write_place[w] = urgent_pick[n];
        end
      end
    end

    // Mark places that readers ask for
    for (int r = 0; r < READS; r++) begin
      read_bank[r] = i_rd_addr[r][ADDR_W-1:INDEX_W];
    end
    for (int p = 0; p < BANKS; p++) begin
      place_read[p] = 1'b0;
      for (int r = 0; r < READS; r++) begin
        if (i_rd_valid[r] && order_r[p][read_bank[r]]) begin
          place_read[p] = 1'b1;
        end
      end
    end

    // Place the other writes on free banks that no reader or urgent write takes
    place_idle   = place_free & ~place_read & ~place_urgent;
    normal_pick  = nth_place(place_idle);
    place_normal = '0;
    for (int n = 0; n < WRITES; n++) begin
      idle_more[n] = |normal_pick[n];
      if (normal_more[n]) begin
        place_normal = place_normal | normal_pick[n];
      end
    end
    for (int w = 0; w < WRITES; w++) begin
      for (int n = 0; n < WRITES; n++) begin
        if (normal_rank[w][n]) begin
          write_place[w] = normal_pick[n];
        end
      end
      write_taken[w] = |((urgent_rank[w] & free_more) | (normal_rank[w] & idle_more));
    end
  end

  // Return each taken write's cell address
  always_comb begin
    for (int w = 0; w < WRITES; w++) begin
      o_wr_addr[w] = '0;
      for (int p = 0; p < BANKS; p++) begin
        if (write_place[w][p]) begin
          o_wr_addr[w] = o_wr_addr[w] | place_addr[p];
        end
      end
    end
  end

  assign o_wr_taken = write_taken;

  // Map places back to banks
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < WRITES; w++) begin
        bank_lane[b][w] = |(write_place[w] & bank_place[b]);
      end
      bank_written[b] = |((place_urgent | place_normal) & bank_place[b]);
      bank_urgent[b]  = |(place_urgent & bank_place[b]);
    end
  end

  // Grant reads on banks no urgent write took, rotating priority among readers
  always_comb begin
    for (int r = 0; r < READS; r++) begin
      int my_rank;
      my_rank = (r >= int'(read_prio_r)) ? r - int'(read_prio_r) : r - int'(read_prio_r) + READS;
      read_grant[r] = i_rd_valid[r] && !bank_urgent[read_bank[r]];
      for (int q = 0; q < READS; q++) begin
        int other_rank;
        other_rank = (q >= int'(read_prio_r)) ? q - int'(read_prio_r) : q - int'(read_prio_r) + READS;
        if ((q != r) && i_rd_valid[q] && (read_bank[q] == read_bank[r]) && (other_rank < my_rank)) begin
          read_grant[r] = 1'b0;
        end
      end
    end
  end

  assign o_rd_grant = read_grant;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_read[b]   = 1'b0;
      bank_reader[b] = '0;
      for (int r = 0; r < READS; r++) begin
        if (read_grant[r] && (read_bank[r] == BANK_W'(unsigned'(b)))) begin
          bank_read[b]   = 1'b1;
          bank_reader[b] = READ_W'(unsigned'(r));
        end
      end
    end
  end

  // Drive the banks
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_ce[b]    = bank_written[b] || bank_read[b];
      ram_addr[b]  = bank_read[b] ? i_rd_addr[bank_reader[b]][INDEX_W-1:0] : first_free[b];
      ram_wdata[b] = '0;
      for (int w = 0; w < WRITES; w++) begin
        if (bank_lane[b][w]) begin
          ram_wdata[b] = ram_wdata[b] | i_wr_data[w];
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    ins_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ram_ce[b]),
        .i_we   (bank_written[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(ram_wdata[b]),
        .o_rdata(ram_rdata[b])
    );
  end

  // Return read data from the bank each reader won
  always_comb begin
    for (int r = 0; r < READS; r++) begin
      o_rd_data[r] = ram_rdata[read_bank_r[r]];
    end
  end

  assign o_rd_data_valid = read_done_r;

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
      has_free_nxt[b] = (bank_freed[b] != '0) || (bank_written[b] ? has_two_free[b] : has_free_r[b]);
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
      for (int w = 0; w < WRITES; w++) begin
        wait_r[w] <= '0;
      end
      free_base_r   <= COUNT_W'(BANKS * BANK_DEPTH);
      taken_count_r <= '0;
      bank_taken_r  <= '0;
      lane_prio_r   <= '0;
      read_prio_r   <= '0;
      read_done_r   <= '0;
    end else begin
      free_map_r <= free_map_nxt;
      has_free_r <= has_free_nxt;
      free_base_r <= free_base_r + COUNT_W'($countones(i_free_valid)) - COUNT_W'(taken_count_r);
      taken_count_r <= (LANE_W + 1)'($countones(write_taken));
      bank_taken_r <= bank_written;
      for (int b = 0; b < BANKS; b++) begin
        bank_freed_r[b] <= bank_freed[b];
        written_index_r[b] <= first_free[b];
        lowest_r[b] <= lowest_nxt[b];
        second_r[b] <= second_nxt[b];
        bank_free_r[b]  <= bank_free_r[b] - BANK_COUNT_W'(bank_taken_r[b]) + BANK_COUNT_W'(bank_freed_r[b]);
        order_r[b] <= order_nxt[b];
      end
      for (int w = 0; w < WRITES; w++) begin
        if (!i_wr_valid[w] || write_taken[w]) begin
          wait_r[w] <= '0;
        end else if (wait_r[w] != 2'(URGENT_WAIT)) begin
          wait_r[w] <= wait_r[w] + 1'b1;
        end
      end
      lane_prio_r <= (lane_prio_r == LANE_W'(unsigned'(WRITES - 1))) ? '0 : lane_prio_r + 1'b1;
      read_prio_r <= (read_prio_r == READ_W'(unsigned'(READS - 1))) ? '0 : read_prio_r + 1'b1;
      read_done_r <= read_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < READS; r++) begin
      if (read_grant[r]) begin
        read_bank_r[r] <= read_bank[r];
      end
    end
  end

  // Count free cells, taking the last cycle's writes off here rather than in the
  // register, to keep the write placement out of the adder
  assign o_free_cells = free_base_r - COUNT_W'(taken_count_r);

`ifndef SYNTHESIS
  // Cycles a write may wait while the buffer holds a free cell
  localparam int WAIT_BOUND = URGENT_WAIT + WRITES;

  int wait_cycles[WRITES];

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WRITES; w++) begin
      if (!i_rst_n || !i_wr_valid[w] || write_taken[w] || (o_free_cells == '0)) begin
        wait_cycles[w] <= 0;
      end else begin
        wait_cycles[w] <= wait_cycles[w] + 1;
      end
    end
  end

  // Keep each waiting write's data for the check next cycle; Verilator mixes up
  // $stable on array elements in generate blocks, so the copy is explicit
  logic [WRITES-1:0] waiting_r;
  logic [DATA_W-1:0] waiting_data_r[WRITES];

  always_ff @(posedge i_clk) begin
    waiting_r      <= i_rst_n ? (i_wr_valid & ~o_wr_taken) : '0;
    waiting_data_r <= i_wr_data;
  end

  // Write handshake and placement
  for (genvar w = 0; w < WRITES; w++) begin : g_write_checks
    a_write_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting_r[w] |-> (i_wr_valid[w] && (i_wr_data[w] == waiting_data_r[w])));
    a_write_to_free_cell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_taken[w] |-> free_map[o_wr_addr[w][ADDR_W-1:INDEX_W]][o_wr_addr[w][INDEX_W-1:0]]);
    a_write_wait_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_cycles[w] <= WAIT_BOUND);
    for (genvar v = w + 1; v < WRITES; v++) begin : g_pair
      a_write_banks_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_wr_taken[w] && o_wr_taken[v]) |-> (o_wr_addr[w][ADDR_W-1:INDEX_W] != o_wr_addr[v][ADDR_W-1:INDEX_W]));
    end
  end

  // Reads
  for (genvar r = 0; r < READS; r++) begin : g_read_checks
    a_read_of_used_cell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[r] |-> !free_map[i_rd_addr[r][ADDR_W-1:INDEX_W]][i_rd_addr[r][INDEX_W-1:0]]);
    a_read_bank_not_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_grant[r] |-> !bank_written[read_bank[r]]);
  end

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
