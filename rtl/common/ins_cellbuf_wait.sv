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
  localparam int LANE_W = (WRITES > 1) ? $clog2(WRITES) : 1;
  localparam int READ_W = (READS > 1) ? $clog2(READS) : 1;

  // Cycles a write waits before it takes a bank ahead of the reads
  localparam int URGENT_WAIT = 2;

  // Free cells and bank preference
  logic [  BANK_DEPTH-1:0]             free_map       [ BANKS];
  logic [       BANKS-1:0]             bank_order        [ BANKS];

  // Write waiting state
  logic [             1:0]             wait_r         [WRITES];
  logic [      LANE_W-1:0]             lane_prio_r;
  logic [      WRITES-1:0]             urgent;
  logic [      WRITES-1:0]             normal;
  logic [      WRITES-1:0][WRITES-1:0] urgent_rank;
  logic [      WRITES-1:0][WRITES-1:0] normal_rank;

  // Places: the banks in order of preference
  logic [     INDEX_W-1:0]             first_free     [ BANKS];
  logic [       BANKS-1:0]             has_free;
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

  // Pick the n-th set place for every n below WRITES. A thermometer counts the
  // set places seen so far, so no adder sits in the path.
  function automatic logic [WRITES-1:0][BANKS-1:0] nth_place(input logic [BANKS-1:0] mask);
    logic [WRITES:0] seen;
    logic [WRITES-1:0][BANKS-1:0] pick;
    seen = '0;
    seen[0] = 1'b1;
    pick = '0;
    for (int place = 0; place < BANKS; place++) begin
      for (int n = 0; n < WRITES; n++) begin
        pick[n][place] = mask[place] && seen[n] && !seen[n+1];
      end
      if (mask[place]) begin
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

  ins_cellbuf_wait_free #(
      .BANKS     (BANKS),
      .BANK_DEPTH(BANK_DEPTH),
      .WRITES    (WRITES),
      .FREES     (FREES)
  ) u_free (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bank_written(bank_written),
      .i_write_taken (write_taken),
      .i_free_valid  (i_free_valid),
      .i_free_addr   (i_free_addr),
      .o_first_free  (first_free),
      .o_has_free    (has_free),
      .o_order       (bank_order),
      .o_free_map    (free_map),
      .o_free_cells  (o_free_cells)
  );

  // Lay out the places, the banks in order of preference
  always_comb begin
    for (int p = 0; p < BANKS; p++) begin
      place_free[p] = |(bank_order[p] & has_free);
      place_addr[p] = '0;
      for (int b = 0; b < BANKS; b++) begin
        bank_place[b][p] = bank_order[p][b];
        if (bank_order[p][b]) begin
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
        if (i_rd_valid[r] && bank_order[p][read_bank[r]]) begin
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

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < WRITES; w++) begin
        wait_r[w] <= '0;
      end
      lane_prio_r <= '0;
      read_prio_r <= '0;
      read_done_r <= '0;
    end else begin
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
`endif

endmodule
