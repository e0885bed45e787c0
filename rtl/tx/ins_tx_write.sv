// Output queue write side
module ins_tx_write
  import ins_pkg::*;
  import ins_tx_pkg::*;
#(
    parameter  int SKID_DEPTH = 8,
    localparam int LANES      = CELLS_PER_BEAT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Link state, registered
    input logic i_link_up,
    input logic i_link_fall,

    // Cells from ins_reseq
    input  cell_t               i_cell[LANES],
    output logic                o_cell_ready,
    output logic  [DEPTH_W-1:0] o_room[NUM_VCS][NUM_CLASSES],

    // Cell store writes, which can wait for a bank
    output logic [     LANES-1:0] o_wr_valid,
    output logic [    CELL_W-1:0] o_wr_data [LANES],
    input  logic [     LANES-1:0] i_wr_taken,
    input  logic [TXQ_ADDR_W-1:0] i_wr_addr [LANES],

    // Cells in arrival order, once written
    output tx_ret_t o_ret[LANES],

    // Cells and TLPs leaving
    input logic [LANES-1:0] i_free_valid,
    input logic [QUEUE_W-1:0] i_free_queue[LANES],
    input logic [1:0] i_desc_pops[NUM_QUEUES],

    // Cells held per VC
    output logic [DEPTH_W-1:0] o_depth[NUM_VCS]
);

  localparam int PTR_W = $clog2(SKID_DEPTH);
  localparam int CNT_W = $clog2(SKID_DEPTH + 1);
  localparam int LANE_W = $clog2(LANES);
  localparam int LANE_CNT_W = $clog2(LANES + 1);
  localparam int TLP_CNT_W = $clog2(TXQ_DESC_DEPTH + 1);

  function automatic int cap_of(input int cls);
    return (cls == POSTED) ? CAP_P : (cls == NON_POSTED) ? CAP_NP : CAP_CPL;
  endfunction

  // Count set bits below a lane
  function automatic logic [LANE_CNT_W-1:0] ones_below(input logic [LANES-1:0] vec,
                                                       input int lane);
    logic [LANE_CNT_W-1:0] total;
    total = '0;
    for (int l = 0; l < lane; l++) begin
      total = total + LANE_CNT_W'(vec[l]);
    end
    return total;
  endfunction

  // Skid entries
  logic         [  SKID_DEPTH-1:0]      skid_first_r;
  logic         [  SKID_DEPTH-1:0]      skid_last_r;
  logic         [  SKID_DEPTH-1:0]      skid_stale_r;
  logic         [  SKID_DEPTH-1:0]      skid_written_r;
  cell_meta_t                           skid_meta_r   [SKID_DEPTH];
  logic         [      CELL_W-1:0]      skid_data_r   [SKID_DEPTH];
  logic         [  POST_TAG_W-1:0]      skid_tag_r    [SKID_DEPTH];
  logic         [  TXQ_ADDR_W-1:0]      skid_addr_r   [SKID_DEPTH];
  logic         [       CNT_W-1:0]      head_pos_r;
  logic         [       CNT_W-1:0]      tail_pos_r;
  logic         [       PTR_W-1:0]      head_r;
  logic         [       PTR_W-1:0]      tail_r;
  logic         [       CNT_W-1:0]      count_r;
  logic         [       CNT_W-1:0]      count_nxt;
  logic                                 ready_r;
  logic         [   2*LANES-1:0]      ready_after;
  logic         [       CNT_W-1:0]      head_after    [2*LANES];
  logic         [       CNT_W-1:0]      count_after   [2*LANES];

  // Arrivals
  logic         [       LANES-1:0]      accept;
  logic         [  LANE_CNT_W-1:0]      pushes;
  logic         [  POST_TAG_W-1:0]      lane_tag      [     LANES];
  logic         [  POST_TAG_W-1:0]      posted_r      [   NUM_VCS];
  logic         [  POST_TAG_W-1:0]      posted_nxt    [   NUM_VCS];
  logic         [     QUEUE_W-1:0]      lane_queue    [     LANES];

  // Offers and retirement
  logic         [  NUM_QUEUES-1:0]      list_parity_r;
  logic         [  NUM_QUEUES-1:0]      list_parity_nxt;
  logic         [       LANES-1:0]      lane_bank;
  logic         [  SKID_DEPTH-1:0]      skid_bank_r;
  logic         [  LIST_BANKS-1:0]      list_park_r;
  logic         [  LIST_BANKS-1:0]      park_after    [LANES+1];
  logic         [       LANES-1:0]      list_clash;
  logic         [       PTR_W-1:0]      offer_index   [     LANES];
  logic         [       LANES-1:0]      offer;
  logic         [       LANES-1:0]      done;
  logic         [  TXQ_ADDR_W-1:0]      done_addr     [     LANES];
  logic         [  LANE_CNT_W-1:0]      retires;
  tx_ret_t                              ret_r         [     LANES];
  logic         [       LANES-1:0]      ret_valid_r;

  // Space per queue
  logic         [ TXQ_COUNT_W-1:0]      used_r        [NUM_QUEUES];
  logic         [ TXQ_COUNT_W-1:0]      used_nxt      [NUM_QUEUES];
  logic         [   TLP_CNT_W-1:0]      tlps_r        [NUM_QUEUES];
  logic         [   TLP_CNT_W-1:0]      tlps_nxt      [NUM_QUEUES];
  logic         [           1:0]      desc_pops_r   [NUM_QUEUES];
  logic         [  NUM_QUEUES-1:0]      open_r;
  logic         [  NUM_QUEUES-1:0]      open_nxt;
  logic         [       LANES-1:0]      lane_in_order;

  // Keep the count in its own register, formed for every number of retired cells, so that
  // the late retire count only selects it and the offers start from a register
  assign head_r  = head_pos_r[PTR_W-1:0];
  assign tail_r  = tail_pos_r[PTR_W-1:0];

  // Take every valid cell while ready, in lane order
  always_comb begin
    logic [POST_TAG_W-1:0] posted[NUM_VCS];
    for (int v = 0; v < NUM_VCS; v++) begin
      posted[v] = posted_r[v];
    end
    for (int l = 0; l < LANES; l++) begin
      accept[l] = ready_r && i_cell[l].valid;
      lane_queue[l] = QUEUE_W'(i_cell[l].meta.vc * NUM_CLASSES + i_cell[l].meta.cls);
      lane_tag[l] = posted[i_cell[l].meta.vc];
      if (accept[l] && i_cell[l].first && (i_cell[l].meta.cls == CLS_P)) begin
        posted[i_cell[l].meta.vc] = posted[i_cell[l].meta.vc] + 1'b1;
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      posted_nxt[v] = posted[v];
    end
    pushes = ones_below(accept, LANES);
  end

  // Offer the four oldest entries, entry i always on write port i mod 4
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      logic [LANE_W-1:0] offset;
      offset         = LANE_W'(unsigned'(p)) - head_r[LANE_W-1:0];
      offer_index[p] = head_r + PTR_W'(offset);
      offer[p]       = (CNT_W'(offset) < count_r) && !skid_written_r[offer_index[p]];
      o_wr_data[p]   = skid_data_r[offer_index[p]];
    end
  end

  assign o_wr_valid = offer;

  // Give each last cell the cell list bank of its TLP as it arrives. The list lands in the
  // bank of its descriptor place's parity, which alternates with every TLP of its queue,
  // and TLPs reach their queues in arrival order.
  always_comb begin
    list_parity_nxt = list_parity_r;
    for (int l = 0; l < LANES; l++) begin
      lane_bank[l] = list_parity_nxt[lane_queue[l]];
      if (accept[l] && i_cell[l].last) begin
        list_parity_nxt[lane_queue[l]] = !list_parity_nxt[lane_queue[l]];
      end
    end
  end

  // Find the last cells that would find their cell list bank taken. A bank takes one list
  // a cycle and parks one more for the next cycle, in which the parked one goes first.
  always_comb begin
    logic [LIST_BANKS-1:0] bank_used;
    logic [LIST_BANKS-1:0] bank_full;
    bank_used     = list_park_r;
    bank_full     = '0;
    park_after[0] = '0;
    for (int k = 0; k < LANES; k++) begin
      logic [PTR_W-1:0] entry;
      logic bank;
      entry         = head_r + PTR_W'(unsigned'(k));
      bank          = skid_bank_r[entry];
      list_clash[k] = skid_last_r[entry] && bank_full[bank];
      if (skid_last_r[entry]) begin
        bank_full[bank] = bank_used[bank];
        bank_used[bank] = 1'b1;
      end
      park_after[k+1] = bank_full;
    end
  end

  // Retire the written prefix, taking addresses granted this cycle straight through
  always_comb begin
    logic run;
    run     = 1'b1;
    retires = '0;
    for (int k = 0; k < LANES; k++) begin
      logic [PTR_W-1:0] entry;
      entry = head_r + PTR_W'(unsigned'(k));
      done[k] = (CNT_W'(unsigned'(k)) < count_r) && !list_clash[k] &&
                (skid_written_r[entry] || (offer[entry[LANE_W-1:0]] && i_wr_taken[entry[LANE_W-1:0]]));
      done_addr[k] = skid_written_r[entry] ? skid_addr_r[entry] : i_wr_addr[entry[LANE_W-1:0]];
      run = run && done[k];
      if (run) begin
        retires = retires + 1'b1;
      end
    end
  end

  assign count_nxt = count_r - CNT_W'(retires) + CNT_W'(pushes);

  // Form the head and the ready for every number of retired cells, then choose, since
  // the retires come late from the store's bank arbitration
  always_comb begin
    for (int k = 0; k < 2 * LANES; k++) begin
      head_after[k]  = head_pos_r + CNT_W'(k);
      count_after[k] = count_r + CNT_W'(pushes) - CNT_W'(k);
      ready_after[k] = (int'(count_r) + int'(pushes) - k) <= SKID_DEPTH - LANES;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_pos_r     <= '0;
      tail_pos_r     <= '0;
      count_r        <= '0;
      ready_r        <= 1'b0;
      skid_written_r <= '0;
      list_parity_r  <= '0;
      list_park_r    <= '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        posted_r[v] <= '0;
      end
      ret_valid_r    <= '0;
    end else begin
      logic [SKID_DEPTH-1:0] written;
      written = skid_written_r;
      for (int p = 0; p < LANES; p++) begin
        if (offer[p] && i_wr_taken[p]) begin
          written[offer_index[p]] = 1'b1;
        end
      end
      for (int k = 0; k < LANES; k++) begin
        if (k < int'(retires)) begin
          written[head_r+PTR_W'(unsigned'(k))] = 1'b0;
        end
      end
      skid_written_r <= written;
      list_parity_r  <= list_parity_nxt;
      list_park_r    <= park_after[retires];
      head_pos_r     <= head_after[retires];
      count_r        <= count_after[retires];
      tail_pos_r     <= tail_pos_r + CNT_W'(pushes);
      ready_r        <= ready_after[retires];
      for (int v = 0; v < NUM_VCS; v++) begin
        posted_r[v] <= posted_nxt[v];
      end
      for (int k = 0; k < LANES; k++) begin
        ret_valid_r[k] <= (k < int'(retires));
      end
    end
  end

  assign o_cell_ready = ready_r;

  // Store arriving cells and granted addresses
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (accept[l]) begin
        logic [PTR_W-1:0] slot;
        slot               = tail_r + PTR_W'(ones_below(accept, l));
        skid_first_r[slot] <= i_cell[l].first;
        skid_last_r[slot]  <= i_cell[l].last;
        skid_bank_r[slot]  <= lane_bank[l];
        skid_meta_r[slot]  <= i_cell[l].meta;
        skid_data_r[slot]  <= i_cell[l].data;
        skid_tag_r[slot]   <= lane_tag[l];
      end
    end
    for (int p = 0; p < LANES; p++) begin
      if (offer[p] && i_wr_taken[p]) begin
        skid_addr_r[offer_index[p]] <= i_wr_addr[p];
      end
    end
  end

  // Mark cells that arrive while the link is down, and every cell at a link fall
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_stale_r <= '0;
    end else begin
      logic [SKID_DEPTH-1:0] stale;
      stale = i_link_fall ? '1 : skid_stale_r;
      for (int l = 0; l < LANES; l++) begin
        if (accept[l]) begin
          stale[tail_r+PTR_W'(ones_below(accept, l))] = !i_link_up || i_link_fall;
        end
      end
      skid_stale_r <= stale;
    end
  end

  // Register the retired cells with the header facts of first cells
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      logic [PTR_W-1:0] entry;
      entry                = head_r + PTR_W'(unsigned'(k));
      ret_r[k].valid      <= 1'b0;
      ret_r[k].first      <= skid_first_r[entry];
      ret_r[k].last       <= skid_last_r[entry];
      ret_r[k].stale      <= skid_stale_r[entry] || i_link_fall;
      ret_r[k].meta       <= skid_meta_r[entry];
      ret_r[k].addr       <= done_addr[k];
      ret_r[k].posted_tag <= skid_tag_r[entry];
      ret_r[k].info       <= decode_header(skid_data_r[entry]);
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      o_ret[k]       = ret_r[k];
      o_ret[k].valid = ret_valid_r[k];
    end
  end

  // Count cells and TLPs per queue from arrival, so room covers the skid
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      used_nxt[q] = used_r[q];
      tlps_nxt[q] = tlps_r[q] - TLP_CNT_W'(desc_pops_r[q]);
      for (int l = 0; l < LANES; l++) begin
        used_nxt[q] = used_nxt[q] +
                      TXQ_COUNT_W'(accept[l] && (lane_queue[l] == QUEUE_W'(unsigned'(q)))) -
                      TXQ_COUNT_W'(i_free_valid[l] && (i_free_queue[l] == QUEUE_W'(unsigned'(q))));
        tlps_nxt[q] = tlps_nxt[q] +
                      TLP_CNT_W'(accept[l] && i_cell[l].first &&
                                 (lane_queue[l] == QUEUE_W'(unsigned'(q))));
      end
    end
  end

  // TLPs that leave are counted a cycle late, which only holds room back, to keep the
  // pick off this adder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        used_r[q]      <= '0;
        tlps_r[q]      <= '0;
        desc_pops_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        used_r[q]      <= used_nxt[q];
        tlps_r[q]      <= tlps_nxt[q];
        desc_pops_r[q] <= i_desc_pops[q];
      end
    end
  end

  // Report the room under each cap, and under the descriptor list less its margin. The
  // release copy never holds more than COPY_FLIGHT_TLPS TLPs, so with that many descriptors
  // free only the cells bound the room. Below it the room is capped at the free descriptors,
  // which holds for any mix of TLP sizes. The margin covers the first cells taken in the
  // cycle before the room is used, whose flight places the copy can already refill.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int cells_left;
      int tlps_left;
      cells_left = cap_of(q % NUM_CLASSES) - int'(used_r[q]);
      tlps_left  = TXQ_DESC_DEPTH - TXQ_DESC_MARGIN - int'(tlps_r[q]);
      if ((tlps_left < COPY_FLIGHT_TLPS) && (cells_left > tlps_left)) begin
        cells_left = tlps_left;
      end
      if (cells_left < 0) begin
        cells_left = 0;
      end
      o_room[q/NUM_CLASSES][q%NUM_CLASSES] = DEPTH_W'(cells_left);
    end
  end

  // Report depth per VC
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic [TXQ_COUNT_W-1:0] total;
      total = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        total = total + used_r[v*NUM_CLASSES+c];
      end
      o_depth[v] = DEPTH_W'(total);
    end
  end

  // Track the open TLP of each queue for the arrival checks
  always_comb begin
    open_nxt = open_r;
    for (int l = 0; l < LANES; l++) begin
      lane_in_order[l] = 1'b1;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (accept[l] && (lane_queue[l] == QUEUE_W'(unsigned'(q)))) begin
          lane_in_order[l] = (i_cell[l].first == !open_nxt[q]);
          open_nxt[q]      = !i_cell[l].last;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= open_nxt;
    end
  end

`ifndef SYNTHESIS
  a_skid_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_nxt) <= SKID_DEPTH);
  a_retire_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) CNT_W'(retires) <= count_r);
  a_total_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(used_r[0]) + 32'(used_r[1]) + 32'(used_r[2]) + 32'(used_r[3]) + 32'(used_r[4]) +
    32'(used_r[5]) <= TXQ_CELLS);
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_checks
    a_cap_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(used_r[q]) <= cap_of(
        q % NUM_CLASSES
    ));
    a_tlps_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(tlps_r[q]) <= TXQ_DESC_DEPTH);
  end
  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    a_taken_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_taken[l] |-> o_wr_valid[l]);
    // The cells of TLPs of one queue arrive one TLP after another
    a_queue_contiguous :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_in_order[l]);
  end
  a_cell_ready_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (int'(count_r) <= SKID_DEPTH - LANES) |-> o_cell_ready);
`endif

endmodule
