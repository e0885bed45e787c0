// Cell copy to the output queue
module ins_reseq_copy
  import ins_pkg::*;
#(
    parameter  int NUM_PLANES = MAX_PLANES,
    parameter  int RELEASES   = 2,
    parameter  int DEPTH      = 8,
    parameter  int BANKS      = 8,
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

    // Cells read go back to the buffer
    output logic [CELLS_PER_BEAT-1:0] o_free_valid,
    output logic [        SLOT_W-1:0] o_free_addr [CELLS_PER_BEAT],

    // TLPs whose last cell has left
    output logic       [RELEASES-1:0] o_done_valid,
    output cell_meta_t                o_done_meta [RELEASES],

    // Cells to the output queue
    output cell_t              o_tx_cell[CELLS_PER_BEAT],
    output logic  [SENT_W-1:0] o_sent   [       NUM_VCS][NUM_CLASSES]
);

  localparam int LANES = CELLS_PER_BEAT;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int BANK_W = $clog2(BANKS);

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    cell_meta_t        meta;
    logic [SLOT_W-1:0] addr;
  } lane_t;

  // Cell links
  logic       [  SLOT_W-1:0] link_r       [RESEQ_CELLS];

  // Queue of released TLPs
  logic       [  SLOT_W-1:0] entry_slot_r [      DEPTH];
  cell_meta_t                entry_meta_r [      DEPTH];
  logic       [   PTR_W-1:0] rd_ptr_r;
  logic       [   PTR_W-1:0] rd_ptr_nxt;
  logic       [   PTR_W-1:0] wr_ptr_r;
  logic       [   PTR_W-1:0] wr_ptr_nxt;
  logic       [   CNT_W-1:0] count_r;
  logic       [   CNT_W-1:0] count_nxt;

  // Progress through the head TLP
  logic       [NCELLS_W-1:0] index_r;
  logic       [NCELLS_W-1:0] index_nxt;
  logic       [  SLOT_W-1:0] cur_addr_r;
  logic       [  SLOT_W-1:0] cur_addr_nxt;

  // Lanes of this cycle and the next
  lane_t                     lane         [      LANES];
  lane_t                     lane_r       [      LANES];
  logic       [  SLOT_W-1:0] head_addr    [    LANES+1];
  logic       [  SLOT_W-1:0] next_addr    [    LANES+1];
  logic                      pop_head;
  logic                      pop_next;
  logic       [   LANES-1:0] lane_keep;
  logic                      clash;
  cell_meta_t                meta0;
  cell_meta_t                meta1;
  int                        remain;
  int                        size1;
  int                        accepted;
  logic       [RELEASES-1:0] done_r;
  cell_meta_t                done_meta_r  [   RELEASES];

  // Record the link from each cell to the next
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      if (i_link_valid[k]) begin
        link_r[i_link_addr[k]] <= i_link_next[k];
      end
    end
  end

  // Lay the next cells out over the lanes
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
      lane[j] = '0;
      if (j < remain) begin
        lane[j].valid = 1'b1;
        lane[j].first = (int'(index_r) + j == 0);
        lane[j].last  = (int'(index_r) + j == int'(meta0.ncells) - 1);
        lane[j].meta  = meta0;
        lane[j].addr  = head_addr[j];
      end else if (j - remain < size1) begin
        lane[j].valid = 1'b1;
        lane[j].first = (j - remain == 0);
        lane[j].last  = (j - remain == size1 - 1);
        lane[j].meta  = meta1;
        lane[j].addr  = next_addr[j-remain];
      end
    end

    // Stop at the first lane that meets an earlier lane's bank
    clash = 1'b0;
    for (int j = 0; j < LANES; j++) begin
      for (int i = 0; i < j; i++) begin
        if (lane[i].addr[SLOT_W-1:SLOT_W-BANK_W] == lane[j].addr[SLOT_W-1:SLOT_W-BANK_W]) begin
          clash = 1'b1;
        end
      end
      if (clash) begin
        lane[j].valid = 1'b0;
      end
      o_rd_valid[j] = lane[j].valid;
      o_rd_addr[j]  = lane[j].addr;
    end
  end

  // Keep only the granted lanes ahead of the first refusal
  always_comb begin
    accepted = 0;
    for (int j = 0; j < LANES; j++) begin
      if (lane[j].valid && i_rd_grant[j] && accepted == j) begin
        accepted = j + 1;
      end
    end
    for (int j = 0; j < LANES; j++) begin
      lane_keep[j] = (j < accepted);
    end
  end

  // Step past the accepted cells
  always_comb begin
    pop_head     = 1'b0;
    pop_next     = 1'b0;
    index_nxt    = index_r;
    cur_addr_nxt = cur_addr_r;
    if (count_r >= 1) begin
      if (accepted < remain) begin
        index_nxt    = index_r + NCELLS_W'(accepted);
        cur_addr_nxt = head_addr[accepted];
      end else begin
        pop_head  = 1'b1;
        index_nxt = '0;
        if (size1 > 0 && accepted - remain == size1) begin
          pop_next = 1'b1;
        end else if (accepted > remain) begin
          index_nxt    = NCELLS_W'(accepted - remain);
          cur_addr_nxt = next_addr[accepted-remain];
        end
      end
    end
  end

  // Push released TLPs and pop copied ones
  always_comb begin
    logic [PTR_W-1:0] wr;
    wr         = wr_ptr_r;
    wr_ptr_nxt = wr_ptr_r;
    count_nxt  = count_r - CNT_W'(pop_head) - CNT_W'(pop_next);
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r   <= '0;
      wr_ptr_r   <= '0;
      count_r    <= '0;
      index_r    <= '0;
      cur_addr_r <= '0;
      done_r     <= '0;
      for (int j = 0; j < LANES; j++) begin
        lane_r[j].valid <= 1'b0;
      end
    end else begin
      rd_ptr_r   <= rd_ptr_nxt;
      wr_ptr_r   <= wr_ptr_nxt;
      count_r    <= count_nxt;
      index_r    <= index_nxt;
      cur_addr_r <= cur_addr_nxt;
      done_r     <= {pop_next, pop_head};
      for (int j = 0; j < LANES; j++) begin
        lane_r[j].valid <= lane_keep[j];
      end
    end
  end

  // Lane contents are qualified by their valid bits
  always_ff @(posedge i_clk) begin
    logic [PTR_W-1:0] second;
    second = rd_ptr_r + 1'b1;
    done_meta_r[0] <= entry_meta_r[rd_ptr_r];
    done_meta_r[1] <= entry_meta_r[second];
    for (int j = 0; j < LANES; j++) begin
      lane_r[j].first <= lane[j].first;
      lane_r[j].last  <= lane[j].last;
      lane_r[j].meta  <= lane[j].meta;
      lane_r[j].addr  <= lane[j].addr;
    end
  end

  // Drive the output lanes with the read data
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        o_sent[v][c] = '0;
      end
    end
    for (int j = 0; j < LANES; j++) begin
      o_tx_cell[j].valid = lane_r[j].valid;
      o_tx_cell[j].first = lane_r[j].first;
      o_tx_cell[j].last  = lane_r[j].last;
      o_tx_cell[j].meta  = lane_r[j].meta;
      o_tx_cell[j].data  = i_rd_data[j];
      o_free_valid[j]    = lane_r[j].valid;
      o_free_addr[j]     = lane_r[j].addr;
      if (lane_r[j].valid) begin
        o_sent[lane_r[j].meta.vc][lane_r[j].meta.cls] =
            o_sent[lane_r[j].meta.vc][lane_r[j].meta.cls] + 1'b1;
      end
    end
    for (int j = 0; j < RELEASES; j++) begin
      o_done_valid[j] = done_r[j];
      o_done_meta[j]  = done_meta_r[j];
    end
  end

  assign o_free_entries = CNT_W'(DEPTH) - count_r;

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  a_pop_only_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (CNT_W'(pop_head) + CNT_W'(pop_next)) <= count_r);
  a_lanes_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!lane_r[1].valid || lane_r[0].valid) && (!lane_r[2].valid || lane_r[1].valid) &&
    (!lane_r[3].valid || lane_r[2].valid));
`endif

endmodule
