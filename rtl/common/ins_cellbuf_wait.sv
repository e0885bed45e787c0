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
  localparam int RANK_W = $clog2(BANKS + WRITES + 1);
  localparam int FREE_SUM_W = $clog2(FREES + 1);

  // Cycles a write waits before it takes a bank ahead of the reads
  localparam int URGENT_WAIT = 2;

  // Free bitmaps, counts and the registered bank order
  logic [  BANK_DEPTH-1:0] free_map_r     [ BANKS];
  logic [  BANK_DEPTH-1:0] free_map_nxt   [ BANKS];
  logic [BANK_COUNT_W-1:0] bank_free_r    [ BANKS];
  logic [BANK_COUNT_W-1:0] bank_free_nxt  [ BANKS];
  logic [     COUNT_W-1:0] total_free_r;
  logic [     COUNT_W-1:0] total_free_nxt;
  logic [      BANK_W-1:0] order_r        [ BANKS];
  logic [      BANK_W-1:0] order_nxt      [ BANKS];

  // Write waiting state
  logic [             1:0] wait_r         [WRITES];
  logic [      LANE_W-1:0] lane_prio_r;
  logic [      WRITES-1:0] urgent;

  // Bank choice
  logic [     INDEX_W-1:0] first_free     [ BANKS];
  logic [       BANKS-1:0] has_free;
  logic [       BANKS-1:0] read_wanted;
  logic [      RANK_W-1:0] bank_rank      [ BANKS];
  logic [      RANK_W-1:0] write_rank     [WRITES];
  logic [      WRITES-1:0] write_taken;
  logic [      BANK_W-1:0] write_bank     [WRITES];
  logic [       BANKS-1:0] bank_written;
  logic [      LANE_W-1:0] bank_lane      [ BANKS];
  logic [  FREE_SUM_W-1:0] bank_freed     [ BANKS];

  // Read arbitration
  logic [      READ_W-1:0] read_prio_r;
  logic [      BANK_W-1:0] read_bank      [ READS];
  logic [       READS-1:0] read_grant;
  logic [       BANKS-1:0] bank_read;
  logic [      READ_W-1:0] bank_reader    [ BANKS];
  logic [       READS-1:0] read_done_r;
  logic [      BANK_W-1:0] read_bank_r    [ READS];

  // Bank ports
  logic [       BANKS-1:0] ram_ce;
  logic [     INDEX_W-1:0] ram_addr       [ BANKS];
  logic [      DATA_W-1:0] ram_wdata      [ BANKS];
  logic [      DATA_W-1:0] ram_rdata      [ BANKS];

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

  // Find the lowest free cell of every bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      first_free[b] = lowest_set(free_map_r[b]);
      has_free[b]   = |free_map_r[b];
    end
  end

  // Mark banks that readers ask for
  always_comb begin
    for (int r = 0; r < READS; r++) begin
      read_bank[r] = i_rd_addr[r][ADDR_W-1:INDEX_W];
    end
    for (int b = 0; b < BANKS; b++) begin
      read_wanted[b] = 1'b0;
      for (int r = 0; r < READS; r++) begin
        if (i_rd_valid[r] && (read_bank[r] == BANK_W'(unsigned'(b)))) begin
          read_wanted[b] = 1'b1;
        end
      end
    end
  end

  // List banks with a free cell: unread banks first, then banks readers want,
  // each group in the registered most-free order
  always_comb begin
    logic [RANK_W-1:0] idle_count;
    logic [RANK_W-1:0] busy_count;
    logic [RANK_W-1:0] idle_total;
    idle_total = '0;
    for (int p = 0; p < BANKS; p++) begin
      if (has_free[order_r[p]] && !read_wanted[order_r[p]]) begin
        idle_total = idle_total + 1'b1;
      end
    end
    idle_count = '0;
    busy_count = idle_total;
    for (int b = 0; b < BANKS; b++) begin
      bank_rank[b] = '0;
    end
    for (int p = 0; p < BANKS; p++) begin
      if (has_free[order_r[p]] && !read_wanted[order_r[p]]) begin
        bank_rank[order_r[p]] = idle_count;
        idle_count = idle_count + 1'b1;
      end else if (has_free[order_r[p]]) begin
        bank_rank[order_r[p]] = busy_count;
        busy_count = busy_count + 1'b1;
      end
    end
  end

  // Rank the writes: urgent ones first, from a rotating lane, then the rest
  always_comb begin
    logic [RANK_W-1:0] urgent_count;
    logic [RANK_W-1:0] normal_count;
    logic [RANK_W-1:0] urgent_total;
    for (int w = 0; w < WRITES; w++) begin
      urgent[w] = i_wr_valid[w] && (wait_r[w] == 2'(URGENT_WAIT));
    end
    urgent_total = '0;
    for (int w = 0; w < WRITES; w++) begin
      urgent_total = urgent_total + RANK_W'(urgent[w]);
    end
    urgent_count = '0;
    normal_count = urgent_total;
    for (int w = 0; w < WRITES; w++) begin
      write_rank[w] = '0;
    end
    for (int k = 0; k < WRITES; k++) begin
      int lane;
      lane = int'(lane_prio_r) + k;
      if (lane >= WRITES) begin
        lane = lane - WRITES;
      end
      if (urgent[lane[LANE_W-1:0]]) begin
        write_rank[lane[LANE_W-1:0]] = urgent_count;
        urgent_count = urgent_count + 1'b1;
      end
    end
    for (int w = 0; w < WRITES; w++) begin
      if (i_wr_valid[w] && !urgent[w]) begin
        write_rank[w] = normal_count;
        normal_count  = normal_count + 1'b1;
      end
    end
  end

  // Give each write the listed bank of its rank; a write that is not urgent
  // never takes a bank a reader wants
  always_comb begin
    for (int w = 0; w < WRITES; w++) begin
      write_taken[w] = 1'b0;
      write_bank[w]  = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (i_wr_valid[w] && has_free[b] && (bank_rank[b] == write_rank[w]) &&
            (urgent[w] || !read_wanted[b])) begin
          write_taken[w] = 1'b1;
          write_bank[w]  = BANK_W'(unsigned'(b));
        end
      end
      o_wr_addr[w] = {write_bank[w], first_free[write_bank[w]]};
    end
  end

  assign o_wr_taken = write_taken;

  // Mark written banks
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_written[b] = 1'b0;
      bank_lane[b]    = '0;
      for (int w = 0; w < WRITES; w++) begin
        if (write_taken[w] && (write_bank[w] == BANK_W'(unsigned'(b)))) begin
          bank_written[b] = 1'b1;
          bank_lane[b]    = LANE_W'(unsigned'(w));
        end
      end
    end
  end

  // Grant reads on banks no write took, rotating priority among readers
  always_comb begin
    for (int r = 0; r < READS; r++) begin
      int my_rank;
      my_rank = (r >= int'(read_prio_r)) ? r - int'(read_prio_r) : r - int'(read_prio_r) + READS;
      read_grant[r] = i_rd_valid[r] && !bank_written[read_bank[r]];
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
      ram_addr[b]  = bank_written[b] ? first_free[b] : i_rd_addr[bank_reader[b]][INDEX_W-1:0];
      ram_wdata[b] = i_wr_data[bank_lane[b]];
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

  // Update bitmaps and counts
  always_comb begin
    logic [COUNT_W-1:0] written;
    logic [COUNT_W-1:0] freed;
    written = '0;
    freed   = '0;
    for (int b = 0; b < BANKS; b++) begin
      free_map_nxt[b] = free_map_r[b];
      if (bank_written[b]) begin
        free_map_nxt[b][first_free[b]] = 1'b0;
      end
      bank_free_nxt[b] = bank_free_r[b] - BANK_COUNT_W'(bank_written[b]) + BANK_COUNT_W'(bank_freed[b]);
      written = written + COUNT_W'(bank_written[b]);
      freed = freed + COUNT_W'(bank_freed[b]);
    end
    for (int f = 0; f < FREES; f++) begin
      if (i_free_valid[f]) begin
        free_map_nxt[i_free_addr[f][ADDR_W-1:INDEX_W]][i_free_addr[f][INDEX_W-1:0]] = 1'b1;
      end
    end
    total_free_nxt = total_free_r - written + freed;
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
      order_nxt[p] = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (rank[b] == BANK_W'(unsigned'(p))) begin
          order_nxt[p] = BANK_W'(unsigned'(b));
        end
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        free_map_r[b]  <= '1;
        bank_free_r[b] <= BANK_COUNT_W'(BANK_DEPTH);
        order_r[b]     <= BANK_W'(unsigned'(b));
      end
      for (int w = 0; w < WRITES; w++) begin
        wait_r[w] <= '0;
      end
      total_free_r <= COUNT_W'(BANKS * BANK_DEPTH);
      lane_prio_r  <= '0;
      read_prio_r  <= '0;
      read_done_r  <= '0;
    end else begin
      free_map_r   <= free_map_nxt;
      bank_free_r  <= bank_free_nxt;
      order_r      <= order_nxt;
      total_free_r <= total_free_nxt;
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

  assign o_free_cells = total_free_r;

