// Banked single-port cell buffer
module ins_cellbuf
  import ins_pkg::*;
#(
    parameter  int BANKS      = 8,
    parameter  int BANK_DEPTH = 128,
    parameter  int WRITES     = 4,
    parameter  int READS      = 4,
    parameter  int FREES      = 4,
    parameter  int DATA_W     = CELL_W,
    parameter  bit LANE_BANKS = 1'b0,
    localparam int BANK_W     = $clog2(BANKS),
    localparam int INDEX_W    = $clog2(BANK_DEPTH),
    localparam int ADDR_W     = BANK_W + INDEX_W,
    localparam int COUNT_W    = $clog2(BANKS * BANK_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Writes: an address is allocated in the same cycle
    input  logic [WRITES-1:0] i_wr_valid,
    input  logic [DATA_W-1:0] i_wr_data [WRITES],
    output logic [ADDR_W-1:0] o_wr_addr [WRITES],

    // Reads: granted when the bank is free, data one cycle later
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

  // Free cells that callers must hold back so that every write finds a bank.
  // The ranking is one cycle old, so each chosen bank needs two free cells
  // in the ranked snapshot: (WRITES-1) full banks plus one cell in every other.
  localparam int MARGIN = (WRITES - 1) * BANK_DEPTH + BANKS - WRITES + 2;

  localparam int BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int SLOT_W = (WRITES > 1) ? $clog2(WRITES) : 1;
  localparam int READ_W = (READS > 1) ? $clog2(READS) : 1;
  localparam int FREE_SUM_W = $clog2(FREES + 1);

  // Free bitmaps, counts and the registered bank ranking
  logic [  BANK_DEPTH-1:0] free_map_r     [ BANKS];
  logic [  BANK_DEPTH-1:0] free_map_nxt   [ BANKS];
  logic [BANK_COUNT_W-1:0] bank_free_r    [ BANKS];
  logic [BANK_COUNT_W-1:0] bank_free_nxt  [ BANKS];
  logic [     COUNT_W-1:0] total_free_r;
  logic [     COUNT_W-1:0] total_free_nxt;
  logic [      BANK_W-1:0] order_r        [WRITES];
  logic [      BANK_W-1:0] order_nxt      [WRITES];
  logic [      WRITES-1:0] lane_hit_r     [ BANKS];
  logic [      WRITES-1:0] lane_hit_nxt   [ BANKS];

  // Per-bank allocation
  logic [     INDEX_W-1:0] first_free     [ BANKS];
  logic [      BANK_W-1:0] write_bank     [WRITES];
  logic [       BANKS-1:0] bank_written;
  logic [      SLOT_W-1:0] bank_lane      [ BANKS];
  logic [  FREE_SUM_W-1:0] bank_freed     [ BANKS];

  // Read arbitration
  logic [      READ_W-1:0] read_prio_r;
  logic [      BANK_W-1:0] read_bank      [ READS];
  logic [       BANKS-1:0] bank_wanted;
  logic [       READS-1:0] read_win;
  logic [      READ_W-1:0] bank_reader    [ BANKS];
  logic [       READS-1:0] read_grant;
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
    end
  end

  // Give the n-th valid write the n-th ranked bank. With LANE_BANKS set, lane w always
  // takes the bank ranked w, so that the addresses come from registers alone.
  always_comb begin
    int slot;
    slot = 0;
    for (int w = 0; w < WRITES; w++) begin
      if (LANE_BANKS) begin
        slot = w;
      end
      write_bank[w] = order_r[slot];
      o_wr_addr[w]  = {order_r[slot], first_free[order_r[slot]]};
      if (i_wr_valid[w]) begin
        slot++;
      end
    end
  end

  // Mark written banks. With LANE_BANKS set, each bank's lane comes from a register, so a
  // write valid reaches the bank ports through one AND-OR and no bank arbitration.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_written[b] = 1'b0;
      bank_lane[b]    = '0;
      for (int w = 0; w < WRITES; w++) begin
        if (LANE_BANKS) begin
          if (lane_hit_r[b][w]) begin
            bank_written[b] = bank_written[b] | i_wr_valid[w];
            bank_lane[b]    = bank_lane[b] | SLOT_W'(unsigned'(w));
          end
        end else if (i_wr_valid[w] && (write_bank[w] == BANK_W'(unsigned'(b)))) begin
          bank_written[b] = 1'b1;
          bank_lane[b]    = SLOT_W'(unsigned'(w));
        end
      end
    end
  end

  // Pick one reader per bank, rotating priority, before the writes are known. A write then
  // takes its bank and the read on it loses, which keeps the write valids off the address mux.
  always_comb begin
    for (int r = 0; r < READS; r++) begin
      read_bank[r] = i_rd_addr[r][ADDR_W-1:INDEX_W];
    end
    for (int r = 0; r < READS; r++) begin
      int my_rank;
      my_rank = (r >= int'(read_prio_r)) ? r - int'(read_prio_r) : r - int'(read_prio_r) + READS;
      read_win[r] = i_rd_valid[r];
      for (int q = 0; q < READS; q++) begin
        int other_rank;
        other_rank = (q >= int'(read_prio_r)) ? q - int'(read_prio_r) : q - int'(read_prio_r) + READS;
        if ((q != r) && i_rd_valid[q] && (read_bank[q] == read_bank[r]) && (other_rank < my_rank)) begin
          read_win[r] = 1'b0;
        end
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_wanted[b] = 1'b0;
      bank_reader[b] = '0;
      for (int r = 0; r < READS; r++) begin
        if (read_win[r] && (read_bank[r] == BANK_W'(unsigned'(b)))) begin
          bank_wanted[b] = 1'b1;
          bank_reader[b] = READ_W'(unsigned'(r));
        end
      end
    end
    for (int r = 0; r < READS; r++) begin
      read_grant[r] = read_win[r] && !bank_written[read_bank[r]];
    end
  end

  assign o_rd_grant = read_grant;

  // Drive the banks
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_ce[b]    = bank_written[b] || bank_wanted[b];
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

  // Rank banks by free count, ties to the lower index
  always_comb begin
    logic [BANK_W:0] rank[BANKS];
    for (int b = 0; b < BANKS; b++) begin
      rank[b] = '0;
      for (int c = 0; c < BANKS; c++) begin
        if ((bank_free_r[c] > bank_free_r[b]) || ((bank_free_r[c] == bank_free_r[b]) && (c < b))) begin
          rank[b] = rank[b] + 1'b1;
        end
      end
    end
    for (int s = 0; s < WRITES; s++) begin
      order_nxt[s] = '0;
      for (int b = 0; b < BANKS; b++) begin
        lane_hit_nxt[b][s] = (rank[b] == (BANK_W + 1)'(unsigned'(s)));
        if (lane_hit_nxt[b][s]) begin
          order_nxt[s] = BANK_W'(unsigned'(b));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        free_map_r[b]  <= '1;
        bank_free_r[b] <= BANK_COUNT_W'(BANK_DEPTH);
      end
      for (int s = 0; s < WRITES; s++) begin
        order_r[s] <= BANK_W'(unsigned'(s));
      end
      for (int b = 0; b < BANKS; b++) begin
        for (int w = 0; w < WRITES; w++) begin
          lane_hit_r[b][w] <= (b == w);
        end
      end
      total_free_r <= COUNT_W'(BANKS * BANK_DEPTH);
      read_prio_r  <= '0;
      read_done_r  <= '0;
    end else begin
      free_map_r   <= free_map_nxt;
      bank_free_r  <= bank_free_nxt;
      order_r      <= order_nxt;
      lane_hit_r   <= lane_hit_nxt;
      total_free_r <= total_free_nxt;
      read_prio_r  <= (read_prio_r == READ_W'(unsigned'(READS - 1))) ? '0 : read_prio_r + 1'b1;
      read_done_r  <= read_grant;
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
  // Placement
  for (genvar w = 0; w < WRITES; w++) begin : g_write_checks
    a_write_finds_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[w] |-> (free_map_r[write_bank[w]] != '0));
  end

  for (genvar s = 0; s < WRITES; s++) begin : g_order_checks
    for (genvar t = s + 1; t < WRITES; t++) begin : g_pair
      a_order_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) order_r[s] != order_r[t]);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_lane_checks
    for (genvar w = 0; w < WRITES; w++) begin : g_lane
      a_lane_hit_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_hit_r[b][w] == (order_r[w] == BANK_W'(unsigned'(b))));
    end
  end

  a_margin_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(total_free_r) >= MARGIN);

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
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(total_free_r) <= BANKS * BANK_DEPTH);
`endif

endmodule
