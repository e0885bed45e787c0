// Output class queues and posted counts
module ins_tx_queues
  import ins_pkg::*;
  import ins_tx_pkg::*;
#(
    localparam int LANES = CELLS_PER_BEAT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and link state
    input logic i_upstream,
    input logic i_link_fall,

    // Written cells in arrival order
    input tx_ret_t i_ret[LANES],

    // Heads for the scheduler
    output logic     [NUM_QUEUES-1:0] o_head_valid,
    output tx_desc_t                  o_head        [NUM_QUEUES],
    output logic     [NUM_QUEUES-1:0] o_head_met,
    output logic     [NUM_QUEUES-1:0] o_head_stale,
    output logic     [NUM_QUEUES-1:0] o_second_valid,
    output tx_desc_t                  o_second      [NUM_QUEUES],
    output logic     [NUM_QUEUES-1:0] o_second_met,
    input  logic     [           1:0] i_desc_pops   [NUM_QUEUES],

    // Head places, and cell lists read for the output stage. Bank b answers for the place
    // of its parity, so a pair reads both banks.
    output logic     [TXQ_DESC_PTR_W-1:0] o_head_place[NUM_QUEUES],
    input  logic                          i_list_re,
    input  logic     [       QUEUE_W-1:0] i_list_queue,
    input  logic     [TXQ_DESC_PTR_W-1:0] i_list_place,
    output tx_list_t                      o_list      [LIST_BANKS]
);

  localparam int STAGE_CELLS = MAX_TLP_CELLS - 1;
  localparam int QUEUE_PLACES = TXQ_DESC_DEPTH / LIST_BANKS;
  localparam int LIST_W = $bits(tx_list_t);
  localparam int LANE_W = $clog2(LANES);

  logic      [   QUEUE_W-1:0] lane_queue [     LANES];
  tx_desc_t                   lane_desc  [     LANES];
  logic      [     LANES-1:0] lane_stale;
  logic      [     LANES-1:0] addr_push  [NUM_QUEUES];
  logic      [     LANES-1:0] desc_push  [NUM_QUEUES];
  logic      [TXQ_DESC_PTR_W-1:0] push_place[NUM_QUEUES];
  logic      [LIST_INDEX_W-1:0] place_index[NUM_QUEUES][LANES];
  logic      [     LANES-1:0] place_parity[NUM_QUEUES];

  // Cells of each queue's open TLP, and the list writes
  logic      [STAGE_CELLS-1:0][TXQ_ADDR_W-1:0] stage_r    [NUM_QUEUES];
  logic      [STAGE_CELLS-1:0][TXQ_ADDR_W-1:0] stage_nxt  [NUM_QUEUES];
  logic      [     LANES-1:0] lane_list_we;
  logic      [     LANES-1:0] lane_list_bank;
  logic      [     LANES-1:0] lane_list_parity;
  logic      [LIST_INDEX_W-1:0] lane_list_index[LANES];
  tx_list_t                   lane_list  [LANES];
  logic      [LIST_BANKS-1:0] park_valid_r;
  logic      [LIST_INDEX_W-1:0] park_index_r[LIST_BANKS];
  tx_list_t                   park_data_r[LIST_BANKS];
  logic      [LIST_BANKS-1:0] park_nxt;
  logic      [LIST_INDEX_W-1:0] park_index_nxt[LIST_BANKS];
  tx_list_t                   park_data_nxt[LIST_BANKS];
  logic      [LIST_BANKS-1:0] list_we;
  logic      [LIST_INDEX_W-1:0] list_waddr [LIST_BANKS];
  tx_list_t                   list_wdata [LIST_BANKS];
  logic      [LIST_INDEX_W-1:0] list_raddr [LIST_BANKS];
  logic      [     LIST_W-1:0] list_rdata [LIST_BANKS];
  logic      [POST_TAG_W-1:0] posted_left_r[NUM_VCS];
  logic      [           1:0] posted_pops_r[NUM_VCS];
  // The descriptor counts are checked by the queues themselves
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [TXQ_DESC_CNT_W-1:0] desc_count [NUM_QUEUES];
  /* verilator lint_on UNUSEDSIGNAL */

  // Step a list place, which wraps at the descriptor depth
  function automatic logic [TXQ_DESC_PTR_W-1:0] place_add(input logic [TXQ_DESC_PTR_W-1:0] place,
                                                          input int step);
    int sum;
    sum = int'(place) + step;
    return TXQ_DESC_PTR_W'((sum >= TXQ_DESC_DEPTH) ? sum - TXQ_DESC_DEPTH : sum);
  endfunction

  // Row of a queue's place in the bank of its parity, from the place without its parity
  function automatic logic [LIST_INDEX_W-1:0] list_index(input int queue,
                                                         input logic [TXQ_DESC_PTR_W-2:0] half);
    return LIST_INDEX_W'(queue * QUEUE_PLACES + int'(half));
  endfunction

  // Sort lanes into queues
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_queue[l] = QUEUE_W'(i_ret[l].meta.vc * NUM_CLASSES + i_ret[l].meta.cls);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int l = 0; l < LANES; l++) begin
        addr_push[q][l] = i_ret[l].valid && (lane_queue[l] == QUEUE_W'(unsigned'(q)));
        desc_push[q][l] = addr_push[q][l] && i_ret[l].last;
      end
    end
  end

  // Describe each TLP at its last cell
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      // The destination, sequence, barrier and pool fields are not needed here
      /* verilator lint_off UNUSEDSIGNAL */
      cell_meta_t meta;
      /* verilator lint_on UNUSEDSIGNAL */
      meta = i_ret[l].meta;
      lane_desc[l] = '{
          src: meta.src,
          ro: meta.ro,
          ncells: meta.ncells,
          data_credits: i_ret[l].info.data_credits,
          posted_tag: i_ret[l].posted_tag,
          intx: i_upstream && (meta.cls == CLS_P) && i_ret[l].info.intx,
          intx_pin: i_ret[l].info.intx_pin,
          intx_assert: i_ret[l].info.intx_assert,
          pme_ack: i_upstream && (meta.cls == CLS_P) && i_ret[l].info.pme_ack
      };
      lane_stale[l] = i_ret[l].stale;
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    localparam int CLS = q % NUM_CLASSES;
    localparam int VC = q / NUM_CLASSES;
    tx_desc_t queue_desc[LANES];
    for (genvar l = 0; l < LANES; l++) begin : g_desc
      // Store no message fields and no source outside the posted queue, since the pick
      // reads them only there. The cell list carries the source for the output stage.
      always_comb begin
        queue_desc[l] = lane_desc[l];
        if (CLS != POSTED) begin
          queue_desc[l].intx        = 1'b0;
          queue_desc[l].intx_pin    = '0;
          queue_desc[l].intx_assert = 1'b0;
          queue_desc[l].pme_ack     = 1'b0;
        end
        if (CLS != POSTED) begin
          queue_desc[l].src = '0;
        end
      end
    end
    ins_tx_queue #(
        .DESC_DEPTH(TXQ_DESC_DEPTH),
        .ORDERED   (CLS != POSTED),
        .RO_EXEMPT (CLS == COMPLETION)
    ) u_queue (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_desc_push   (desc_push[q]),
        .i_desc        (queue_desc),
        .o_head_valid  (o_head_valid[q]),
        .o_head        (o_head[q]),
        .o_head_met    (o_head_met[q]),
        .o_head_stale  (o_head_stale[q]),
        .o_second_valid(o_second_valid[q]),
        .o_second      (o_second[q]),
        .o_second_met  (o_second_met[q]),
        .i_desc_pops   (i_desc_pops[q]),
        .i_posted_left (posted_left_r[VC]),
        .i_link_fall   (i_link_fall),
        .i_desc_stale  (lane_stale),
        .o_head_place  (o_head_place[q]),
        .o_push_place  (push_place[q]),
        .o_desc_count  (desc_count[q])
    );
  end

  // Count posted TLPs that have left, per VC. The count takes its pops a cycle late, which
  // only holds NP and CPL TLPs back, to keep the pick off its adder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        posted_pops_r[v] <= '0;
        posted_left_r[v] <= '0;
      end
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        posted_pops_r[v] <= i_desc_pops[v*NUM_CLASSES+POSTED];
        posted_left_r[v] <= posted_left_r[v] + POST_TAG_W'(posted_pops_r[v]);
      end
    end
  end

  // Gather each TLP's cell addresses in its queue's stage, and write the whole list with
  // its last cell. A cell's place in its TLP comes with it, so a list takes each address
  // from the latest lane of this cycle that holds that place for the queue, or else from
  // the stage. Lanes of an earlier TLP of the queue come before the TLP's own.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      stage_nxt[q] = stage_r[q];
      for (int l = 0; l < LANES; l++) begin
        for (int c = 0; c < STAGE_CELLS; c++) begin
          if (addr_push[q][l] && (i_ret[l].index == NCELLS_W'(unsigned'(c)))) begin
            stage_nxt[q][c] = i_ret[l].addr;
          end
        end
      end
    end
    for (int l = 0; l < LANES; l++) begin
      logic [MAX_TLP_CELLS-1:0][TXQ_ADDR_W-1:0] staged;
      staged = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (addr_push[q][l]) begin
          staged = (MAX_TLP_CELLS * TXQ_ADDR_W)'(stage_r[q]);
        end
      end
      lane_list[l].src    = i_ret[l].meta.src;
      lane_list[l].dwords = i_ret[l].meta.dwords;
      for (int c = 0; c < MAX_TLP_CELLS; c++) begin
        logic [TXQ_ADDR_W-1:0] address;
        address = (c < STAGE_CELLS) ? staged[c] : i_ret[l].addr;
        for (int k = 0; k < l; k++) begin
          if (i_ret[k].valid && (lane_queue[k] == lane_queue[l]) &&
              (i_ret[k].index == NCELLS_W'(unsigned'(c)))) begin
            address = i_ret[k].addr;
          end
        end
        if (i_ret[l].index == NCELLS_W'(unsigned'(c))) begin
          address = i_ret[l].addr;
        end
        lane_list[l].cells[c] = address;
      end
    end
  end

  // Find each list's row from the places after the queue's next push, which do not wait
  // for the lanes. The place of a TLP is its descriptor place, so two TLPs of one queue
  // pushed together write different banks. The write side gives each last cell the bank
  // of its place, and retires no more last cells for a bank than the bank can write and
  // park.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int k = 0; k < LANES; k++) begin
        logic [TXQ_DESC_PTR_W-1:0] place;
        place              = place_add(push_place[q], k);
        place_index[q][k]  = list_index(q, place[TXQ_DESC_PTR_W-1:1]);
        place_parity[q][k] = place[0];
      end
    end
    for (int l = 0; l < LANES; l++) begin
      logic [LANE_W-1:0] lasts_before;
      lasts_before        = '0;
      lane_list_index[l]  = '0;
      lane_list_parity[l] = 1'b0;
      lane_list_we[l]     = 1'b0;
      for (int k = 0; k < l; k++) begin
        lasts_before = lasts_before +
                       LANE_W'(i_ret[k].valid && i_ret[k].last && (lane_queue[k] == lane_queue[l]));
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (addr_push[q][l]) begin
          for (int k = 0; k < LANES; k++) begin
            if (lasts_before == LANE_W'(unsigned'(k))) begin
              lane_list_index[l]  = place_index[q][k];
              lane_list_parity[l] = place_parity[q][k];
            end
          end
          lane_list_we[l] = desc_push[q][l];
        end
      end
      lane_list_bank[l] = i_ret[l].bank;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      stage_r[q] <= stage_nxt[q];
    end
  end

  // Route each list to the bank of its place. A list parked last cycle goes first, and a
  // second list for the bank is parked for the next cycle. The pick reads a list two cycles
  // after its push at the earliest, so a parked list has always landed by then.
  always_comb begin
    for (int b = 0; b < LIST_BANKS; b++) begin
      list_we[b]        = park_valid_r[b];
      list_waddr[b]     = park_index_r[b];
      list_wdata[b]     = park_data_r[b];
      park_nxt[b]       = 1'b0;
      park_index_nxt[b] = park_index_r[b];
      park_data_nxt[b]  = park_data_r[b];
      for (int l = 0; l < LANES; l++) begin
        if (lane_list_we[l] && (lane_list_bank[l] == 1'(b))) begin
          if (!list_we[b]) begin
            list_we[b]    = 1'b1;
            list_waddr[b] = lane_list_index[l];
            list_wdata[b] = lane_list[l];
          end else begin
            park_nxt[b]       = 1'b1;
            park_index_nxt[b] = lane_list_index[l];
            park_data_nxt[b]  = lane_list[l];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r <= '0;
    end else begin
      park_valid_r <= park_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < LIST_BANKS; b++) begin
      park_index_r[b] <= park_index_nxt[b];
      park_data_r[b]  <= park_data_nxt[b];
    end
  end

  // Read the picked place in its bank and the place after it in the other
  always_comb begin
    // The parity of the next place is the other bank's
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TXQ_DESC_PTR_W-1:0] next_place;
    /* verilator lint_on UNUSEDSIGNAL */
    next_place = place_add(i_list_place, 1);
    for (int b = 0; b < LIST_BANKS; b++) begin
      list_raddr[b] = (i_list_place[0] == 1'(b)) ?
          list_index(int'(i_list_queue), i_list_place[TXQ_DESC_PTR_W-1:1]) :
          list_index(int'(i_list_queue), next_place[TXQ_DESC_PTR_W-1:1]);
    end
  end

  for (genvar b = 0; b < LIST_BANKS; b++) begin : g_list_bank
    ins_ram_2p #(
        .DEPTH(LIST_BANK_DEPTH),
        .WIDTH(LIST_W)
    ) u_list (
        .i_clk  (i_clk),
        .i_re   (i_list_re),
        .i_raddr(list_raddr[b]),
        .o_rdata(list_rdata[b]),
        .i_we   (list_we[b]),
        .i_waddr(list_waddr[b]),
        .i_wdata(list_wdata[b])
    );
    assign o_list[b] = tx_list_t'(list_rdata[b]);
  end

`ifndef SYNTHESIS
  // A picked place is not written again in the cycle of its read
  a_list_read_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_list_re |-> !(list_we[i_list_place[0]] &&
                    (list_waddr[i_list_place[0]] == list_raddr[i_list_place[0]])));

  // The bank given at arrival is the parity of the list's place
  for (genvar l = 0; l < LANES; l++) begin : g_bank_checks
    a_list_bank_parity :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_list_we[l] |-> (lane_list_bank[l] == lane_list_parity[l]));
  end

  // The write side retires no more lists for a bank than it can write and park
  a_list_bank_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'($countones(lane_list_we & lane_list_bank)) + 32'(park_valid_r[1]) <= 2) &&
    (32'($countones(lane_list_we & ~lane_list_bank)) + 32'(park_valid_r[0]) <= 2));
`endif

endmodule