`ifndef SYNTHESIS
  // Cycles a write may wait while the buffer holds a free cell
  localparam int WAIT_BOUND = URGENT_WAIT + WRITES;

  int wait_cycles[WRITES];

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WRITES; w++) begin
      if (!i_rst_n || !i_wr_valid[w] || write_taken[w] || (total_free_r == '0)) begin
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
      o_wr_taken[w] |-> free_map_r[write_bank[w]][first_free[write_bank[w]]]);
    a_write_wait_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_cycles[w] <= WAIT_BOUND);
    for (genvar v = w + 1; v < WRITES; v++) begin : g_pair
      a_write_banks_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_wr_taken[w] && o_wr_taken[v]) |-> (write_bank[w] != write_bank[v]));
    end
  end

  // Reads
  for (genvar r = 0; r < READS; r++) begin : g_read_checks
    a_read_of_used_cell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[r] |-> !free_map_r[i_rd_addr[r][ADDR_W-1:INDEX_W]][i_rd_addr[r][INDEX_W-1:0]]);
    a_read_bank_not_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_grant[r] |-> !bank_written[read_bank[r]]);
  end

  // Frees
  for (genvar f = 0; f < FREES; f++) begin : g_free_checks
    a_free_is_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid[f] |-> !free_map_r[i_free_addr[f][ADDR_W-1:INDEX_W]][i_free_addr[f][INDEX_W-1:0]]);
    for (genvar g = f + 1; g < FREES; g++) begin : g_pair
      a_free_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_free_valid[f] && i_free_valid[g]) |-> (i_free_addr[f] != i_free_addr[g]));
    end
  end

  // Counts
  a_depth_power_of_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (BANK_DEPTH & (BANK_DEPTH - 1)) == 0);
  a_banks_power_of_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (BANKS & (BANKS - 1)) == 0);
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(total_free_r) <= BANKS * BANK_DEPTH);
`endif

endmodule
