// Cell copy to the output queue
module ins_reseq_copy
  import ins_pkg::*;
#(
    parameter  int RELEASES = 2,
    parameter  int DEPTH    = 8,
    parameter  int BANKS    = 8,
    parameter  int WINDOW   = 32,
    parameter  int FLIGHT   = COPY_FLIGHT_TLPS,
    localparam int SLOT_W   = $clog2(RESEQ_CELLS),
    localparam int SENT_W   = $clog2(CELLS_PER_BEAT + 1),
    localparam int CNT_W    = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Released TLPs with the addresses of their cells after the first
    input  logic       [RELEASES-1:0] i_rel_valid,
    input  logic       [  SLOT_W-1:0] i_rel_slot    [RELEASES],
    input  logic       [  SLOT_W-1:0] i_rel_cells   [RELEASES][MAX_TLP_CELLS-1],
    input  cell_meta_t                i_rel_meta    [RELEASES],
    output logic       [   CNT_W-1:0] o_free_entries,

    // Buffer reads
    output logic [CELLS_PER_BEAT-1:0] o_rd_valid,
    output logic [        SLOT_W-1:0] o_rd_addr      [CELLS_PER_BEAT],
    input  logic [CELLS_PER_BEAT-1:0] i_rd_grant,
    input  logic [CELLS_PER_BEAT-1:0] i_rd_data_valid,
    input  logic [        CELL_W-1:0] i_rd_data      [CELLS_PER_BEAT],

    // Cells sent go back to the buffer
    output logic [CELLS_PER_BEAT-1:0] o_free_valid,
    output logic [        SLOT_W-1:0] o_free_addr [CELLS_PER_BEAT],

    // TLPs whose last cell has left
    output logic       [CELLS_PER_BEAT-1:0] o_done_valid,
    output cell_meta_t                      o_done_meta [CELLS_PER_BEAT],

    // Cells to the output queue, taken all together while the queue is ready
    output cell_t              o_tx_cell [CELLS_PER_BEAT],
    input  logic               i_tx_ready,
    output logic  [SENT_W-1:0] o_sent    [       NUM_VCS][NUM_CLASSES]
);

  localparam int LANES = CELLS_PER_BEAT;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int WIN_W = $clog2(WINDOW);
  localparam int WIN_CNT_W = $clog2(WINDOW + 1);
  localparam int FLIGHT_W = $clog2(FLIGHT + 1);
  localparam int BANK_W = $clog2(BANKS);

  typedef struct packed {
    logic [SLOT_W-1:0]                    slot;
    logic [MAX_TLP_CELLS-2:0][SLOT_W-1:0] cells;
    cell_meta_t                           meta;
  } entry_t;

  typedef struct packed {
    logic              first;
    logic              last;
    cell_meta_t        meta;
    logic [BANKS-1:0]  bank;
    logic [SLOT_W-1:0] addr;
  } cell_info_t;

  // Queue of released TLPs
  entry_t                       entry_r        [   DEPTH];
  logic       [      PTR_W-1:0] rd_ptr_r;
  logic       [      PTR_W-1:0] rd_ptr_nxt;
  logic       [      PTR_W-1:0] wr_ptr_r;
  logic       [      PTR_W-1:0] wr_ptr_nxt;
  logic       [      CNT_W-1:0] count_r;
  logic       [      CNT_W-1:0] count_nxt;

  // Progress through the oldest TLP
  logic       [   NCELLS_W-1:0] index_r;
  logic       [   NCELLS_W-1:0] index_nxt;

  // Cells laid out this cycle
  entry_t                       arriving       [RELEASES];
  entry_t                       head0;
  entry_t                       head1;
  logic                         have0;
  logic                         have1;
  logic       [      LANES-1:0] lane_valid;
  cell_info_t                   lane_info      [   LANES];
  int                           remain;
  int                           size1;
  int                           taken;
  logic                         pop_head;
  logic                         pop_next;

  // Window of cells in release order
  cell_info_t                   win_info_r     [  WINDOW];
  logic       [     CELL_W-1:0] win_data_r     [  WINDOW];
  logic       [     WINDOW-1:0] win_have_r;
  logic       [     WINDOW-1:0] win_have_nxt;
  logic       [     WINDOW-1:0] win_busy_r;
  logic       [     WINDOW-1:0] win_busy_nxt;
  logic       [      WIN_W-1:0] win_head_r;
  logic       [      WIN_W-1:0] win_head_nxt;
  logic       [  WIN_CNT_W-1:0] win_count_r;
  logic       [  WIN_CNT_W-1:0] win_count_nxt;

  // Read choice per bank
  logic       [     WINDOW-1:0] unread_r;
  logic       [     WINDOW-1:0] unread_nxt;
  logic       [     WINDOW-1:0] from_head_r;
  logic       [     WINDOW-1:0] from_head_nxt;
  logic       [     WINDOW-1:0] chosen;
  logic       [     SLOT_W-1:0] win_addr       [  WINDOW];
  logic       [      BANKS-1:0] win_bank       [  WINDOW];

  // Entries at the head, one-hot per lane, and what they hold
  logic       [     WINDOW-1:0] head_lane_r    [   LANES];
  logic       [     WINDOW-1:0] head_lane_nxt  [   LANES];
  logic       [      LANES-1:0] head_have;
  cell_info_t                   head_info      [   LANES];
  logic       [     CELL_W-1:0] head_data      [   LANES];
  logic       [      LANES-1:0] choose;
  logic       [      WIN_W-1:0] choose_slot    [   LANES];
  logic       [     SLOT_W-1:0] choose_addr    [   LANES];
  logic       [      LANES-1:0] issue_r;
  logic       [      WIN_W-1:0] issue_slot_r   [   LANES];
  logic       [     SLOT_W-1:0] issue_addr_r   [   LANES];
  logic       [      LANES-1:0] lost_r;
  logic       [      WIN_W-1:0] lost_slot_r    [   LANES];
  logic       [      LANES-1:0] port_used;
  logic       [      WIN_W-1:0] port_slot      [   LANES];
  logic       [      LANES-1:0] grant_r;
  logic       [      WIN_W-1:0] grant_slot_r   [   LANES];

  // Cells leaving this cycle
  int                           offered;
  int                           sending;

  // TLPs released whose first cell has not been handed over
  logic       [   FLIGHT_W-1:0] flight_r;
  logic       [   FLIGHT_W-1:0] flight_nxt;
  logic       [      LANES-1:0] first_sent;
  logic       [      CNT_W-1:0] free_entries_r;

  // Address of cell i of a queued TLP
  function automatic logic [SLOT_W-1:0] cell_addr(input logic [SLOT_W-1:0] slot,
                                                  input logic [MAX_TLP_CELLS-2:0][SLOT_W-1:0] rest,
                                                  input int index);
    logic [SLOT_W-1:0] addr;
    addr = slot;
    for (int i = 1; i < MAX_TLP_CELLS; i++) begin
      if (index == i) begin
        addr = rest[i-1];
      end
    end
    return addr;
  endfunction

  // Line up the queued TLPs and, behind them, the ones released this cycle, so that a
  // release into an empty queue is laid out at once
  always_comb begin
    int held;
    held = int'(count_r);
    for (int j = 0; j < RELEASES; j++) begin
      arriving[j].slot = i_rel_slot[j];
      arriving[j].meta = i_rel_meta[j];
      for (int i = 0; i < MAX_TLP_CELLS - 1; i++) begin
        arriving[j].cells[i] = i_rel_cells[j][i];
      end
    end
    head0 = entry_r[rd_ptr_r];
    head1 = entry_r[rd_ptr_r+1'b1];
    have0 = (held >= 1);
    have1 = (held >= 2);
    if (held == 0) begin
      head0 = i_rel_valid[0] ? arriving[0] : arriving[1];
      head1 = arriving[1];
      have0 = (i_rel_valid != '0);
      have1 = (i_rel_valid == 2'b11);
    end else if (held == 1) begin
      head1 = i_rel_valid[0] ? arriving[0] : arriving[1];
      have1 = (i_rel_valid != '0);
    end
  end

  // Lay the next cells of the two oldest TLPs out over the lanes
  always_comb begin
    remain = have0 ? int'(head0.meta.ncells) - int'(index_r) : 0;
    size1  = have1 ? int'(head1.meta.ncells) : 0;
    for (int j = 0; j < LANES; j++) begin
      lane_valid[j] = 1'b0;
      lane_info[j]  = '0;
      if (j < remain) begin
        lane_valid[j]      = 1'b1;
        lane_info[j].first = (int'(index_r) + j == 0);
        lane_info[j].last  = (int'(index_r) + j == int'(head0.meta.ncells) - 1);
        lane_info[j].meta  = head0.meta;
        lane_info[j].addr  = cell_addr(head0.slot, head0.cells, int'(index_r) + j);
        lane_info[j].bank  = BANKS'(1) << lane_info[j].addr[SLOT_W-1-:BANK_W];
      end else if (j - remain < size1) begin
        lane_valid[j]      = 1'b1;
        lane_info[j].first = (j - remain == 0);
        lane_info[j].last  = (j - remain == size1 - 1);
        lane_info[j].meta  = head1.meta;
        lane_info[j].addr  = cell_addr(head1.slot, head1.cells, j - remain);
        lane_info[j].bank  = BANKS'(1) << lane_info[j].addr[SLOT_W-1-:BANK_W];
      end
    end

    // Take as many as the window has room for
    taken = 0;
    for (int j = 0; j < LANES; j++) begin
      if (lane_valid[j] && (int'(win_count_r) + j < WINDOW)) begin
        taken = j + 1;
      end
    end
  end

  // Step past the cells taken
  always_comb begin
    pop_head  = 1'b0;
    pop_next  = 1'b0;
    index_nxt = index_r;
    if (have0) begin
      if (taken < remain) begin
        index_nxt = index_r + NCELLS_W'(taken);
      end else begin
        pop_head  = 1'b1;
        index_nxt = '0;
        if (size1 > 0 && taken - remain == size1) begin
          pop_next = 1'b1;
        end else if (taken > remain) begin
          index_nxt = NCELLS_W'(taken - remain);
        end
      end
    end
  end

  // Choose the reads
  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      win_addr[i] = win_info_r[i].addr;
      win_bank[i] = win_info_r[i].bank;
    end
  end

  ins_reseq_copy_pick #(
      .BANKS (BANKS),
      .WINDOW(WINDOW)
  ) u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_unread     (unread_r),
      .i_from_head  (from_head_r),
      .i_addr       (win_addr),
      .i_bank       (win_bank),
      .o_chosen     (chosen),
      .o_choose     (choose),
      .o_choose_slot(choose_slot),
      .o_choose_addr(choose_addr)
  );

  // Issue the chosen reads from registers in the next cycle. A chosen entry counts as busy
  // from its choice. A read that loses its bank frees its entry a cycle later, so that the
  // grant only goes into registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= '0;
      lost_r  <= '0;
    end else begin
      issue_r <= choose;
      lost_r  <= port_used & ~i_rd_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LANES; p++) begin
      lost_slot_r[p] <= port_slot[p];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LANES; p++) begin
      issue_slot_r[p] <= choose_slot[p];
      issue_addr_r[p] <= choose_addr[p];
    end
  end

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      port_used[p]  = issue_r[p];
      port_slot[p]  = issue_slot_r[p];
      o_rd_valid[p] = issue_r[p];
      o_rd_addr[p]  = issue_addr_r[p];
    end
  end

  // Mark the entries still to read for the next cycle
  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      logic [WIN_W-1:0] age;
      age = WIN_W'(i) - win_head_nxt;
      unread_nxt[i] = ({1'b0, age} < win_count_nxt) && !win_have_nxt[i] && !win_busy_nxt[i];
    end
  end

  // Select the head entries with the registered one-hot lanes
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      head_have[j] = |(win_have_r & head_lane_r[j]);
      head_info[j] = '0;
      head_data[j] = '0;
      for (int i = 0; i < WINDOW; i++) begin
        if (head_lane_r[j][i]) begin
          head_info[j] = head_info[j] | win_info_r[i];
          head_data[j] = head_data[j] | win_data_r[i];
        end
      end
    end
  end

  // Offer the oldest cells whose data has arrived
  always_comb begin
    offered = 0;
    for (int j = 0; j < LANES; j++) begin
      if ((j < int'(win_count_r)) && head_have[j] && (offered == j)) begin
        offered = j + 1;
      end
    end
    sending = i_tx_ready ? offered : 0;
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
      if (lost_r[j]) begin
        win_busy_nxt[lost_slot_r[j]] = 1'b0;
      end
    end
    win_busy_nxt = win_busy_nxt | chosen;
    for (int j = 0; j < LANES; j++) begin
      if (j < sending) begin
        win_have_nxt = win_have_nxt & ~head_lane_r[j];
      end
    end
    win_head_nxt  = win_head_r + WIN_W'(sending);
    win_count_nxt = win_count_r + WIN_CNT_W'(taken) - WIN_CNT_W'(sending);
    for (int i = 0; i < WINDOW; i++) begin
      from_head_nxt[i] = (WIN_W'(i) >= win_head_nxt);
    end
    for (int j = 0; j < LANES; j++) begin
      head_lane_nxt[j] = WINDOW'(1) << (win_head_nxt + WIN_W'(j));
    end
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

  // Queue entries are qualified by the count
  always_ff @(posedge i_clk) begin
    logic [PTR_W-1:0] wr;
    wr = wr_ptr_r;
    for (int j = 0; j < RELEASES; j++) begin
      if (i_rel_valid[j]) begin
        entry_r[wr].slot <= i_rel_slot[j];
        entry_r[wr].meta <= i_rel_meta[j];
        for (int i = 0; i < MAX_TLP_CELLS - 1; i++) begin
          entry_r[wr].cells[i] <= i_rel_cells[j][i];
        end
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
      win_have_r  <= '0;
      win_busy_r  <= '0;
      win_head_r  <= '0;
      from_head_r <= '1;
      for (int j = 0; j < LANES; j++) begin
        head_lane_r[j] <= WINDOW'(1) << j;
      end
      win_count_r <= '0;
      grant_r     <= '0;
      unread_r    <= '0;
    end else begin
      rd_ptr_r    <= rd_ptr_nxt;
      wr_ptr_r    <= wr_ptr_nxt;
      count_r     <= count_nxt;
      index_r     <= index_nxt;
      win_have_r  <= win_have_nxt;
      win_busy_r  <= win_busy_nxt;
      win_head_r  <= win_head_nxt;
      from_head_r <= from_head_nxt;
      head_lane_r <= head_lane_nxt;
      win_count_r <= win_count_nxt;
      grant_r     <= port_used & i_rd_grant;
      unread_r    <= unread_nxt;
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
      logic send;
      send               = (j < sending);
      o_tx_cell[j].valid = (j < offered);
      o_tx_cell[j].first = head_info[j].first;
      o_tx_cell[j].last  = head_info[j].last;
      o_tx_cell[j].meta  = head_info[j].meta;
      o_tx_cell[j].data  = head_data[j];
      o_free_valid[j]    = send;
      o_free_addr[j]     = head_info[j].addr;
      o_done_valid[j]    = send && head_info[j].last;
      o_done_meta[j]     = head_info[j].meta;
      if (send) begin
        o_sent[head_info[j].meta.vc][head_info[j].meta.cls] =
            o_sent[head_info[j].meta.vc][head_info[j].meta.cls] + 1'b1;
      end
    end
  end

  // Count the TLPs in flight. The output queue counts a TLP from its first cell on.
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      first_sent[j] = (j < sending) && head_info[j].first;
    end
    flight_nxt = flight_r;
    for (int j = 0; j < RELEASES; j++) begin
      flight_nxt = flight_nxt + FLIGHT_W'(i_rel_valid[j]);
    end
    for (int j = 0; j < LANES; j++) begin
      flight_nxt = flight_nxt - FLIGHT_W'(first_sent[j]);
    end
  end

  // Offer the lesser of the free queue entries and the flight allowance from a register. The
  // queue entries come from the count before this cycle's layout, so an entry frees a cycle
  // late and the descriptor read stays off the release decision's path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r       <= '0;
      free_entries_r <= CNT_W'((DEPTH < FLIGHT) ? DEPTH : FLIGHT);
    end else begin
      int queue_left;
      int flight_left;
      queue_left  = DEPTH - int'(count_r) - int'($countones(i_rel_valid));
      flight_left = FLIGHT - int'(flight_nxt);
      flight_r       <= flight_nxt;
      free_entries_r <= CNT_W'((queue_left < flight_left) ? queue_left : flight_left);
    end
  end

  assign o_free_entries = free_entries_r;

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  a_pop_only_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CNT_W'(pop_head) + CNT_W'(pop_next)) <= count_r + CNT_W'($countones(
      i_rel_valid
  )));
  a_releases_in_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_valid[1] |-> i_rel_valid[0]);
  for (genvar j = 0; j < LANES; j++) begin : g_chk_head
    a_head_lane_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_lane_r[j] == (WINDOW'(1) << (win_head_r + WIN_W'(j))));
  end
  a_from_head_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      from_head_r == ~((WINDOW'(1) << win_head_r) - 1'b1));
  a_flight_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(flight_r) <= FLIGHT);
  a_window_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_count_r <= WIN_CNT_W'(WINDOW));
  a_offer_held_while_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (offered > 0) && !i_tx_ready |=> (offered >= $past(
      offered
  )));
  for (genvar j = 0; j < LANES; j++) begin : g_chk_port
    a_read_lands_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant_r[j] |-> (win_busy_r[grant_slot_r[j]] && !win_have_r[grant_slot_r[j]]));
    a_read_data_follows_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_data_valid[j] == grant_r[j]);
  end
`endif

endmodule
