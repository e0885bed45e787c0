// Transmit output stage
module ins_tx_out
  import ins_pkg::*;
  import ins_tx_pkg::*;
#(
    parameter int  WINDOW    = 12,
    parameter int  UR_DEPTH  = 2,
    localparam int WIN_PTR_W = $clog2(WINDOW),
    localparam int WIN_CNT_W = $clog2(WINDOW + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Picked TLPs
    input  logic                 i_job_valid,
    input  tx_job_t              i_job,
    input  logic    [CELL_W-1:0] i_job_data,
    output logic                 o_job_ready,

    // Cell lists of the waiting pick, by bank, a cycle after the read
    output logic                          o_list_re,
    output logic     [       QUEUE_W-1:0] o_list_queue,
    output logic     [TXQ_DESC_PTR_W-1:0] o_list_place,
    input  tx_list_t                      i_list      [LIST_BANKS],

    // Cell buffer reads and frees
    output logic [CELLS_PER_BEAT-1:0] o_rd_valid,
    output logic [    TXQ_ADDR_W-1:0] o_rd_addr      [CELLS_PER_BEAT],
    input  logic [CELLS_PER_BEAT-1:0] i_rd_grant,
    input  logic [CELLS_PER_BEAT-1:0] i_rd_data_valid,
    input  logic [        CELL_W-1:0] i_rd_data      [CELLS_PER_BEAT],
    output logic [CELLS_PER_BEAT-1:0] o_free_valid,
    output logic [    TXQ_ADDR_W-1:0] o_free_addr    [CELLS_PER_BEAT],
    output logic [       QUEUE_W-1:0] o_free_queue   [CELLS_PER_BEAT],

    // Link state
    input logic i_link_up,
    input logic i_link_fall,

    // Link transmit beat
    output logic                              o_tx_valid,
    output logic [  BEAT_W-1:0]               o_tx_data,
    output logic [NUM_SEGS-1:0]               o_tx_sop,
    output logic [NUM_SEGS-1:0]               o_tx_eop,
    output logic [NUM_SEGS-1:0][DW_IDX_W-1:0] o_tx_eop_dw,
    input  logic                              i_tx_ready,

    // Discarded requests for UR completion
    output tx_ur_t o_ur,
    input  logic   i_ur_ready,

    // Counts for this cycle
    output logic [1:0] o_sent_tlps,
    output logic [7:0] o_sent_dwords,
    output logic [2:0] o_dropped
);

  localparam int LANES = CELLS_PER_BEAT;
  localparam int GROUP_W = $clog2(LANES);
  localparam int UR_W = PORT_W + HDR_W;
  localparam int WIN_SLOTS = 1 << WIN_PTR_W;
  localparam int LIST_SLOTS = 1 << NCELLS_W;

  // Pick waiting for its cell lists
  logic                                     pend_valid_r;
  logic                                     pend_fresh_r;
  tx_job_t                                  pend_r;
  logic     [     CELL_W-1:0]               pend_data_r;
  logic                                     pend_move;
  logic                                     local_room;
  logic                                     local_write;
  logic     [  WIN_PTR_W-1:0]               local_place;

  // Job being fetched, with the cell lists of its TLPs
  logic                                     job_valid_r;
  logic                                     job_first_r;
  // A fetched job is never local, so its local flag and dword count are not read
  /* verilator lint_off UNUSEDSIGNAL */
  tx_job_t                                  job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  tx_list_t                                 list_a_r;
  tx_list_t                                 list_b_r;
  tx_list_t                                 list_a;
  tx_list_t                                 list_b;
  logic     [ LIST_SLOTS-1:0][TXQ_ADDR_W-1:0] cells_a;
  logic     [ LIST_SLOTS-1:0][TXQ_ADDR_W-1:0] cells_b;
  logic     [ TXQ_ADDR_W-1:0]               fetch_addr     [   LANES];
  logic     [JOB_CELLS_W-1:0]               job_next_r;
  logic     [JOB_CELLS_W-1:0]               job_total;
  logic     [JOB_CELLS_W-1:0]               job_left;
  logic     [            2:0]               fetch_count;
  logic                                     job_done;

  // Window of cells in leaving order
  tx_slot_t                                 slot_r         [  WINDOW];
  logic     [     WINDOW-1:0][  CELL_W-1:0] slot_data_r;
  logic     [     WINDOW-1:0]               slot_fetched_r;
  logic     [     WINDOW-1:0]               slot_arriving;
  tx_slot_t                                 slot_view      [WIN_SLOTS];
  logic     [  WIN_SLOTS-1:0][  CELL_W-1:0] slot_data_view;
  logic     [  WIN_SLOTS-1:0]               slot_fetched_view;
  logic     [  WIN_PTR_W-1:0]               win_head_r;
  logic     [  WIN_PTR_W-1:0]               win_tail_r;
  logic     [  WIN_CNT_W-1:0]               win_count_r;
  logic     [  WIN_CNT_W-1:0]               win_free;

  // Reads chosen, requested and in flight
  logic     [  WIN_PTR_W-1:0]               rd_slot        [   LANES];
  logic     [      LANES-1:0]               rd_found;
  logic     [     WINDOW-1:0]               rd_onehot      [   LANES];
  logic     [ TXQ_ADDR_W-1:0]               rd_addr        [   LANES];
  logic     [      LANES-1:0]               req_valid_r;
  logic     [  WIN_PTR_W-1:0]               req_slot_r     [   LANES];
  logic     [ TXQ_ADDR_W-1:0]               req_addr_r     [   LANES];
  logic     [     WINDOW-1:0]               slot_req_r;
  logic     [     WINDOW-1:0]               slot_need;
  logic     [     WINDOW-1:0]               slot_late;
  logic     [    GROUP_W-1:0]               slot_group     [  WINDOW];
  logic     [  WIN_PTR_W-1:0]               rd_slot_r      [   LANES];

  // Head of the window
  tx_slot_t                                 head_slot      [   LANES];
  logic     [     CELL_W-1:0]               head_data      [   LANES];
  logic     [      LANES-1:0]               head_avail;
  logic     [     CELL_W-1:0]               rd_cell        [   LANES];

  // Segment choice
  logic     [            1:0]               a_cells;
  logic                                     a_ok;
  logic                                     a_ends;
  logic                                     a_discard;
  logic                                     a_ur;
  // Only the framing fields of the second segment's cells are read
  /* verilator lint_off UNUSEDSIGNAL */
  tx_slot_t                                 b_slot;
  tx_slot_t                                 b_next_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     b_avail;
  logic                                     b_next_avail;
  logic     [     CELL_W-1:0]               b_data;
  logic     [     CELL_W-1:0]               b_next_data;
  logic     [            1:0]               b_cells;
  logic                                     b_ok;
  logic                                     b_ends;
  logic                                     b_discard;
  logic                                     b_ur;
  logic                                     take_a;
  logic                                     take_b;
  logic                                     send;
  logic     [            2:0]               pop_count;
  logic                                     sink_ur;
  logic     [            2:0]               sink_drops;

  // Output register
  logic                                     out_valid_r;
  logic                                     out_stale_r;
  logic     [     BEAT_W-1:0]               out_data_r;
  logic     [   NUM_SEGS-1:0]               out_sop_r;
  logic     [   NUM_SEGS-1:0]               out_eop_r;
  logic     [   NUM_SEGS-1:0][DW_IDX_W-1:0] out_eop_dw_r;
  logic     [   NUM_SEGS-1:0]               out_np_r;
  logic                                     out_second_r;
  logic     [     PORT_W-1:0]               out_src_r      [NUM_SEGS];
  logic                                     out_ready;
  logic                                     flush;
  logic                                     flush_ur;
  logic                                     flush_seg;
  logic     [            2:0]               flush_drops;

  // UR queue
  logic                                     ur_push;
  logic     [       UR_W-1:0]               ur_push_data;
  logic                                     ur_empty;
  logic                                     ur_full;
  logic     [       UR_W-1:0]               ur_head;

  // Hold the pick while its cell lists are read. The pick frees its places, so the read is
  // made in its first cycle, before a later TLP of the queue can take them. The answer
  // holds until the next pick's read, which comes after this one has moved on and used it.
  // A local TLP goes from the holding register straight into the window, behind the last
  // cells of the job before it. Its room is judged from the count alone, so that the
  // fetch count stays off the pick's ready.
  assign local_room   = int'(win_count_r) <= WINDOW - 1 - LANES;
  assign pend_move    = pend_valid_r && (!job_valid_r || job_done) &&
                        (!pend_r.local_tlp || local_room);
  assign local_write  = pend_move && pend_r.local_tlp;
  assign local_place  = win_add(win_tail_r, int'(fetch_count));
  assign o_job_ready  = !pend_valid_r || pend_move;
  assign o_list_re    = pend_fresh_r && !pend_r.local_tlp;
  assign o_list_queue = pend_r.queue_id;
  assign o_list_place = pend_r.place;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
      pend_fresh_r <= 1'b0;
    end else if (o_job_ready) begin
      pend_valid_r <= i_job_valid;
      pend_fresh_r <= i_job_valid;
    end else begin
      pend_fresh_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_job_ready && i_job_valid) begin
      pend_r      <= i_job;
      pend_data_r <= i_job_data;
      if (i_link_fall) begin
        pend_r.discard <= 1'b1;
      end
    end else if (i_link_fall) begin
      pend_r.discard <= 1'b1;
    end
  end

  // Take the lists from the RAM in the job's first cycle, and from registers after it
  assign list_a = job_first_r ? i_list[job_r.place[0]] : list_a_r;
  assign list_b = job_first_r ? i_list[!job_r.place[0]] : list_b_r;

  always_ff @(posedge i_clk) begin
    if (job_first_r) begin
      list_a_r <= list_a;
      list_b_r <= list_b;
    end
  end

  // Read lists and window places through views padded to a power of two with zeros, so
  // that no index can read past the end of an array
  assign cells_a = (LIST_SLOTS * TXQ_ADDR_W)'(list_a.cells);
  assign cells_b = (LIST_SLOTS * TXQ_ADDR_W)'(list_b.cells);
  assign slot_data_view = (WIN_SLOTS * CELL_W)'(slot_data_r);
  assign slot_fetched_view = WIN_SLOTS'(slot_fetched_r);

  for (genvar j = 0; j < WIN_SLOTS; j++) begin : g_view
    if (j < WINDOW) begin : g_place
      assign slot_view[j] = slot_r[j];
    end else begin : g_pad
      assign slot_view[j] = '0;
    end
  end

  // Look up the addresses of the next four cells of the job
  always_comb begin
    for (int c = 0; c < LANES; c++) begin
      logic [JOB_CELLS_W-1:0] index;
      index = job_next_r + JOB_CELLS_W'(unsigned'(c));
      if (index < JOB_CELLS_W'(job_r.ncells)) begin
        fetch_addr[c] = cells_a[index[NCELLS_W-1:0]];
      end else begin
        fetch_addr[c] = cells_b[NCELLS_W'(index - JOB_CELLS_W'(job_r.ncells))];
      end
    end
  end

  // Step a window place, which wraps at the window size
  function automatic logic [WIN_PTR_W-1:0] win_add(input logic [WIN_PTR_W-1:0] place,
                                                   input int step);
    int sum;
    sum = int'(place) + step;
    return WIN_PTR_W'((sum >= WINDOW) ? sum - WINDOW : sum);
  endfunction

  // Fetch up to four cells of the job a cycle
  assign win_free  = WIN_CNT_W'(WINDOW) - win_count_r;
  assign job_total = JOB_CELLS_W'(job_r.ncells) + (job_r.pair ? JOB_CELLS_W'(job_r.ncells_b) : '0);
  assign job_left  = job_total - job_next_r;

  always_comb begin
    fetch_count = '0;
    if (job_valid_r) begin
      fetch_count = (job_left > JOB_CELLS_W'(LANES)) ? 3'(LANES) : 3'(job_left);
      if (32'(fetch_count) > 32'(win_free)) begin
        fetch_count = 3'(win_free);
      end
    end
  end

  assign job_done = job_valid_r && (JOB_CELLS_W'(fetch_count) == job_left);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      job_first_r <= 1'b0;
      job_next_r  <= '0;
    end else if (!job_valid_r || job_done) begin
      job_valid_r <= pend_move && !pend_r.local_tlp;
      job_first_r <= pend_move && !pend_r.local_tlp;
      job_next_r  <= '0;
    end else begin
      job_first_r <= 1'b0;
      job_next_r  <= job_next_r + JOB_CELLS_W'(fetch_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pend_move && !pend_r.local_tlp) begin
      job_r <= pend_r;
      if (i_link_fall) begin
        job_r.discard <= 1'b1;
      end
    end else if (i_link_fall) begin
      job_r.discard <= 1'b1;
    end
  end

  // Find the places that still need a read. A granted read returns its data in the next
  // cycle, so a place is in flight exactly while its data arrives, and the grant itself
  // reaches only the read slot registers.
  always_comb begin
    slot_arriving = '0;
    for (int l = 0; l < LANES; l++) begin
      if (i_rd_data_valid[l]) begin
        slot_arriving[rd_slot_r[l]] = 1'b1;
      end
    end
    for (int j = 0; j < WINDOW; j++) begin
      logic [WIN_PTR_W-1:0] age;
      age = (WIN_PTR_W'(unsigned'(j)) >= win_head_r) ? WIN_PTR_W'(unsigned'(j)) - win_head_r :
                                                       WIN_PTR_W'(j + WINDOW) - win_head_r;
      slot_need[j] = (WIN_CNT_W'(age) < win_count_r) && !slot_fetched_r[j] && !slot_arriving[j] &&
                     !slot_req_r[j];
      slot_late[j] = WIN_PTR_W'(unsigned'(j)) >= win_head_r;
      slot_group[j] = slot_r[j].addr[TXQ_ADDR_W-1-:GROUP_W];
    end
  end

  // Choose for reader l the oldest cell in banks 2l and 2l+1, so readers never meet on a
  // bank. The choice is registered before it goes to the cell store, to keep the window
  // search and the store's bank arbitration in separate cycles. The address is selected
  // by the one-hot result of the search, which is encoded only for the registers.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [WINDOW-1:0] candidate;
      logic [WINDOW-1:0] late_candidate;
      candidate = '0;
      for (int j = 0; j < WINDOW; j++) begin
        candidate[j] = slot_need[j] && (slot_group[j] == GROUP_W'(unsigned'(l)));
      end
      late_candidate = candidate & slot_late;
      rd_found[l]    = (candidate != '0);
      rd_onehot[l]   = (late_candidate != '0) ? late_candidate & (~late_candidate + 1'b1) :
                                                candidate & (~candidate + 1'b1);
      rd_slot[l]     = '0;
      rd_addr[l]     = '0;
      for (int j = 0; j < WINDOW; j++) begin
        if (rd_onehot[l][j]) begin
          rd_slot[l] = WIN_PTR_W'(unsigned'(j));
        end
        rd_addr[l] = rd_addr[l] | (slot_r[j].addr & {TXQ_ADDR_W{rd_onehot[l][j]}});
      end

      // Take a cell being fetched this cycle when the window has none for this reader
      if (!rd_found[l]) begin
        for (int c = LANES - 1; c >= 0; c--) begin
          if ((c < int'(fetch_count)) &&
              (fetch_addr[c][TXQ_ADDR_W-1-:GROUP_W] == GROUP_W'(unsigned'(l)))) begin
            rd_found[l] = 1'b1;
            rd_slot[l]  = win_add(win_tail_r, c);
            rd_addr[l]  = fetch_addr[c];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= '0;
      slot_req_r  <= '0;
    end else begin
      logic [WINDOW-1:0] requested;
      requested = '0;
      for (int l = 0; l < LANES; l++) begin
        if (rd_found[l]) begin
          requested[rd_slot[l]] = 1'b1;
        end
      end
      req_valid_r <= rd_found;
      slot_req_r  <= requested;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      req_slot_r[l] <= rd_slot[l];
      req_addr_r[l] <= rd_addr[l];
    end
  end

  assign o_rd_valid = req_valid_r;
  assign o_rd_addr  = req_addr_r;

  // Return read cells to their bank
  for (genvar l = 0; l < LANES; l++) begin : g_free
    assign o_free_valid[l] = i_rd_data_valid[l];
    assign o_free_addr[l]  = slot_view[rd_slot_r[l]].addr;
    assign o_free_queue[l] = slot_view[rd_slot_r[l]].queue_id;
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (i_rd_grant[l]) begin
        rd_slot_r[l] <= req_slot_r[l];
      end
    end
  end

  // Apply the INTx code rewrite to returning cells
  for (genvar l = 0; l < LANES; l++) begin : g_edit
    always_comb begin
      rd_cell[l] = i_rd_data[l];
      if (slot_view[rd_slot_r[l]].edit && slot_view[rd_slot_r[l]].first) begin
        rd_cell[l][39:32] = slot_view[rd_slot_r[l]].code;
      end
    end
  end

  // Look at the four oldest cells, taking returning read data straight through
  for (genvar j = 0; j < LANES; j++) begin : g_head
    logic [WIN_PTR_W-1:0] idx;
    assign idx          = win_add(win_head_r, j);
    assign head_slot[j] = slot_view[idx];
    always_comb begin
      logic arriving;
      arriving     = 1'b0;
      head_data[j] = slot_data_view[idx];
      for (int l = 0; l < LANES; l++) begin
        if (i_rd_data_valid[l] && (rd_slot_r[l] == idx)) begin
          arriving     = 1'b1;
          head_data[j] = rd_cell[l];
        end
      end
      head_avail[j] = (j < int'(win_count_r)) && (slot_fetched_view[idx] || arriving);
    end
  end

  // Form the first segment, and a second one when it fits
  always_comb begin
    a_cells = head_slot[0].last ? 2'd1 : 2'd2;
    a_ok = head_avail[0] && (head_slot[0].last || head_avail[1]);
    a_ends = head_slot[0].last || head_slot[1].last;
    a_discard = head_slot[0].discard || !i_link_up;
    a_ur = head_slot[0].first && (head_slot[0].cls == CLS_NP) && !head_slot[0].local_tlp;
    b_slot       = a_cells[1] ? head_slot[2] : head_slot[1];
    b_next_slot  = a_cells[1] ? head_slot[3] : head_slot[2];
    b_avail      = a_cells[1] ? head_avail[2] : head_avail[1];
    b_next_avail = a_cells[1] ? head_avail[3] : head_avail[2];
    b_data       = a_cells[1] ? head_data[2] : head_data[1];
    b_next_data  = a_cells[1] ? head_data[3] : head_data[2];
    b_cells = b_slot.last ? 2'd1 : 2'd2;
    b_ok = b_avail && (b_slot.last || b_next_avail);
    b_ends = b_slot.last || b_next_slot.last;
    b_discard = b_slot.discard || !i_link_up;
    b_ur      = b_slot.first && (b_slot.cls == CLS_NP) &&
                !b_slot.local_tlp;

    take_a = 1'b0;
    take_b = 1'b0;
    send = 1'b0;
    if (a_ok && !a_discard) begin
      // A continuing TLP needs its next segment in the same beat
      if (out_ready && !flush && (a_ends || (b_ok && !b_discard))) begin
        take_a = 1'b1;
        send   = 1'b1;
        take_b = b_ok && !b_discard;
      end
    end else if (a_ok && !flush && !(a_ur && ur_full)) begin
      take_a = 1'b1;
      take_b = b_ok && b_discard && !(b_ur && (a_ur || ur_full));
    end

    pop_count = '0;
    if (take_a) begin
      pop_count = 3'(a_cells);
    end
    if (take_b) begin
      pop_count = pop_count + 3'(b_cells);
    end

    sink_ur    = take_a && !send && (a_ur || (take_b && b_ur));
    sink_drops = '0;
    if (take_a && !send) begin
      sink_drops = 3'(a_ends && !head_slot[0].silent) +
                   3'(take_b && b_ends && !b_slot.silent);
    end
  end

  // Keep the window in leaving order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_head_r     <= '0;
      win_tail_r     <= '0;
      win_count_r    <= '0;
      slot_fetched_r <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (i_rd_data_valid[l]) begin
          slot_fetched_r[rd_slot_r[l]] <= 1'b1;
        end
      end
      for (int j = 0; j < LANES; j++) begin
        if (j < int'(pop_count)) begin
          slot_fetched_r[win_add(win_head_r, j)] <= 1'b0;
        end
      end
      for (int c = 0; c < LANES; c++) begin
        if (c < int'(fetch_count)) begin
          slot_fetched_r[win_add(win_tail_r, c)] <= 1'b0;
        end
      end
      if (local_write) begin
        slot_fetched_r[local_place] <= 1'b1;
      end
      win_head_r  <= win_add(win_head_r, int'(pop_count));
      win_tail_r  <= win_add(win_tail_r, int'(fetch_count) + int'(local_write));
      win_count_r <= win_count_r + WIN_CNT_W'(fetch_count) + WIN_CNT_W'(local_write) -
                     WIN_CNT_W'(pop_count);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < LANES; c++) begin
      logic [JOB_CELLS_W-1:0] index;
      logic                   second;
      index  = job_next_r + JOB_CELLS_W'(unsigned'(c));
      second = job_r.pair && (index >= JOB_CELLS_W'(job_r.ncells));
      if (c < int'(fetch_count)) begin
        slot_r[win_add(win_tail_r, c)] <= '{
            addr: fetch_addr[c],
            queue_id: job_r.queue_id,
            local_tlp: 1'b0,
            first: (index == '0) || (job_r.pair && (index == JOB_CELLS_W'(job_r.ncells))),
            last: (index + 1'b1 == JOB_CELLS_W'(job_r.ncells)) || (index + 1'b1 == job_total),
            src: second ? list_b.src : list_a.src,
            cls: job_r.cls,
            dwords: second ? list_b.dwords : list_a.dwords,
            discard: job_r.discard || i_link_fall,
            silent: job_r.silent,
            edit: job_r.edit,
            code: job_r.code
        };
      end
    end

    // Place a local TLP with its cell
    if (local_write) begin
      slot_r[local_place] <= '{
          addr: '0,
          queue_id: pend_r.queue_id,
          local_tlp: 1'b1,
          first: 1'b1,
          last: 1'b1,
          src: '0,
          cls: pend_r.cls,
          dwords: pend_r.dwords,
          discard: pend_r.discard || i_link_fall,
          silent: 1'b0,
          edit: 1'b0,
          code: pend_r.code
      };
      slot_data_r[local_place] <= pend_data_r;
    end

    // Mark every cell in the window for discard at a link fall
    if (i_link_fall) begin
      for (int j = 0; j < WINDOW; j++) begin
        slot_r[j].discard <= 1'b1;
      end
    end

    // Keep returning cells
    for (int l = 0; l < LANES; l++) begin
      if (i_rd_data_valid[l]) begin
        slot_data_r[rd_slot_r[l]] <= rd_cell[l];
      end
    end
  end

  // Load the output register. A beat held in the cycle of a link fall is not taken, so
  // it turns stale and is flushed in the next cycle with every other discarded TLP.
  assign out_ready = !out_valid_r || (i_tx_ready && i_link_up && !i_link_fall && !out_stale_r);
  assign flush     = out_valid_r && (out_stale_r || !i_link_up);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_stale_r <= 1'b0;
      out_np_r    <= '0;
    end else begin
      if (send) begin
        out_valid_r <= 1'b1;
        out_stale_r <= i_link_fall;
        out_np_r    <= {take_b && b_ur, a_ur};
      end else if (out_valid_r && out_ready) begin
        out_valid_r <= 1'b0;
      end else if (flush) begin
        out_stale_r <= 1'b1;
        if (flush_ur && !ur_full) begin
          out_np_r[flush_seg] <= 1'b0;
        end
        if (!flush_ur) begin
          out_valid_r <= 1'b0;
        end
      end
      if (i_link_fall && !send) begin
        out_stale_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      out_data_r            <= '0;
      out_data_r[0+:CELL_W] <= head_data[0];
      if (a_cells == 2'd2) begin
        out_data_r[CELL_W+:CELL_W] <= head_data[1];
      end
      out_sop_r[0]    <= head_slot[0].first;
      out_eop_r[0]    <= a_ends;
      out_eop_dw_r[0] <= DW_IDX_W'(head_slot[0].dwords - 1'b1);
      out_src_r[0]    <= head_slot[0].src;
      out_second_r    <= take_b;
      out_sop_r[1]    <= take_b && b_slot.first;
      out_eop_r[1]    <= take_b && b_ends;
      out_eop_dw_r[1] <= take_b ? DW_IDX_W'(b_slot.dwords - 1'b1) : '0;
      out_src_r[1]    <= b_slot.src;
      if (take_b) begin
        out_data_r[SEG_W+:CELL_W] <= b_data;
        if (b_cells == 2'd2) begin
          out_data_r[SEG_W+CELL_W+:CELL_W] <= b_next_data;
        end
      end
    end
  end

  // Gate the beat with the fall of this cycle, a short path from the link pin
  assign o_tx_valid  = out_valid_r && i_link_up && !i_link_fall && !out_stale_r;
  assign o_tx_data   = out_data_r;
  assign o_tx_sop    = out_sop_r;
  assign o_tx_eop    = out_eop_r;
  assign o_tx_eop_dw = out_eop_dw_r;

  // Drain a beat caught by a link fall, completing its requests with UR
  assign flush_ur    = out_np_r != '0;
  assign flush_seg   = !out_np_r[0];
  assign flush_drops = (flush && !flush_ur) ? 3'(out_eop_r[0]) + 3'(out_eop_r[1]) : '0;

  always_comb begin
    ur_push      = 1'b0;
    ur_push_data = '0;
    if (flush && flush_ur) begin
      ur_push      = !ur_full;
      ur_push_data = {out_src_r[flush_seg], out_data_r[flush_seg*SEG_W+:HDR_W]};
    end else if (sink_ur) begin
      ur_push = 1'b1;
      if (a_ur) begin
        ur_push_data = {head_slot[0].src, head_data[0][HDR_W-1:0]};
      end else begin
        ur_push_data = {b_slot.src, b_data[HDR_W-1:0]};
      end
    end
  end

  // The FIFO count is not needed beside empty and full
  /* verilator lint_off PINCONNECTEMPTY */
  ins_fifo #(
      .WIDTH(UR_W),
      .DEPTH(UR_DEPTH)
  ) u_ur_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ur_push),
      .i_data (ur_push_data),
      .i_pop  (!ur_empty && i_ur_ready),
      .o_data (ur_head),
      .o_empty(ur_empty),
      .o_full (ur_full),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_ur.valid = !ur_empty;
  // Only the request header is kept, since the UR completion is built from it alone
  assign o_ur.src   = ur_head[HDR_W+:PORT_W];
  assign o_ur.data  = CELL_W'(ur_head[0+:HDR_W]);

  // Count what left and what was dropped
  always_comb begin
    o_sent_tlps   = '0;
    o_sent_dwords = '0;
    if (o_tx_valid && i_tx_ready) begin
      o_sent_tlps   = 2'(out_sop_r[0]) + 2'(out_sop_r[1]);
      o_sent_dwords = out_eop_r[0] ? 8'(out_eop_dw_r[0]) + 8'd1 : 8'(SEG_DW);
      if (out_second_r) begin
        o_sent_dwords = o_sent_dwords + (out_eop_r[1] ? 8'(out_eop_dw_r[1]) + 8'd1 : 8'(SEG_DW));
      end
    end
    o_dropped = sink_drops + flush_drops;
  end

`ifndef SYNTHESIS
  // The lists taken in a job's first cycle are the last ones read
  logic [QUEUE_W-1:0] read_queue_r;
  logic [TXQ_DESC_PTR_W-1:0] read_place_r;
  always_ff @(posedge i_clk) begin
    if (o_list_re) begin
      read_queue_r <= o_list_queue;
      read_place_r <= o_list_place;
    end
  end
  a_list_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_first_r |-> (read_queue_r == job_r.queue_id) && (read_place_r == job_r.place));
  a_window_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(win_count_r) + 32'(fetch_count) + 32'(local_write)) <= WINDOW);
  a_pop_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pop_count) <= 32'(win_count_r));
  a_ur_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ur_push |-> !ur_full);
  a_tx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && !i_tx_ready |=> !o_tx_valid || $stable(
      o_tx_data
  ));
  for (genvar l = 0; l < LANES; l++) begin : g_read_check
    a_data_after_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_data_valid[l] |-> $past(
        o_rd_valid[l] && i_rd_grant[l]
    ));
  end
`endif

endmodule
