// Output class queue
module ins_tx_queue
  import ins_pkg::*;
  import ins_tx_pkg::*;
#(
    parameter int  DESC_DEPTH = 32,
    parameter bit  ORDERED    = 1'b0,
    parameter bit  RO_EXEMPT  = 1'b0,
    localparam int DESC_PTR_W = $clog2(DESC_DEPTH),
    localparam int DESC_CNT_W = $clog2(DESC_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Descriptors, by lane
    input logic     [CELLS_PER_BEAT-1:0] i_desc_push,
    input tx_desc_t                      i_desc     [CELLS_PER_BEAT],

    // Head TLP and the one behind it
    output logic                      o_head_valid,
    output tx_desc_t                  o_head,
    output logic                      o_head_met,
    output logic                      o_head_stale,
    output logic                      o_second_valid,
    output tx_desc_t                  o_second,
    output logic                      o_second_met,
    input  logic     [           1:0] i_desc_pops,

    // Posted TLPs of the VC that have left, not read by a posted queue
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [POST_TAG_W-1:0] i_posted_left,
    /* verilator lint_on UNUSEDSIGNAL */

    // Link state
    input logic                      i_link_fall,
    input logic [CELLS_PER_BEAT-1:0] i_desc_stale,

    // List places of the head and of the next push
    output logic [DESC_PTR_W-1:0] o_head_place,
    output logic [DESC_PTR_W-1:0] o_push_place,
    output logic [DESC_CNT_W-1:0] o_desc_count
);

  localparam int DESC_BANKS = CELLS_PER_BEAT;
  localparam int DESC_BANK_DEPTH = DESC_DEPTH / DESC_BANKS;
  localparam int DESC_BANK_W = $clog2(DESC_BANKS);
  localparam int DESC_INDEX_W = DESC_PTR_W - DESC_BANK_W;
  localparam int DESC_W = $bits(tx_desc_t);

  // Tag and RO bit, the part of a descriptor that the walk reads
  typedef struct packed {
    logic                  ro;
    logic [POST_TAG_W-1:0] posted_tag;
  } walk_entry_t;

  logic     [  DESC_BANKS-1:0] desc_we;
  logic     [DESC_INDEX_W-1:0] desc_waddr     [DESC_BANKS];
  tx_desc_t                    desc_wdata     [DESC_BANKS];
  logic     [DESC_INDEX_W-1:0] desc_raddr     [DESC_BANKS];
  logic     [      DESC_W-1:0] desc_rdata     [DESC_BANKS];
  logic     [  DESC_BANKS-1:0] desc_bypass_r;
  tx_desc_t                    desc_bypass_data_r[DESC_BANKS];
  tx_desc_t                    desc_out       [DESC_BANKS];
  tx_desc_t                    head_r;
  tx_desc_t                    second_r;
  tx_desc_t                    position_desc  [4];
  logic     [  DESC_PTR_W-1:0] desc_rd_nxt;
  logic     [  DESC_PTR_W-1:0] walk_ptr_nxt;
  logic                        walk_jump;
  // A posted queue has no walk
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        walk_fresh_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [DESC_PTR_W-1:0] desc_wr_r;
  logic     [DESC_PTR_W-1:0] desc_rd_r;
  logic     [DESC_CNT_W-1:0] desc_count_r;
  logic     [DESC_CNT_W-1:0] desc_count_nxt;
  logic     [           2:0] desc_pushes;
  logic     [           2:0] stale_pushes;

  logic     [DESC_CNT_W-1:0] met_count_r;
  logic     [DESC_CNT_W-1:0] met_count_nxt;
  logic     [DESC_CNT_W-1:0] stale_r;
  logic     [DESC_CNT_W-1:0] stale_nxt;
  logic     [DESC_CNT_W-1:0] stale_now;
  logic     [           1:0] stale_pops_r;
  logic     [DESC_PTR_W-1:0] walk_ptr;
  logic                      walk_met;

  // Count pushes ahead of each lane
  function automatic logic [2:0] ones_below(input logic [CELLS_PER_BEAT-1:0] vec, input int lane);
    logic [2:0] total;
    total = '0;
    for (int l = 0; l < lane; l++) begin
      total = total + 3'(vec[l]);
    end
    return total;
  endfunction

  // Wrap a list position, which is less than twice the depth. The depth is a multiple of
  // the bank count, so the bank bits need no wrap.
  function automatic logic [DESC_PTR_W-1:0] desc_wrap(input logic [DESC_PTR_W:0] position);
    return (position >= (DESC_PTR_W + 1)'(DESC_DEPTH)) ?
        DESC_PTR_W'(position - (DESC_PTR_W + 1)'(DESC_DEPTH)) : DESC_PTR_W'(position);
  endfunction

  function automatic logic [DESC_PTR_W-1:0] desc_add(input logic [DESC_PTR_W-1:0] position,
                                                     input logic [DESC_PTR_W-1:0] step);
    return desc_wrap((DESC_PTR_W + 1)'(position) + (DESC_PTR_W + 1)'(step));
  endfunction

  assign desc_pushes = ones_below(i_desc_push, CELLS_PER_BEAT);
  assign stale_pushes = ones_below(i_desc_push & i_desc_stale, CELLS_PER_BEAT);

  // Append descriptors in lane order, four banks by list position. The next four positions
  // fall one in each bank, so each bank's row comes from the write pointer alone and the
  // lanes only choose the data.
  always_comb begin
    for (int b = 0; b < DESC_BANKS; b++) begin
      logic [DESC_BANK_W-1:0] ahead;
      ahead         = DESC_BANK_W'(unsigned'(b)) - desc_wr_r[DESC_BANK_W-1:0];
      desc_waddr[b] = DESC_INDEX_W'(desc_add(desc_wr_r, DESC_PTR_W'(ahead)) >> DESC_BANK_W);
      desc_we[b]    = 1'b0;
      desc_wdata[b] = '0;
    end
    for (int l = 0; l < CELLS_PER_BEAT; l++) begin
      logic [DESC_BANK_W-1:0] bank;
      bank = desc_wr_r[DESC_BANK_W-1:0] + DESC_BANK_W'(ones_below(i_desc_push, l));
      for (int b = 0; b < DESC_BANKS; b++) begin
        logic hit;
        hit           = i_desc_push[l] && (bank == DESC_BANK_W'(unsigned'(b)));
        desc_we[b]    = desc_we[b] || hit;
        desc_wdata[b] = tx_desc_t'(desc_wdata[b] | (i_desc[l] & {DESC_W{hit}}));
      end
    end
  end

  // Read the four positions past the head and the TLP behind it. At most two leave in a
  // cycle, so the two that follow them next cycle are among these, and the read waits for
  // no pick.
  // Form the next head for every number of pops, then choose, since the pops come late
  always_comb begin
    logic [DESC_PTR_W-1:0] rd_after[4];
    for (int k = 0; k < 4; k++) begin
      rd_after[k] = desc_add(desc_rd_r, DESC_PTR_W'(k));
    end
    desc_rd_nxt = rd_after[i_desc_pops];
  end

  always_comb begin
    for (int b = 0; b < DESC_BANKS; b++) begin
      logic [DESC_PTR_W-1:0] ahead;
      logic [DESC_BANK_W-1:0] offset;
      ahead         = desc_add(desc_rd_r, DESC_PTR_W'(2));
      offset        = DESC_BANK_W'(unsigned'(b)) - ahead[DESC_BANK_W-1:0];
      desc_raddr[b] = DESC_INDEX_W'(desc_add(ahead, DESC_PTR_W'(offset)) >> DESC_BANK_W);
    end
  end

  for (genvar b = 0; b < DESC_BANKS; b++) begin : g_desc_bank
    ins_ram_2p #(
        .DEPTH(DESC_BANK_DEPTH),
        .WIDTH(DESC_W)
    ) u_desc (
        .i_clk  (i_clk),
        .i_re   (1'b1),
        .i_raddr(desc_raddr[b]),
        .o_rdata(desc_rdata[b]),
        .i_we   (desc_we[b]),
        .i_waddr(desc_waddr[b]),
        .i_wdata(desc_wdata[b])
    );
  end

  // Pass a descriptor written in the cycle it is read, since a new TLP can head the list at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_bypass_r <= '0;
    end else begin
      for (int b = 0; b < DESC_BANKS; b++) begin
        desc_bypass_r[b] <= desc_we[b] && (desc_waddr[b] == desc_raddr[b]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DESC_BANKS; b++) begin
      desc_bypass_data_r[b] <= desc_wdata[b];
    end
  end

  always_comb begin
    for (int b = 0; b < DESC_BANKS; b++) begin
      desc_out[b] = desc_bypass_r[b] ? desc_bypass_data_r[b] : tx_desc_t'(desc_rdata[b]);
    end
  end

  // Hold the head and the TLP behind it in registers, so the scheduler starts from flops.
  // Each of the next four positions comes from these, from the read ahead, or from a
  // write in this cycle when the queue is that short.
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      logic [DESC_BANK_W-1:0] bank;
      bank = desc_rd_r[DESC_BANK_W-1:0] + DESC_BANK_W'(unsigned'(k));
      if (desc_count_r > DESC_CNT_W'(unsigned'(k))) begin
        position_desc[k] = (k == 0) ? head_r : (k == 1) ? second_r : desc_out[bank];
      end else begin
        position_desc[k] = desc_wdata[bank];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    head_r   <= position_desc[i_desc_pops];
    second_r <= position_desc[i_desc_pops+1'b1];
  end

  assign o_head_valid = (desc_count_r != '0);
  assign o_head = head_r;
  assign o_second_valid = (desc_count_r > DESC_CNT_W'(1'b1));
  assign o_second = second_r;
  assign o_head_stale = (stale_now != '0);
  assign o_desc_count = desc_count_r;
  assign o_head_place = desc_rd_r;
  assign o_push_place = desc_wr_r;

  // Walk the queue marking TLPs whose earlier posted TLPs have left
  // Keep the walk position as a register, equal to the head plus the marked count
  assign walk_jump = DESC_CNT_W'(i_desc_pops) > met_count_r;

  always_comb begin
    if (walk_jump) begin
      walk_ptr_nxt = desc_rd_nxt;
    end else begin
      walk_ptr_nxt = walk_met ? desc_add(walk_ptr, DESC_PTR_W'(1)) : walk_ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_ptr     <= '0;
      walk_fresh_r <= 1'b0;
    end else begin
      walk_ptr     <= walk_ptr_nxt;
      walk_fresh_r <= !walk_jump;
    end
  end

  // Keep a copy of the tags for the walk, read from the walk position on. The walk moves
  // one place a cycle, so the next position is among them. After a jump past discarded
  // heads the walk waits a cycle for its read.
  if (ORDERED) begin : g_walk
    logic        [   DESC_BANKS-1:0] walk_bypass_r;
    walk_entry_t                     walk_bypass_data_r[DESC_BANKS];
    logic        [DESC_INDEX_W-1:0] walk_raddr[DESC_BANKS];
    logic        [$bits(walk_entry_t)-1:0] walk_rdata[DESC_BANKS];
    walk_entry_t                     walk_entry;
    logic        [   POST_TAG_W-1:0] walk_gap;

    for (genvar b = 0; b < DESC_BANKS; b++) begin : g_bank
      walk_entry_t          wdata;
      logic [DESC_BANK_W-1:0] offset;
      assign wdata = '{ro: desc_wdata[b].ro, posted_tag: desc_wdata[b].posted_tag};
      assign offset = DESC_BANK_W'(unsigned'(b)) - walk_ptr[DESC_BANK_W-1:0];
      assign walk_raddr[b] = DESC_INDEX_W'(desc_add(walk_ptr, DESC_PTR_W'(offset)) >> DESC_BANK_W);
      ins_ram_2p #(
          .DEPTH(DESC_BANK_DEPTH),
          .WIDTH($bits(walk_entry_t))
      ) u_walk (
          .i_clk  (i_clk),
          .i_re   (1'b1),
          .i_raddr(walk_raddr[b]),
          .o_rdata(walk_rdata[b]),
          .i_we   (desc_we[b]),
          .i_waddr(desc_waddr[b]),
          .i_wdata(wdata)
      );
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        walk_bypass_r <= '0;
      end else begin
        for (int b = 0; b < DESC_BANKS; b++) begin
          walk_bypass_r[b] <= desc_we[b] && (desc_waddr[b] == walk_raddr[b]);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int b = 0; b < DESC_BANKS; b++) begin
        walk_bypass_data_r[b] <= '{ro: desc_wdata[b].ro, posted_tag: desc_wdata[b].posted_tag};
      end
    end

    always_comb begin
      logic [DESC_BANK_W-1:0] bank;
      bank       = walk_ptr[DESC_BANK_W-1:0];
      walk_entry = walk_bypass_r[bank] ? walk_bypass_data_r[bank] : walk_entry_t'(walk_rdata[bank]);
    end

    assign walk_gap = i_posted_left - walk_entry.posted_tag;
    assign walk_met = walk_fresh_r && (met_count_r < desc_count_r) &&
                      ((RO_EXEMPT && walk_entry.ro) || !walk_gap[POST_TAG_W-1]);
  end else begin : g_no_walk
    assign walk_met = 1'b0;
  end

  // Mark everything queued at a link fall, and every stale arrival, for discard. Form the
  // counts for every number of pops, then choose, so that the pick only drives a mux.
  // The stale count takes its pops a cycle late, and subtracts them at the start of the
  // next cycle, to keep the pick off its adder.
  assign stale_now = (DESC_CNT_W'(stale_pops_r) > stale_r) ? '0 :
                     stale_r - DESC_CNT_W'(stale_pops_r);

  always_comb begin
    logic [DESC_CNT_W-1:0] met_after[4];
    logic [DESC_CNT_W-1:0] count_after[4];
    for (int k = 0; k < 4; k++) begin
      met_after[k]   = (DESC_CNT_W'(k) > met_count_r) ? '0 :
                       met_count_r - DESC_CNT_W'(k) + DESC_CNT_W'(walk_met);
      count_after[k] = desc_count_r + DESC_CNT_W'(desc_pushes) - DESC_CNT_W'(k);
    end
    met_count_nxt  = ORDERED ? met_after[i_desc_pops] : '0;
    desc_count_nxt = count_after[i_desc_pops];
    stale_nxt      = i_link_fall ? desc_count_r + DESC_CNT_W'(desc_pushes) :
                                   stale_now + DESC_CNT_W'(stale_pushes);
  end

  assign o_head_met = !ORDERED || (met_count_r != '0);
  assign o_second_met = !ORDERED || (met_count_r > DESC_CNT_W'(1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_wr_r    <= '0;
      desc_rd_r    <= '0;
      desc_count_r <= '0;
      met_count_r  <= '0;
      stale_r      <= '0;
      stale_pops_r <= '0;
    end else begin
      desc_wr_r    <= desc_add(desc_wr_r, DESC_PTR_W'(desc_pushes));
      desc_rd_r    <= desc_rd_nxt;
      desc_count_r <= desc_count_nxt;
      met_count_r  <= met_count_nxt;
      stale_r      <= stale_nxt;
      stale_pops_r <= i_desc_pops;
    end
  end

`ifndef SYNTHESIS
  a_desc_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(desc_count_r) + 32'(desc_pushes)) <= DESC_DEPTH);
  a_desc_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_desc_pops) <= 32'(desc_count_r));
  a_met_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) met_count_r <= desc_count_r);
  a_walk_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ORDERED || (walk_ptr == desc_add(desc_rd_r, DESC_PTR_W'(met_count_r))));
  a_stale_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_now <= desc_count_r);
`endif

endmodule
