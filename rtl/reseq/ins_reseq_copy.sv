// Cell copy to the output queue
module ins_reseq_copy
  import ins_pkg::*;
#(
    parameter  int NUM_PLANES = MAX_PLANES,
    parameter  int RELEASES   = 2,
    parameter  int DEPTH      = 8,
    parameter  int BANKS      = 8,
    parameter  int WINDOW     = 32,
    localparam int SLOT_W     = $clog2(RESEQ_CELLS),
    localparam int SENT_W     = $clog2(CELLS_PER_BEAT + 1),
    localparam int CNT_W      = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cell links written as cells arrive
    input logic [NUM_PLANES-1:0] i_link_valid,
    input logic [    SLOT_W-1:0] i_link_addr [NUM_PLANES],
    input logic [    SLOT_W-1:0] i_link_next [NUM_PLANES],

    // Released TLPs
    input  logic       [RELEASES-1:0] i_rel_valid,
    input  logic       [  SLOT_W-1:0] i_rel_slot    [RELEASES],
    input  cell_meta_t                i_rel_meta    [RELEASES],
    output logic       [   CNT_W-1:0] o_free_entries,

    // Buffer reads
    output logic [CELLS_PER_BEAT-1:0] o_rd_valid,
    output logic [        SLOT_W-1:0] o_rd_addr [CELLS_PER_BEAT],
    input  logic [CELLS_PER_BEAT-1:0] i_rd_grant,
    input  logic [        CELL_W-1:0] i_rd_data [CELLS_PER_BEAT],

    // Cells sent go back to the buffer
    output logic [CELLS_PER_BEAT-1:0] o_free_valid,
    output logic [        SLOT_W-1:0] o_free_addr [CELLS_PER_BEAT],

    // TLPs whose last cell has left
    output logic       [CELLS_PER_BEAT-1:0] o_done_valid,
    output cell_meta_t                      o_done_meta [CELLS_PER_BEAT],

    // Cells to the output queue
    output cell_t              o_tx_cell[CELLS_PER_BEAT],
    output logic  [SENT_W-1:0] o_sent   [       NUM_VCS][NUM_CLASSES]
);

  localparam int LANES = CELLS_PER_BEAT;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int BANK_W = $clog2(BANKS);
  localparam int WIN_W = $clog2(WINDOW);
  localparam int WIN_CNT_W = $clog2(WINDOW + 1);

  typedef struct packed {
    logic              first;
    logic              last;
    cell_meta_t        meta;
    logic [SLOT_W-1:0] addr;
  } cell_info_t;

  // Cell links
  logic       [   SLOT_W-1:0] link_r        [RESEQ_CELLS];

  // Queue of released TLPs
  logic       [   SLOT_W-1:0] entry_slot_r  [      DEPTH];
  cell_meta_t                 entry_meta_r  [      DEPTH];
  logic       [    PTR_W-1:0] rd_ptr_r;
  logic       [    PTR_W-1:0] rd_ptr_nxt;
  logic       [    PTR_W-1:0] wr_ptr_r;
  logic       [    PTR_W-1:0] wr_ptr_nxt;
  logic       [    CNT_W-1:0] count_r;
  logic       [    CNT_W-1:0] count_nxt;

  // Progress through the head TLP
  logic       [ NCELLS_W-1:0] index_r;
  logic       [ NCELLS_W-1:0] index_nxt;
  logic       [   SLOT_W-1:0] cur_addr_r;
  logic       [   SLOT_W-1:0] cur_addr_nxt;

  // Cells laid out this cycle
  logic       [    LANES-1:0] lane_valid;
  cell_info_t                 lane_info     [      LANES];
  logic       [   SLOT_W-1:0] head_addr     [    LANES+1];
  logic       [   SLOT_W-1:0] next_addr     [    LANES+1];
  cell_meta_t                 meta0;
  cell_meta_t                 meta1;
  int                         remain;
  int                         size1;
  int                         taken;
  logic                       pop_head;
  logic                       pop_next;

  // Reorder window of cells in release order
  cell_info_t                 win_info_r    [     WINDOW];
  logic       [   CELL_W-1:0] win_data_r    [     WINDOW];
  logic       [   WINDOW-1:0] win_have_r;
  logic       [   WINDOW-1:0] win_have_nxt;
  logic       [   WINDOW-1:0] win_busy_r;
  logic       [   WINDOW-1:0] win_busy_nxt;
  logic       [    WIN_W-1:0] win_head_r;
  logic       [    WIN_W-1:0] win_head_nxt;
  logic       [WIN_CNT_W-1:0] win_count_r;
  logic       [WIN_CNT_W-1:0] win_count_nxt;

  // Reads in flight, one cycle
  logic       [    LANES-1:0] port_used;
  logic       [    WIN_W-1:0] port_slot     [      LANES];
  logic       [    LANES-1:0] grant_r;
  logic       [    WIN_W-1:0] grant_slot_r  [      LANES];

  // Cells leaving this cycle
  int                         sending;

  // Record the link from each cell to the next, a register per cell
  for (genvar i = 0; i < RESEQ_CELLS; i++) begin : g_link
    always_ff @(posedge i_clk) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (i_link_valid[k] && (i_link_addr[k] == SLOT_W'(i))) begin
          link_r[i] <= i_link_next[k];
        end
      end
    end
  end

  // Lay the next cells of the two oldest TLPs out over the lanes
  always_comb begin
    logic [PTR_W-1:0] second;
    second = rd_ptr_r + 1'b1;
    meta0 = entry_meta_r[rd_ptr_r];
    meta1 = entry_meta_r[second];
    remain = (count_r >= 1) ? int'(meta0.ncells) - int'(index_r) : 0;
    size1 = (count_r >= 2) ? int'(meta1.ncells) : 0;

    head_addr[0] = (index_r == '0) ? entry_slot_r[rd_ptr_r] : cur_addr_r;
    next_addr[0] = entry_slot_r[second];
    for (int j = 1; j <= LANES; j++) begin
      head_addr[j] = link_r[head_addr[j-1]];
      next_addr[j] = link_r[next_addr[j-1]];
    end

    for (int j = 0; j < LANES; j++) begin
      lane_valid[j] = 1'b0;
      lane_info[j]  = '0;
      if (j < remain) begin
        lane_valid[j]      = 1'b1;
        lane_info[j].first = (int'(index_r) + j == 0);
        lane_info[j].last  = (int'(index_r) + j == int'(meta0.ncells) - 1);
        lane_info[j].meta  = meta0;
        lane_info[j].addr  = head_addr[j];
      end else if (j - remain < size1) begin
        lane_valid[j]      = 1'b1;
        lane_info[j].first = (j - remain == 0);
        lane_info[j].last  = (j - remain == size1 - 1);
        lane_info[j].meta  = meta1;
        lane_info[j].addr  = next_addr[j-remain];
      end
    end

    // Take as many as the window has room for
    taken = 0;
    for (int j = 0; j < LANES; j++) begin
      if (lane_valid[j] && (int'(win_count_r) + j < WINDOW) && taken == j) begin
        taken = j + 1;
      end
    end
  end

  // Step past the cells taken
  always_comb begin
    pop_head     = 1'b0;
    pop_next     = 1'b0;
    index_nxt    = index_r;
    cur_addr_nxt = cur_addr_r;
    if (count_r >= 1) begin
      if (taken < remain) begin
        index_nxt    = index_r + NCELLS_W'(taken);
        cur_addr_nxt = head_addr[taken];
      end else begin
        pop_head  = 1'b1;
        index_nxt = '0;
        if (size1 > 0 && taken - remain == size1) begin
          pop_next = 1'b1;
        end else if (taken > remain) begin
          index_nxt    = NCELLS_W'(taken - remain);
          cur_addr_nxt = next_addr[taken-remain];
        end
      end
    end
  end

  // Read the oldest waiting cells, one per bank
  always_comb begin
    logic [BANKS-1:0] bank_used;
    int               port;
    bank_used = '0;
    port_used = '0;
    port      = 0;
    for (int j = 0; j < LANES; j++) begin
      port_slot[j]  = '0;
      o_rd_valid[j] = 1'b0;
      o_rd_addr[j]  = '0;
    end
    for (int a = 0; a < WINDOW; a++) begin
      logic [ WIN_W-1:0] slot;
      logic [BANK_W-1:0] bank;
      slot = win_head_r + WIN_W'(a);
      bank = win_info_r[slot].addr[SLOT_W-1-:BANK_W];
      if ((a < int'(win_count_r)) && !win_have_r[slot] && !win_busy_r[slot] && !bank_used[bank] &&
          port < LANES) begin
        bank_used[bank]  = 1'b1;
        port_used[port]  = 1'b1;
        port_slot[port]  = slot;
        o_rd_valid[port] = 1'b1;
        o_rd_addr[port]  = win_info_r[slot].addr;
        port             = port + 1;
      end
    end
  end

  // Send the oldest cells whose data has arrived
  always_comb begin
    sending = 0;
    for (int j = 0; j < LANES; j++) begin
      if ((j < int'(win_count_r)) && win_have_r[win_head_r+WIN_W'(j)] && sending == j) begin
        sending = j + 1;
      end
    end
  end

  // Update the window
  always_comb begin
    win_have_nxt = win_have_r;
    win_busy_nxt = win_busy_r;
    for (int j = 0; j < LANES; j++) begin
      if (grant_r[j]) begin
        win_have_nxt[grant_slot_r[j]] = 1'b1;
        win_busy_nxt[grant_slot_r[j]] = 1'b0;
      end
      if (port_used[j] && i_rd_grant[j]) begin
        win_busy_nxt[port_slot[j]] = 1'b1;
      end
    end
    for (int j = 0; j < LANES; j++) begin
      if (j < sending) begin
        win_have_nxt[win_head_r+WIN_W'(j)] = 1'b0;
      end
    end
    win_head_nxt  = win_head_r + WIN_W'(sending);
    win_count_nxt = win_count_r + WIN_CNT_W'(taken) - WIN_CNT_W'(sending);
  end

  // Push released TLPs and pop laid-out ones
  always_comb begin
    logic [PTR_W-1:0] wr;
    wr        = wr_ptr_r;
    count_nxt = count_r - CNT_W'(pop_head) - CNT_W'(pop_next);
    for (int j = 0; j < RELEASES; j++) begin
      if (i_rel_valid[j]) begin
        wr        = wr + 1'b1;
        count_nxt = count_nxt + 1'b1;
      end
    end
    wr_ptr_nxt = wr;
    rd_ptr_nxt = rd_ptr_r + PTR_W'(pop_head) + PTR_W'(pop_next);
  end

  always_ff @(posedge i_clk) begin
    logic [PTR_W-1:0] wr;
    wr = wr_ptr_r;
    for (int j = 0; j < RELEASES; j++) begin
      if (i_rel_valid[j]) begin
        entry_slot_r[wr] <= i_rel_slot[j];
        entry_meta_r[wr] <= i_rel_meta[j];
        wr = wr + 1'b1;
      end
    end
  end

  // Window contents are qualified by the count and the have bits
  always_ff @(posedge i_clk) begin
    logic [WIN_W-1:0] tail;
    tail = win_head_r + WIN_W'(win_count_r);
    for (int j = 0; j < LANES; j++) begin
      if (j < taken) begin
        win_info_r[tail+WIN_W'(j)] <= lane_info[j];
      end
    end
  end

  // Capture read data into its window entry
  for (genvar i = 0; i < WINDOW; i++) begin : g_window
    always_ff @(posedge i_clk) begin
      for (int j = 0; j < LANES; j++) begin
        if (grant_r[j] && (grant_slot_r[j] == WIN_W'(i))) begin
          win_data_r[i] <= i_rd_data[j];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      grant_slot_r[j] <= port_slot[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r    <= '0;
      wr_ptr_r    <= '0;
      count_r     <= '0;
      index_r     <= '0;
      cur_addr_r  <= '0;
      win_have_r  <= '0;
      win_busy_r  <= '0;
      win_head_r  <= '0;
      win_count_r <= '0;
      grant_r     <= '0;
    end else begin
      rd_ptr_r    <= rd_ptr_nxt;
      wr_ptr_r    <= wr_ptr_nxt;
      count_r     <= count_nxt;
      index_r     <= index_nxt;
      cur_addr_r  <= cur_addr_nxt;
      win_have_r  <= win_have_nxt;
      win_busy_r  <= win_busy_nxt;
      win_head_r  <= win_head_nxt;
      win_count_r <= win_count_nxt;
      grant_r     <= port_used & i_rd_grant;
    end
  end

  // Drive the output lanes from the window
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        o_sent[v][c] = '0;
      end
    end
    for (int j = 0; j < LANES; j++) begin
      logic [WIN_W-1:0] slot;
      logic             send;
      slot               = win_head_r + WIN_W'(j);
      send               = (j < sending);
      o_tx_cell[j].valid = send;
      o_tx_cell[j].first = win_info_r[slot].first;
      o_tx_cell[j].last  = win_info_r[slot].last;
      o_tx_cell[j].meta  = win_info_r[slot].meta;
      o_tx_cell[j].data  = win_data_r[slot];
      o_free_valid[j]    = send;
      o_free_addr[j]     = win_info_r[slot].addr;
      o_done_valid[j]    = send && win_info_r[slot].last;
      o_done_meta[j]     = win_info_r[slot].meta;
      if (send) begin
        o_sent[win_info_r[slot].meta.vc][win_info_r[slot].meta.cls] =
            o_sent[win_info_r[slot].meta.vc][win_info_r[slot].meta.cls] + 1'b1;
      end
    end
  end

  assign o_free_entries = CNT_W'(DEPTH) - count_r;

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  a_pop_only_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CNT_W'(pop_head) + CNT_W'(pop_next)) <= count_r);
  a_window_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_count_r <= WIN_CNT_W'(WINDOW));
  for (genvar j = 0; j < LANES; j++) begin : g_chk_port
    a_read_lands_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant_r[j] |-> (win_busy_r[grant_slot_r[j]] && !win_have_r[grant_slot_r[j]]));
  end
`endif

endmodule
