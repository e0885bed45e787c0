// Slot table of descriptors and links, banked like the cells
module ins_reseq_table
  import ins_pkg::*;
#(
    parameter  int NUM_PLANES = MAX_PLANES,
    parameter  int RELEASES   = 2,
    parameter  int SLOTS      = RESEQ_CELLS,
    parameter  int BANKS      = 8,
    parameter  int DESC_W     = 81,
    parameter  int LINK_W     = 30,
    localparam int SLOT_W     = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Descriptors of complete TLPs, at most one per plane, in different banks
    input logic [NUM_PLANES-1:0] i_desc_valid,
    input logic [    SLOT_W-1:0] i_desc_slot [NUM_PLANES],
    input logic [    DESC_W-1:0] i_desc_data [NUM_PLANES],

    // Links decided this cycle, at most one per plane
    input logic [NUM_PLANES-1:0] i_link_valid,
    input logic [    SLOT_W-1:0] i_link_slot [NUM_PLANES],
    input logic [    LINK_W-1:0] i_link_data [NUM_PLANES],

    // Slots popped from their lists, whose waiting links are dropped
    input logic [RELEASES-1:0] i_pop_valid,
    input logic [  SLOT_W-1:0] i_pop_slot [RELEASES],

    // Reads of the release lanes, and the lane that keeps a bank both want
    input logic [RELEASES-1:0] i_read_valid,
    input logic [  SLOT_W-1:0] i_read_slot [RELEASES],
    input logic                i_read_first,

    // Words read, a cycle later, with waiting links forwarded
    output logic [DESC_W-1:0] o_read_desc[RELEASES],
    output logic [LINK_W-1:0] o_read_link[RELEASES],

    // Planes whose next completion must wait for the link writes
    output logic [NUM_PLANES-1:0] o_plane_hold
);

  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_DEPTH = SLOTS / BANKS;
  localparam int INDEX_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int WORD_W = DESC_W + LINK_W;
  localparam int DATA_W = (DESC_W > LINK_W) ? DESC_W : LINK_W;
  localparam int PEND = 5;
  localparam int PEND_W = $clog2(PEND + 1);
  localparam int PEND_IDX_W = $clog2(PEND);
  localparam int PLANE_IDX_W = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;

  // Cycles a link waits before the planes stop completing TLPs for it
  localparam int URGENT_WAIT = 2;

  typedef struct packed {
    logic              live;
    logic [SLOT_W-1:0] slot;
    logic [LINK_W-1:0] link;
  } pend_t;

  typedef struct packed {
    logic               valid;
    logic               desc;
    logic [INDEX_W-1:0] index;
    logic [DATA_W-1:0]  data;
  } stage_t;

  // Links as decided, then waiting for their bank, per plane, oldest first
  pend_t                    link_in_r       [NUM_PLANES];
  logic   [ NUM_PLANES-1:0] link_in_valid_r;
  pend_t                    pend_r          [NUM_PLANES] [PEND];
  logic   [     PEND_W-1:0] count_r         [NUM_PLANES];
  logic   [            1:0] wait_r          [NUM_PLANES];
  logic   [PLANE_IDX_W-1:0] prio_r;
  logic   [ NUM_PLANES-1:0] link_land;
  logic                     urgent_r;

  // Writes of the next cycle, one per bank, from registers
  stage_t                   stage_nxt       [     BANKS];
  stage_t                   stage_r         [     BANKS];

  // Bank ports
  logic   [      BANKS-1:0] bank_we;
  logic   [    INDEX_W-1:0] bank_waddr      [     BANKS];
  logic   [     WORD_W-1:0] bank_wdata      [     BANKS];
  logic   [     WORD_W-1:0] bank_wmask      [     BANKS];
  logic   [      BANKS-1:0] bank_re;
  logic   [    INDEX_W-1:0] bank_raddr      [     BANKS];
  logic   [     WORD_W-1:0] bank_rdata      [     BANKS];

  // Reads and what they take from writes not yet in the RAM
  logic   [     BANK_W-1:0] read_bank_r     [  RELEASES];
  logic   [   RELEASES-1:0] forward_r;
  logic   [     LINK_W-1:0] forward_link_r  [  RELEASES];
  logic   [   RELEASES-1:0] staged_r;
  logic   [   RELEASES-1:0] staged_desc_r;
  logic   [     DATA_W-1:0] staged_data_r   [  RELEASES];

  // Bank and index of a slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] bank_of(input logic [SLOT_W-1:0] slot);
    return slot[SLOT_W-1-:BANK_W];
  endfunction

  function automatic logic [INDEX_W-1:0] index_of(input logic [SLOT_W-1:0] slot);
    if (BANK_DEPTH > 1) begin
      return INDEX_W'(slot[SLOT_W-BANK_W-1:0]);
    end
    return '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Choose each bank's write of the next cycle: a descriptor first, because its cell was
  // written in the same bank and no other, then the oldest waiting link from a rotating plane.
  // A link whose slot was popped since leaves without a write.
  always_comb begin
    link_land = '0;
    for (int k = 0; k < NUM_PLANES; k++) begin
      if ((count_r[k] != '0) && !pend_r[k][0].live) begin
        link_land[k] = 1'b1;
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      stage_nxt[b] = '0;
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (i_desc_valid[k] && (bank_of(i_desc_slot[k]) == BANK_W'(b))) begin
          stage_nxt[b].valid = 1'b1;
          stage_nxt[b].desc  = 1'b1;
          stage_nxt[b].index = index_of(i_desc_slot[k]);
          stage_nxt[b].data  = DATA_W'(i_desc_data[k]);
        end
      end
      for (int o = 0; o < NUM_PLANES; o++) begin
        logic [PLANE_IDX_W-1:0] k;
        k = prio_r + PLANE_IDX_W'(o);
        if (!stage_nxt[b].valid && (count_r[k] != '0) && pend_r[k][0].live && (bank_of(
                pend_r[k][0].slot
            ) == BANK_W'(b))) begin
          link_land[k]       = 1'b1;
          stage_nxt[b].valid = 1'b1;
          stage_nxt[b].index = index_of(pend_r[k][0].slot);
          stage_nxt[b].data  = DATA_W'(pend_r[k][0].link);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        stage_r[b].valid <= 1'b0;
      end
    end else begin
      stage_r <= stage_nxt;
    end
  end

  // Write each bank from its stage. A descriptor also clears the valid bit of the slot's link,
  // which the top bit of a link word holds, so that a new TLP in the slot has no successor.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_we[b]    = stage_r[b].valid;
      bank_waddr[b] = stage_r[b].index;
      if (stage_r[b].desc) begin
        bank_wdata[b] = WORD_W'(stage_r[b].data[DESC_W-1:0]);
        bank_wmask[b] = {1'b1, {(LINK_W - 1) {1'b0}}, {DESC_W{1'b1}}};
      end else begin
        bank_wdata[b] = {stage_r[b].data[LINK_W-1:0], DESC_W'(0)};
        bank_wmask[b] = {{LINK_W{1'b1}}, DESC_W'(0)};
      end
    end
  end

  // Register the links as they are decided, then queue them behind the waiting ones of their
  // plane. A link whose slot is popped meanwhile is kept as dead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_in_valid_r <= '0;
    end else begin
      link_in_valid_r <= i_link_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      link_in_r[k] <= {1'b1, i_link_slot[k], i_link_data[k]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        count_r[k] <= '0;
        wait_r[k]  <= '0;
      end
      prio_r   <= '0;
      urgent_r <= 1'b0;
    end else begin
      logic urgent;
      urgent = 1'b0;
      for (int k = 0; k < NUM_PLANES; k++) begin
        count_r[k] <= count_r[k] - PEND_W'(link_land[k]) + PEND_W'(link_in_valid_r[k]);
        if ((count_r[k] == '0) || link_land[k]) begin
          wait_r[k] <= '0;
        end else if (wait_r[k] != 2'(URGENT_WAIT)) begin
          wait_r[k] <= wait_r[k] + 1'b1;
        end
        if ((count_r[k] != '0) && !link_land[k] && (wait_r[k] >= 2'(URGENT_WAIT - 1))) begin
          urgent = 1'b1;
        end
      end
      prio_r   <= (prio_r == PLANE_IDX_W'(NUM_PLANES - 1)) ? '0 : prio_r + 1'b1;
      urgent_r <= urgent;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      pend_t              next    [PEND];
      // The hold keeps the count below the depth before a push
      /* verilator lint_off UNUSEDSIGNAL */
      logic  [PEND_W-1:0] kept;
      /* verilator lint_on UNUSEDSIGNAL */
      pend_t              arrival;
      kept    = count_r[k] - PEND_W'(link_land[k]);
      arrival = link_in_r[k];
      for (int j = 0; j < RELEASES; j++) begin
        if (i_pop_valid[j] && (link_in_r[k].slot == i_pop_slot[j])) begin
          arrival.live = 1'b0;
        end
      end
      for (int e = 0; e < PEND; e++) begin
        next[e] = pend_r[k][e];
        for (int j = 0; j < RELEASES; j++) begin
          if (i_pop_valid[j] && (pend_r[k][e].slot == i_pop_slot[j])) begin
            next[e].live = 1'b0;
          end
        end
      end
      if (link_land[k]) begin
        for (int e = 0; e < PEND - 1; e++) begin
          next[e] = next[e+1];
        end
      end
      if (link_in_valid_r[k]) begin
        next[kept[PEND_IDX_W-1:0]] = arrival;
      end
      pend_r[k] <= next;
    end
  end

  // Hold a plane's next last cell while its links could overflow the queue, and every plane's
  // while a link is urgent, so that no descriptor takes a bank two cycles on
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      o_plane_hold[k] = ((count_r[k] + PEND_W'(link_in_valid_r[k])) >= PEND_W'(PEND - 1)) ||
                        urgent_r;
    end
  end

  // Read each bank for the lane that wants it, the first lane where both do
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [RELEASES-1:0] wants;
      for (int j = 0; j < RELEASES; j++) begin
        wants[j] = i_read_valid[j] && (bank_of(i_read_slot[j]) == BANK_W'(b));
      end
      bank_re[b] = wants != '0;
      if (wants[i_read_first] || (wants == '0)) begin
        bank_raddr[b] = index_of(i_read_slot[i_read_first]);
      end else begin
        bank_raddr[b] = index_of(i_read_slot[!i_read_first]);
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    ins_reseq_ram #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (bank_re[b]),
        .i_raddr(bank_raddr[b]),
        .o_rdata(bank_rdata[b]),
        .i_we   (bank_we[b]),
        .i_waddr(bank_waddr[b]),
        .i_wdata(bank_wdata[b]),
        .i_wmask(bank_wmask[b])
    );
  end

  // Take what the read misses in the cycle of the read: the write of the bank's stage, which
  // lands at the end of that cycle, and a link still waiting or decided in that cycle
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < RELEASES; j++) begin
      logic                hit;
      logic   [LINK_W-1:0] link;
      stage_t              stage;
      hit  = 1'b0;
      link = '0;
      for (int k = 0; k < NUM_PLANES; k++) begin
        for (int e = 0; e < PEND; e++) begin
          if ((PEND_W'(e) < count_r[k]) && pend_r[k][e].live &&
              (pend_r[k][e].slot == i_read_slot[j])) begin
            hit  = 1'b1;
            link = pend_r[k][e].link;
          end
        end
      end
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (link_in_valid_r[k] && (link_in_r[k].slot == i_read_slot[j])) begin
          hit  = 1'b1;
          link = link_in_r[k].link;
        end
      end
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (i_link_valid[k] && (i_link_slot[k] == i_read_slot[j])) begin
          hit  = 1'b1;
          link = i_link_data[k];
        end
      end
      stage = stage_r[bank_of(i_read_slot[j])];
      forward_r[j]      <= hit;
      forward_link_r[j] <= link;
      staged_r[j]       <= stage.valid && (stage.index == index_of(i_read_slot[j]));
      staged_desc_r[j]  <= stage.desc;
      staged_data_r[j]  <= stage.data;
      read_bank_r[j]    <= bank_of(i_read_slot[j]);
    end
  end

  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      logic [WORD_W-1:0] word;
      word = bank_rdata[read_bank_r[j]];
      if (staged_r[j] && staged_desc_r[j]) begin
        word[DESC_W-1:0] = staged_data_r[j][DESC_W-1:0];
        word[WORD_W-1]   = 1'b0;
      end
      if (staged_r[j] && !staged_desc_r[j]) begin
        word[WORD_W-1:DESC_W] = staged_data_r[j][LINK_W-1:0];
      end
      o_read_desc[j] = word[DESC_W-1:0];
      o_read_link[j] = forward_r[j] ? forward_link_r[j] : word[WORD_W-1:DESC_W];
    end
  end

`ifndef SYNTHESIS
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_chk_plane
    a_link_push_has_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_in_valid_r[k] |-> ((count_r[k] - PEND_W'(link_land[k])) < PEND_W'(PEND)));
    a_link_wait_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r[k] != '0) |-> ##[0:URGENT_WAIT+2*NUM_PLANES+2] link_land[k]);
    for (genvar o = 0; o < k; o++) begin : g_other
      a_desc_banks_differ :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_desc_valid[k] && i_desc_valid[o]) |->
        (bank_of(
          i_desc_slot[k]
      ) != bank_of(
          i_desc_slot[o]
      )));
    end
  end
`endif

endmodule
