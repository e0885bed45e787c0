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

  // Header facts and posted tag of a TLP, carried from its first cell to every later one
  typedef struct packed {
    logic [POST_TAG_W-1:0] posted_tag;
    tx_hdr_info_t          info;
  } tx_carry_t;

  // Skid entries
  logic         [  SKID_DEPTH-1:0]      skid_last_r;
  logic         [  SKID_DEPTH-1:0]      skid_stale_r;
  logic         [  SKID_DEPTH-1:0]      skid_written_r;
  cell_meta_t                           skid_meta_r   [SKID_DEPTH];
  logic         [      CELL_W-1:0]      skid_data_r   [SKID_DEPTH];
  tx_carry_t                            skid_carry_r  [SKID_DEPTH];
  logic         [    NCELLS_W-1:0]      skid_index_r  [SKID_DEPTH];
  logic         [  TXQ_ADDR_W-1:0]      skid_addr_r   [SKID_DEPTH];
  logic         [       CNT_W-1:0]      head_pos_r;
  logic         [       CNT_W-1:0]      tail_pos_r;
  logic         [       PTR_W-1:0]      head_r;
  logic         [       PTR_W-1:0]      tail_r;
  logic         [  SKID_DEPTH-1:0]      head_hot_r;
  logic         [  SKID_DEPTH-1:0]      head_hot_nxt;
  logic         [       CNT_W-1:0]      count_r;
  logic         [       CNT_W-1:0]      count_nxt;
  logic         [       CNT_W-1:0]      head_pos_nxt;
  logic         [     CNT_W+1-1:0]      filled;
  logic                                 ready_r;
  logic                                 ready_nxt;

  // Arrivals
  logic         [       LANES-1:0]      accept;
  logic         [  LANE_CNT_W-1:0]      pushes;
  logic         [  POST_TAG_W-1:0]      lane_tag      [     LANES];
  tx_carry_t                            lane_carry    [     LANES];
  logic         [    NCELLS_W-1:0]      lane_index    [     LANES];
  logic         [  POST_TAG_W-1:0]      posted_r      [   NUM_VCS];
  logic         [  POST_TAG_W-1:0]      posted_nxt    [   NUM_VCS];
  logic         [     QUEUE_W-1:0]      lane_queue    [     LANES];
  tx_carry_t                            carry_r       [NUM_QUEUES];
  tx_carry_t                            carry_nxt     [NUM_QUEUES];
  logic         [    NCELLS_W-1:0]      open_cells_r  [NUM_QUEUES];
  logic         [    NCELLS_W-1:0]      open_cells_nxt[NUM_QUEUES];

  // Offers and retirement
  logic         [       LANES-1:0]      offer_r;
  logic         [       LANES-1:0]      offer_nxt;
  logic         [  NUM_QUEUES-1:0]      list_parity_r;
  logic         [  NUM_QUEUES-1:0]      list_parity_nxt;
  logic         [       LANES-1:0]      lane_bank;
  logic         [  SKID_DEPTH-1:0]      skid_bank_r;
  logic         [  LIST_BANKS-1:0]      list_park_r;
  logic         [  LIST_BANKS-1:0]      list_park_nxt;
  logic         [  LIST_BANKS-1:0]      park_after    [LANES+1];
  logic         [       LANES-1:0]      window_last;
  logic         [       LANES-1:0]      window_bank;
  logic         [       LANES-1:0]      list_clash;
  logic         [       PTR_W-1:0]      offer_index   [     LANES];
  logic         [      LANE_W-1:0]      port_offset   [     LANES];
  logic         [       LANES-1:0]      port_done;
  logic         [       LANES-1:0]      port_retired;
  logic         [       LANES-1:0]      retire_upto;
  logic         [         LANES:0]      retire_hot;
  logic         [  TXQ_ADDR_W-1:0]      done_addr     [     LANES];
  logic         [  LANE_CNT_W-1:0]      retires;
  logic         [  SKID_DEPTH-1:0]      retired;
  tx_ret_t                              ret_r         [     LANES];
  logic         [       LANES-1:0]      ret_valid_r;

  // Space per queue
  logic         [ TXQ_COUNT_W-1:0]      used_r        [NUM_QUEUES];
  logic         [ TXQ_COUNT_W-1:0]      used_nxt      [NUM_QUEUES];
  logic         [   TLP_CNT_W-1:0]      tlps_r        [NUM_QUEUES];
  logic         [   TLP_CNT_W-1:0]      tlps_nxt      [NUM_QUEUES];
  logic         [           1:0]      desc_pops_r   [NUM_QUEUES];

  assign head_r = head_pos_r[PTR_W-1:0];
  assign tail_r = tail_pos_r[PTR_W-1:0];

  // Take every valid cell while ready, in lane order
  always_comb begin
    logic [POST_TAG_W-1:0] posted[NUM_VCS];
    for (int v = 0; v < NUM_VCS; v++) begin
      posted[v] = posted_r[v];
    end
    for (int l = 0; l < LANES; l++) begin
      accept[l]     = ready_r && i_cell[l].valid;
      lane_queue[l] = QUEUE_W'(i_cell[l].meta.vc * NUM_CLASSES + i_cell[l].meta.cls);
      lane_tag[l]   = posted[i_cell[l].meta.vc];
      if (accept[l] && i_cell[l].first && (i_cell[l].meta.cls == CLS_P)) begin
        posted[i_cell[l].meta.vc] = posted[i_cell[l].meta.vc] + 1'b1;
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      posted_nxt[v] = posted[v];
    end
    pushes = ones_below(accept, LANES);
    filled = (CNT_W + 1)'(count_r) + (CNT_W + 1)'(pushes);
  end

  // Give each cell the posted tag and header facts of its TLP's first cell, and its place
  // in the TLP, so that the queues need no carry of their own across lanes. A lane counts
  // the earlier lanes of its queue back to the latest first cell among them, and starts
  // from the queue's open TLP when there is none, so that no lane waits for the one before.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [NCELLS_W-1:0] base;
      logic [NCELLS_W-1:0] since;
      logic                found;
      base  = '0;
      since = '0;
      found = 1'b0;
      lane_carry[l] = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (lane_queue[l] == QUEUE_W'(unsigned'(q))) begin
          base          = open_cells_r[q];
          lane_carry[l] = carry_r[q];
        end
      end
      for (int k = 0; k < l; k++) begin
        logic later_first;
        later_first = 1'b0;
        for (int j = k + 1; j < l; j++) begin
          later_first = later_first || (accept[j] && i_cell[j].first &&
                                        (lane_queue[j] == lane_queue[l]));
        end
        if (accept[k] && (lane_queue[k] == lane_queue[l])) begin
          if (!later_first) begin
            since = since + 1'b1;
          end
          if (i_cell[k].first) begin
            found         = 1'b1;
            lane_carry[l] = '{posted_tag: lane_tag[k], info: decode_header(i_cell[k].data)};
          end
        end
      end
      lane_index[l] = (found ? '0 : base) + since;
      if (i_cell[l].first) begin
        lane_index[l] = '0;
        lane_carry[l] = '{posted_tag: lane_tag[l], info: decode_header(i_cell[l].data)};
      end
    end
  end

  // Keep the open TLP of each queue from its latest cell
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      carry_nxt[q]      = carry_r[q];
      open_cells_nxt[q] = open_cells_r[q];
      for (int l = 0; l < LANES; l++) begin
        if (accept[l] && (lane_queue[l] == QUEUE_W'(unsigned'(q)))) begin
          carry_nxt[q]      = lane_carry[l];
          open_cells_nxt[q] = i_cell[l].last ? '0 : lane_index[l] + 1'b1;
        end
      end
    end
  end

  // Offer the four oldest entries, entry i always on write port i mod 4
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      logic [LANE_W-1:0] offset;
      offset         = LANE_W'(unsigned'(p)) - head_r[LANE_W-1:0];
      offer_index[p] = head_r + PTR_W'(offset);
      o_wr_data[p]   = skid_data_r[offer_index[p]];
    end
  end

  // Offer from a register, so that the store's bank arbitration starts from flops. A port
  // next offers its entry again if the entry stays, else the entry four places on, and
  // only the late retire count chooses between the two.
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      logic [LANE_W-1:0] offset;
      logic              stays;
      logic              moves;
      offset = LANE_W'(unsigned'(p)) - head_r[LANE_W-1:0];
      stays  = ((CNT_W + 1)'(offset) < filled) && !skid_written_r[offer_index[p]] &&
               !(offer_r[p] && i_wr_taken[p]);
      moves  = ((CNT_W + 1)'(offset) + (CNT_W + 1)'(LANES)) < filled;
      offer_nxt[p] = port_retired[p] ? moves : stays;
    end
  end

  assign o_wr_valid = offer_r;

  // Give each last cell the cell list bank of its TLP as it arrives. The list lands in the
  // bank of its descriptor place's parity, which alternates with every TLP of its queue,
  // and TLPs reach their queues in arrival order.
  always_comb begin
    list_parity_nxt = list_parity_r;
    for (int l = 0; l < LANES; l++) begin
      lane_bank[l] = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (lane_queue[l] == QUEUE_W'(unsigned'(q))) begin
          lane_bank[l] = list_parity_nxt[q];
          if (accept[l] && i_cell[l].last) begin
            list_parity_nxt[q] = !list_parity_nxt[q];
          end
        end
      end
    end
  end

  // Select the four oldest entries' control bits with the one-hot head, which keeps the
  // retire decision off the binary head's fan-out to the data multiplexers
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      window_last[k] = 1'b0;
      window_bank[k] = 1'b0;
      for (int e = 0; e < SKID_DEPTH; e++) begin
        window_last[k] = window_last[k] || (head_hot_r[e] && skid_last_r[(e+k)%SKID_DEPTH]);
        window_bank[k] = window_bank[k] || (head_hot_r[e] && skid_bank_r[(e+k)%SKID_DEPTH]);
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
      list_clash[k] = window_last[k] && bank_full[window_bank[k]];
      if (window_last[k]) begin
        bank_full[window_bank[k]] = bank_used[window_bank[k]];
        bank_used[window_bank[k]] = 1'b1;
      end
      park_after[k+1] = bank_full;
    end
  end

  // Retire the written prefix, taking writes granted this cycle straight through. Each
  // write port's entry is judged where it stands, so that a grant from the store, which
  // comes late, only meets an AND of the ports at or ahead of a place.
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      port_offset[p] = LANE_W'(unsigned'(p)) - head_r[LANE_W-1:0];
      port_done[p]   = (CNT_W'(port_offset[p]) < count_r) && !list_clash[port_offset[p]] &&
                       (skid_written_r[offer_index[p]] || (offer_r[p] && i_wr_taken[p]));
    end
    for (int k = 0; k < LANES; k++) begin
      retire_upto[k] = 1'b1;
      for (int p = 0; p < LANES; p++) begin
        if (port_offset[p] <= LANE_W'(unsigned'(k))) begin
          retire_upto[k] = retire_upto[k] && port_done[p];
        end
      end
    end
    for (int p = 0; p < LANES; p++) begin
      port_retired[p] = 1'b1;
      for (int q = 0; q < LANES; q++) begin
        if (port_offset[q] <= port_offset[p]) begin
          port_retired[p] = port_retired[p] && port_done[q];
        end
      end
    end
    retires = '0;
    for (int k = 0; k < LANES; k++) begin
      retires = retires + LANE_CNT_W'(retire_upto[k]);
    end
    retire_hot[0] = !retire_upto[0];
    for (int k = 1; k < LANES; k++) begin
      retire_hot[k] = retire_upto[k-1] && !retire_upto[k];
    end
    retire_hot[LANES] = retire_upto[LANES-1];
    for (int e = 0; e < SKID_DEPTH; e++) begin
      retired[e] = 1'b0;
      for (int k = 0; k < LANES; k++) begin
        retired[e] = retired[e] || (head_hot_r[(e-k+SKID_DEPTH)%SKID_DEPTH] && retire_upto[k]);
      end
    end
  end

  // Take the addresses of entries written earlier, or granted this cycle
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic [PTR_W-1:0] entry;
      entry        = head_r + PTR_W'(unsigned'(k));
      done_addr[k] = skid_written_r[entry] ? skid_addr_r[entry] : i_wr_addr[entry[LANE_W-1:0]];
    end
  end

  // Form the next head, count, ready and parked banks for every number of retired cells,
  // then choose by the one-hot retire count, which comes late from the store
  always_comb begin
    head_pos_nxt  = '0;
    head_hot_nxt  = '0;
    count_nxt     = '0;
    ready_nxt     = 1'b0;
    list_park_nxt = '0;
    for (int r = 0; r <= LANES; r++) begin
      logic [CNT_W-1:0] count_after;
      logic [SKID_DEPTH-1:0] hot_after;
      count_after = CNT_W'(filled - (CNT_W + 1)'(r));
      for (int e = 0; e < SKID_DEPTH; e++) begin
        hot_after[e] = head_hot_r[(e-r+SKID_DEPTH)%SKID_DEPTH];
      end
      head_pos_nxt  = head_pos_nxt | ((head_pos_r + CNT_W'(r)) & {CNT_W{retire_hot[r]}});
      head_hot_nxt  = head_hot_nxt | (hot_after & {SKID_DEPTH{retire_hot[r]}});
      count_nxt     = count_nxt | (count_after & {CNT_W{retire_hot[r]}});
      ready_nxt     = ready_nxt || (retire_hot[r] && (int'(filled) - r <= SKID_DEPTH - LANES));
      list_park_nxt = list_park_nxt | (park_after[r] & {LIST_BANKS{retire_hot[r]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_pos_r     <= '0;
      head_hot_r     <= SKID_DEPTH'(1);
      tail_pos_r     <= '0;
      count_r        <= '0;
      ready_r        <= 1'b0;
      offer_r        <= '0;
      skid_written_r <= '0;
      list_parity_r  <= '0;
      list_park_r    <= '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        posted_r[v] <= '0;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        carry_r[q]      <= '0;
        open_cells_r[q] <= '0;
      end
      ret_valid_r    <= '0;
    end else begin
      logic [SKID_DEPTH-1:0] written;
      written = skid_written_r;
      for (int p = 0; p < LANES; p++) begin
        if (offer_r[p] && i_wr_taken[p]) begin
          written[offer_index[p]] = 1'b1;
        end
      end
      skid_written_r <= written & ~retired;
      list_parity_r  <= list_parity_nxt;
      list_park_r    <= list_park_nxt;
      head_pos_r     <= head_pos_nxt;
      head_hot_r     <= head_hot_nxt;
      count_r        <= count_nxt;
      tail_pos_r     <= tail_pos_r + CNT_W'(pushes);
      ready_r        <= ready_nxt;
      offer_r        <= offer_nxt;
      for (int v = 0; v < NUM_VCS; v++) begin
        posted_r[v] <= posted_nxt[v];
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        carry_r[q]      <= carry_nxt[q];
        open_cells_r[q] <= open_cells_nxt[q];
      end
      ret_valid_r    <= retire_upto;
    end
  end

  assign o_cell_ready = ready_r;

  // Store arriving cells and granted addresses
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (accept[l]) begin
        logic [PTR_W-1:0] slot;
        slot               = tail_r + PTR_W'(ones_below(accept, l));
        skid_last_r[slot]  <= i_cell[l].last;
        skid_bank_r[slot]  <= lane_bank[l];
        skid_meta_r[slot]  <= i_cell[l].meta;
        skid_data_r[slot]  <= i_cell[l].data;
        skid_carry_r[slot] <= lane_carry[l];
        skid_index_r[slot] <= lane_index[l];
      end
    end
    for (int p = 0; p < LANES; p++) begin
      if (offer_r[p] && i_wr_taken[p]) begin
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

  // Register the retired cells with their TLP's tag and header facts
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      logic [PTR_W-1:0] entry;
      entry                = head_r + PTR_W'(unsigned'(k));
      ret_r[k].valid      <= 1'b0;
      ret_r[k].last       <= skid_last_r[entry];
      ret_r[k].stale      <= skid_stale_r[entry] || i_link_fall;
      ret_r[k].bank       <= skid_bank_r[entry];
      ret_r[k].index      <= skid_index_r[entry];
      ret_r[k].meta       <= skid_meta_r[entry];
      ret_r[k].addr       <= done_addr[k];
      ret_r[k].posted_tag <= skid_carry_r[entry].posted_tag;
      ret_r[k].info       <= skid_carry_r[entry].info;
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

`ifndef SYNTHESIS
  a_skid_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(filled) - int'(retires) <= SKID_DEPTH);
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
  // The cells of TLPs of one queue arrive one TLP after another
  logic [LANES-1:0] lane_in_order;
  always_comb begin
    logic [NUM_QUEUES-1:0] open;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      open[q] = (open_cells_r[q] != '0);
    end
    for (int l = 0; l < LANES; l++) begin
      lane_in_order[l] = 1'b1;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (accept[l] && (lane_queue[l] == QUEUE_W'(unsigned'(q)))) begin
          lane_in_order[l] = (i_cell[l].first == !open[q]);
          open[q]          = !i_cell[l].last;
        end
      end
    end
  end
  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    a_taken_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_taken[l] |-> o_wr_valid[l]);
    a_queue_contiguous :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_in_order[l]);
  end
  // The registered offer and the one-hot head follow the head, count and written bits
  logic [LANES-1:0] offer_now;
  logic [SKID_DEPTH-1:0] written_allowed;
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      logic [LANE_W-1:0] offset;
      offset       = LANE_W'(unsigned'(p)) - head_r[LANE_W-1:0];
      offer_now[p] = (CNT_W'(offset) < count_r) && !skid_written_r[offer_index[p]];
    end
    written_allowed = '0;
    for (int k = 0; k < LANES; k++) begin
      if (CNT_W'(unsigned'(k)) < count_r) begin
        written_allowed[head_r+PTR_W'(unsigned'(k))] = 1'b1;
      end
    end
  end
  a_offer_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_r == offer_now);
  a_head_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_hot_r == (SKID_DEPTH'(1) << head_r));
  a_written_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (skid_written_r & ~written_allowed) == '0);
  a_cell_ready_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (int'(count_r) <= SKID_DEPTH - LANES) |-> o_cell_ready);
`endif

endmodule
