// Plane reader with descriptor fetch and two-read prefetch
module ins_ibuf_reader
  import ins_pkg::*;
#(
    parameter  int PREFETCH = 5,
    localparam int ADDR_W   = IBUF_ADDR_W,
    localparam int SLOT_W   = $clog2(IBUF_BCAST_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // TLP granted by the plane
    input logic                  i_grant,
    input logic [DESC_TAG_W-1:0] i_grant_tag,
    input logic                  i_grant_lane,
    input logic [  NCELLS_W-1:0] i_grant_cells,
    input logic [    PORT_W-1:0] i_grant_dst,

    // Head of the list granted last, whose descriptor and metadata are fetched ahead
    input logic                  i_spec_valid,
    input logic [    PORT_W-1:0] i_spec_dst,
    input logic [DESC_TAG_W-1:0] i_spec_tag,
    input logic                  i_spec_lane,

    // Descriptor and metadata fetches, granted now, answered next cycle
    output logic                  o_desc_req,
    output logic                  o_desc_ahead,
    output logic [DESC_TAG_W-1:0] o_desc_tag,
    input  logic                  i_desc_grant,
    input  ibuf_desc_t            i_desc,
    output logic                  o_meta_req,
    output logic                  o_meta_ahead,
    output logic [DESC_TAG_W-1:0] o_meta_tag,
    output logic                  o_meta_lane,
    input  logic                  i_meta_grant,
    input  cell_meta_t            i_meta,

    // Two cell buffer read ports from registers, port 0 always the older cell
    output logic [       1:0] o_rd_valid,
    output logic [ADDR_W-1:0] o_rd_addr      [2],
    input  logic [       1:0] i_rd_grant,
    input  logic [       1:0] i_rd_data_valid,
    input  logic [CELL_W-1:0] i_rd_data      [2],

    // Cells toward the plane
    output cell_t o_cell,
    input  logic  i_cell_ready,

    // Frees: cells of a forwarded TLP as they are read, a whole broadcast TLP after its last copy
    output logic [           1:0] o_free_valid,
    output logic [    ADDR_W-1:0] o_free_addr   [2],
    output logic                  o_drain_valid,
    output logic [    ADDR_W-1:0] o_drain_addr,
    output logic                  o_tag_free,
    output logic [DESC_TAG_W-1:0] o_tag_free_tag,

    // Last read of a broadcast copy, answered in the same cycle
    output logic              o_copy_done,
    output logic [SLOT_W-1:0] o_copy_slot,
    input  logic              i_copy_last,

    // Credits of TLPs whose storage is freed
    output logic       [            1:0] o_credit_valid,
    output logic       [       VC_W-1:0] o_credit_vc   [2],
    output tlp_class_e                   o_credit_cls  [2],
    output logic       [TLP_DCRED_W-1:0] o_credit_data [2],

    // Nothing held for the plane
    output logic o_empty
);

  localparam int CELL_IDX_W = NCELLS_W;
  localparam int CTX = PLANE_GRANTS;
  localparam int COUNT_W = $clog2(PREFETCH + 1);
  localparam int SOURCES = CTX + 1;
  localparam int GRANT_SOURCE = CTX;
  localparam int SOURCE_W = $clog2(SOURCES);

  typedef struct packed {
    logic                  valid;
    logic [DESC_TAG_W-1:0] tag;
    logic                  lane;
    logic [NCELLS_W-1:0]   ncells;
    logic                  desc_ok;
    logic                  desc_fly;
    logic                  meta_ok;
    logic                  meta_fly;
    logic                  placed;
    ibuf_desc_t            desc;
    cell_meta_t            meta;
  } context_t;

  // Granted TLPs, oldest at ctx_head_r; a context lives until its last cell leaves
  context_t                  ctx_r          [CTX];
  logic                      ctx_head_r;
  logic                      ctx_retire;
  logic                      new_slot;
  logic                      desc_slot;
  logic                      meta_slot;
  logic                      desc_at_grant;
  logic                      desc_back_r;
  logic                      desc_back_slot_r;
  logic                      meta_back_r;
  logic                      meta_back_slot_r;
  logic                      desc_need;
  logic                      meta_need;

  // Descriptor and metadata fetched ahead for the next grant of the same list
  logic                      ahead_valid_r;
  logic     [DESC_TAG_W-1:0] ahead_tag_r;
  logic     [    PORT_W-1:0] ahead_dst_r;
  logic                      ahead_match;
  logic                      ahead_lane_r;
  logic                      ahead_desc_ok_r;
  logic                      ahead_meta_ok_r;
  ibuf_desc_t                ahead_desc_r;
  cell_meta_t                ahead_meta_r;
  logic                      ahead_retarget;
  logic     [DESC_TAG_W-1:0] ahead_tag;
  logic                      ahead_lane;
  logic                      ahead_desc_want;
  logic                      ahead_meta_want;
  logic                      desc_back_ahead_r;
  logic                      meta_back_ahead_r;
  logic                      ahead_desc_hit;
  logic                      ahead_meta_hit;
  ibuf_desc_t                ahead_desc;
  cell_meta_t                ahead_meta;
  logic                      alloc_at_grant;
  logic     [CELL_IDX_W-1:0] alloc_total;

  // Allocation of cells to prefetch slots, in cell order
  logic                      alloc_ctx_r;
  logic     [CELL_IDX_W-1:0] alloc_index_r;
  logic                      alloc_ready;
  logic     [           1:0] alloc_count;
  logic                      alloc_done;
  logic                      alloc_bcast;
  logic     [           1:0] source_count  [SOURCES];
  logic     [   SOURCES-1:0] source_done;
  logic     [   SOURCES-1:0] source_ready;
  logic                      source_bcast  [SOURCES];
  logic     [    ADDR_W-1:0] source_addr   [SOURCES] [2];
  logic     [SOURCE_W-1:0]   alloc_source;

  // Prefetch slots
  logic     [   COUNT_W-1:0] slot_count;
  logic                      head_ctx;
  logic                      head_ready;
  logic     [    CELL_W-1:0] head_data;
  logic     [    ADDR_W-1:0] alloc_addr     [       2];

  // Output
  logic                      out_valid;
  logic                      out_last;
  logic                      out_pop;
  // The fetch flags and lane of the output context are not needed at the output
  /* verilator lint_off UNUSEDSIGNAL */
  context_t                  out_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [CELL_IDX_W-1:0] out_index;

  // Broadcast TLP being freed
  logic     [  CELL_IDX_W:0] drain_left_r;
  logic     [CELL_IDX_W-1:0] drain_pos_r;
  logic     [MAX_TLP_CELLS-1:0][ADDR_W-1:0] drain_cells_r;
  logic     [      VC_W-1:0] drain_vc_r;
  tlp_class_e                drain_cls_r;
  logic     [TLP_DCRED_W-1:0] drain_dcred_r;
  logic                      drain_busy;

  // Keep cell indices inside the descriptor; an index past the TLP is never read
  function automatic logic [CELL_IDX_W-1:0] cell_slot(input logic [CELL_IDX_W-1:0] index);
    return (int'(index) < MAX_TLP_CELLS) ? index : '0;
  endfunction

  assign drain_busy = (drain_left_r != '0);

  // Place a grant in the free context. A grant finds both contexts valid only when the head
  // retires in the same cycle, and then takes the head's place, so the choice needs no
  // retire and the cell ready input stays off the context writes.
  always_comb begin
    new_slot = (ctx_r[ctx_head_r].valid && !ctx_r[!ctx_head_r].valid) ? !ctx_head_r : ctx_head_r;
  end

  // Use what was fetched ahead when the grant takes the same list, including data arriving
  // now. The list is compared instead of the tag to keep the grant off a tag compare, which
  // is exact because a list head changes only with a grant, and every grant ends the fetch.
  always_comb begin
    ahead_desc     = ahead_desc_ok_r ? ahead_desc_r : i_desc;
    ahead_meta     = ahead_meta_ok_r ? ahead_meta_r : i_meta;
    ahead_match    = i_grant && ahead_valid_r && (ahead_dst_r == i_grant_dst);
    ahead_desc_hit = ahead_match && (ahead_desc_ok_r || desc_back_ahead_r);
    ahead_meta_hit = ahead_match && (ahead_meta_ok_r || meta_back_ahead_r);
  end

  // Ask for the oldest missing descriptor and metadata, else for the descriptor of this
  // cycle's grant. Metadata is first needed with the first cell, so a grant's metadata is
  // asked for from its context in the next cycle, which keeps the grant out of that bank's
  // arbitration.
  always_comb begin
    logic [CTX-1:0] need_desc;
    logic [CTX-1:0] need_meta;
    logic           other;
    other = !ctx_head_r;
    for (int c = 0; c < CTX; c++) begin
      need_desc[c] = ctx_r[c].valid && !ctx_r[c].desc_ok && !ctx_r[c].desc_fly;
      need_meta[c] = ctx_r[c].valid && !ctx_r[c].meta_ok && !ctx_r[c].meta_fly;
    end
    desc_slot     = need_desc[ctx_head_r] ? ctx_head_r : other;
    meta_slot     = need_meta[ctx_head_r] ? ctx_head_r : other;
    desc_at_grant = (need_desc == '0) && i_grant && !ahead_desc_hit;
    desc_need     = need_desc[desc_slot] || desc_at_grant;
    meta_need     = need_meta[meta_slot];

    // Follow the head of the list granted last. A grant cycle fetches nothing ahead, which
    // keeps the late grant out of the fetch arbitration. The target is compared by list, not
    // by tag, to keep the list's head mux off this path. That is exact for the same reason
    // as the grant match below. Data of the old target that arrives in a retarget cycle is
    // dropped there, and the new target's fetch answers only in the next cycle.
    ahead_retarget  = i_spec_valid && !i_grant &&
                      (!ahead_valid_r || (ahead_dst_r != i_spec_dst));
    ahead_tag       = ahead_retarget ? i_spec_tag : ahead_tag_r;
    ahead_lane      = ahead_retarget ? i_spec_lane : ahead_lane_r;
    ahead_desc_want = !i_grant && (ahead_retarget ||
                      (ahead_valid_r && !ahead_desc_ok_r && !desc_back_ahead_r));
    ahead_meta_want = !i_grant && (ahead_retarget ||
                      (ahead_valid_r && !ahead_meta_ok_r && !meta_back_ahead_r));

    // Fetches for granted TLPs go first, fetches ahead take what is left
    // A grant that hits its fetch ahead asks for nothing, so the grant alone can steer the
    // tag and the priority, and only the request bit waits for the match
    o_desc_req   = desc_need || ahead_desc_want;
    o_desc_ahead = !need_desc[desc_slot] && !i_grant;
    o_desc_tag   = need_desc[desc_slot] ? ctx_r[desc_slot].tag : (i_grant ? i_grant_tag : ahead_tag);
    o_meta_req   = meta_need || ahead_meta_want;
    o_meta_ahead = !meta_need;
    o_meta_tag   = meta_need ? ctx_r[meta_slot].tag : ahead_tag;
    o_meta_lane  = meta_need ? ctx_r[meta_slot].lane : ahead_lane;
  end

  // Allocate up to two cells of one TLP into free slots, from the descriptor as it arrives,
  // or in the grant cycle from a fetch ahead. Each context and the grant are worked out as a
  // source of their own, and the allocation context and the late grant only select one. A
  // grant takes the allocation context whenever that context is free, so its cells start at
  // index zero, and the grant-cycle case leaves out the context retired in the same cycle to
  // keep the cell ready input off this path.
  always_comb begin
    logic room_one;
    logic room_two;
    room_one = (slot_count < COUNT_W'(PREFETCH));
    room_two = (slot_count < COUNT_W'(PREFETCH - 1));

    // Granted contexts whose descriptor is held or arriving
    for (int c = 0; c < CTX; c++) begin
      logic [CELL_IDX_W-1:0] left;
      logic                  arrive;
      logic [MAX_TLP_CELLS-1:0][ADDR_W-1:0] cells;
      arrive          = desc_back_r && !desc_back_ahead_r && (int'(desc_back_slot_r) == c);
      source_ready[c] = ctx_r[c].valid && !ctx_r[c].placed && (ctx_r[c].desc_ok || arrive);
      if (ctx_r[c].desc_ok) begin
        cells           = ctx_r[c].desc.cells;
        source_bcast[c] = ctx_r[c].desc.bcast;
      end else begin
        cells           = i_desc.cells;
        source_bcast[c] = i_desc.bcast;
      end
      left            = ctx_r[c].ncells - alloc_index_r;
      source_count[c] = '0;
      if (source_ready[c]) begin
        if (room_two && (left != CELL_IDX_W'(1))) begin
          source_count[c] = 2'd2;
        end else if (room_one) begin
          source_count[c] = 2'd1;
        end
      end
      source_done[c] = source_ready[c] && (CELL_IDX_W'(source_count[c]) == left);
      for (int n = 0; n < 2; n++) begin
        source_addr[c][n] = cells[cell_slot(alloc_index_r + CELL_IDX_W'(n))];
      end
    end

    // Grant of this cycle with its descriptor fetched ahead
    source_ready[GRANT_SOURCE] = 1'b1;
    source_bcast[GRANT_SOURCE] = ahead_desc.bcast;
    source_count[GRANT_SOURCE] = '0;
    if (room_two && (i_grant_cells != CELL_IDX_W'(1))) begin
      source_count[GRANT_SOURCE] = 2'd2;
    end else if (room_one) begin
      source_count[GRANT_SOURCE] = 2'd1;
    end
    source_done[GRANT_SOURCE] = (CELL_IDX_W'(source_count[GRANT_SOURCE]) == i_grant_cells);
    for (int n = 0; n < 2; n++) begin
      source_addr[GRANT_SOURCE][n] = ahead_desc.cells[n];
    end

    // Select the source
    alloc_at_grant = ahead_desc_hit && !ctx_r[alloc_ctx_r].valid;
    alloc_source   = alloc_at_grant ? SOURCE_W'(GRANT_SOURCE) : SOURCE_W'(alloc_ctx_r);
    alloc_ready    = source_ready[alloc_source];
    alloc_total    = alloc_at_grant ? i_grant_cells : ctx_r[alloc_ctx_r].ncells;
    alloc_count    = source_count[alloc_source];
    alloc_done     = source_done[alloc_source];
    alloc_bcast    = source_bcast[alloc_source];
    alloc_addr     = source_addr[alloc_source];
  end

  // Offer the head slot until the plane takes it, straight from the read data in the cycle
  // it returns. The last cell of a broadcast copy waits for the previous drain, so that at
  // most one finished broadcast is being freed.
  always_comb begin
    out_ctx      = ctx_r[head_ctx];
    out_last     = ((out_index + 1'b1) == out_ctx.ncells);
    out_valid    = head_ready && out_ctx.meta_ok && !(out_ctx.desc.bcast && out_last && drain_busy);
    o_cell       = '0;
    o_cell.valid = out_valid;
    o_cell.first = (out_index == '0);
    o_cell.last  = out_last;
    o_cell.meta  = out_ctx.meta;
    o_cell.data  = head_data;
    out_pop      = out_valid && i_cell_ready;
    ctx_retire   = out_pop && out_last;
  end

  // Prefetch slots and their reads
  ins_ibuf_prefetch #(
      .PREFETCH(PREFETCH),
      .SOURCES (SOURCES)
  ) u_prefetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_source_count (source_count),
      .i_source_bcast (source_bcast),
      .i_source_addr  (source_addr),
      .i_alloc_source (alloc_source),
      .i_alloc_count  (alloc_count),
      .i_alloc_ctx    (alloc_ctx_r),
      .i_alloc_index  (alloc_index_r),
      .i_alloc_addr   (alloc_addr),
      .i_alloc_bcast  (alloc_bcast),
      .o_rd_valid     (o_rd_valid),
      .o_rd_addr      (o_rd_addr),
      .i_rd_grant     (i_rd_grant),
      .i_rd_data_valid(i_rd_data_valid),
      .i_rd_data      (i_rd_data),
      .o_free_valid   (o_free_valid),
      .o_free_addr    (o_free_addr),
      .o_count        (slot_count),
      .o_head_ctx     (head_ctx),
      .o_head_index   (out_index),
      .o_head_ready   (head_ready),
      .o_head_data    (head_data),
      .i_pop          (out_pop)
  );

  // Keep contexts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        ctx_r[c].valid    <= 1'b0;
        ctx_r[c].desc_ok  <= 1'b0;
        ctx_r[c].desc_fly <= 1'b0;
        ctx_r[c].meta_ok  <= 1'b0;
        ctx_r[c].meta_fly <= 1'b0;
        ctx_r[c].placed   <= 1'b0;
      end
      ctx_head_r       <= 1'b0;
      desc_back_r      <= 1'b0;
      desc_back_slot_r <= 1'b0;
      meta_back_r      <= 1'b0;
      meta_back_slot_r <= 1'b0;
      alloc_ctx_r      <= 1'b0;
      alloc_index_r    <= '0;
    end else begin
      // Data of last cycle's fetches
      if (desc_back_r && !desc_back_ahead_r) begin
        ctx_r[desc_back_slot_r].desc     <= i_desc;
        ctx_r[desc_back_slot_r].desc_ok  <= 1'b1;
        ctx_r[desc_back_slot_r].desc_fly <= 1'b0;
      end
      if (meta_back_r && !meta_back_ahead_r) begin
        ctx_r[meta_back_slot_r].meta     <= i_meta;
        ctx_r[meta_back_slot_r].meta_ok  <= 1'b1;
        ctx_r[meta_back_slot_r].meta_fly <= 1'b0;
      end
      desc_back_r      <= o_desc_req && i_desc_grant;
      desc_back_slot_r <= desc_at_grant ? new_slot : desc_slot;
      meta_back_r      <= o_meta_req && i_meta_grant;
      meta_back_slot_r <= meta_slot;
      if (desc_need && i_desc_grant && !desc_at_grant) begin
        ctx_r[desc_slot].desc_fly <= 1'b1;
      end
      if (meta_need && i_meta_grant) begin
        ctx_r[meta_slot].meta_fly <= 1'b1;
      end

      // Move allocation to the next TLP once every cell of this one has a slot
      if (alloc_done) begin
        ctx_r[alloc_ctx_r].placed <= 1'b1;
        alloc_ctx_r               <= !alloc_ctx_r;
        alloc_index_r             <= '0;
      end else begin
        alloc_index_r <= alloc_index_r + CELL_IDX_W'(alloc_count);
      end

      // Retire the head after its last cell, then take a grant into the free context
      if (ctx_retire) begin
        ctx_r[ctx_head_r].valid   <= 1'b0;
        ctx_r[ctx_head_r].desc_ok <= 1'b0;
        ctx_r[ctx_head_r].meta_ok <= 1'b0;
        ctx_head_r                <= !ctx_head_r;
      end
      if (i_grant) begin
        ctx_r[new_slot].valid    <= 1'b1;
        ctx_r[new_slot].tag      <= i_grant_tag;
        ctx_r[new_slot].lane     <= i_grant_lane;
        ctx_r[new_slot].ncells   <= i_grant_cells;
        ctx_r[new_slot].desc_ok  <= ahead_desc_hit;
        ctx_r[new_slot].desc_fly <= desc_at_grant && i_desc_grant;
        ctx_r[new_slot].meta_ok  <= ahead_meta_hit;
        ctx_r[new_slot].meta_fly <= 1'b0;
        ctx_r[new_slot].placed   <= alloc_at_grant && alloc_done;
        if (ahead_desc_hit) begin
          ctx_r[new_slot].desc <= ahead_desc;
        end
        if (ahead_meta_hit) begin
          ctx_r[new_slot].meta <= ahead_meta;
        end
      end
    end
  end

  // Keep the fetch ahead; every grant ends it, used or not
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_valid_r     <= 1'b0;
      ahead_desc_ok_r   <= 1'b0;
      ahead_meta_ok_r   <= 1'b0;
      desc_back_ahead_r <= 1'b0;
      meta_back_ahead_r <= 1'b0;
    end else begin
      desc_back_ahead_r <= !desc_need && ahead_desc_want && i_desc_grant;
      meta_back_ahead_r <= !meta_need && ahead_meta_want && i_meta_grant;
      if (i_grant) begin
        ahead_valid_r <= 1'b0;
      end else if (ahead_retarget) begin
        ahead_valid_r   <= 1'b1;
        ahead_desc_ok_r <= 1'b0;
        ahead_meta_ok_r <= 1'b0;
      end else begin
        if (desc_back_ahead_r) begin
          ahead_desc_ok_r <= 1'b1;
        end
        if (meta_back_ahead_r) begin
          ahead_meta_ok_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ahead_retarget) begin
      ahead_tag_r  <= i_spec_tag;
      ahead_dst_r  <= i_spec_dst;
      ahead_lane_r <= i_spec_lane;
    end
    if (desc_back_ahead_r) begin
      ahead_desc_r <= i_desc;
    end
    if (meta_back_ahead_r) begin
      ahead_meta_r <= i_meta;
    end
  end

  assign o_tag_free     = ctx_retire;
  assign o_tag_free_tag = out_ctx.tag;
  assign o_copy_done    = ctx_retire && out_ctx.desc.bcast;
  assign o_copy_slot    = out_ctx.desc.slot;

  // Free a broadcast TLP one cell a cycle after its last copy. No copy finishes while a
  // drain is busy, so every finished copy loads the drain registers and only the count waits
  // for the verdict on the last copy, which arrives late.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_left_r <= '0;
      drain_pos_r  <= '0;
    end else if (o_copy_done) begin
      drain_left_r <= i_copy_last ? (CELL_IDX_W + 1)'(out_ctx.ncells) : '0;
      drain_pos_r  <= '0;
    end else if (drain_busy) begin
      drain_left_r <= drain_left_r - 1'b1;
      drain_pos_r  <= drain_pos_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_copy_done) begin
      drain_cells_r <= out_ctx.desc.cells;
      drain_vc_r    <= out_ctx.meta.vc;
      drain_cls_r   <= out_ctx.meta.cls;
      drain_dcred_r <= out_ctx.desc.dcred;
    end
  end

  assign o_drain_valid = drain_busy;
  assign o_drain_addr  = drain_cells_r[cell_slot(drain_pos_r)];

  // Return credits when the TLP has left
  always_comb begin
    o_credit_valid[0] = ctx_retire && !out_ctx.desc.bcast;
    o_credit_vc[0]    = out_ctx.meta.vc;
    o_credit_cls[0]   = out_ctx.meta.cls;
    o_credit_data[0]  = out_ctx.desc.dcred;
    o_credit_valid[1] = (drain_left_r == (CELL_IDX_W + 1)'(1));
    o_credit_vc[1]    = drain_vc_r;
    o_credit_cls[1]   = drain_cls_r;
    o_credit_data[1]  = drain_dcred_r;
  end

  assign o_empty = !ctx_r[0].valid && !ctx_r[1].valid && (slot_count == '0);

`ifndef SYNTHESIS
  a_no_copy_while_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_copy_done |-> !drain_busy);
  a_head_valid_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ctx_r[ctx_head_r].valid |-> !ctx_r[!ctx_head_r].valid);
  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> (!(ctx_r[0].valid && ctx_r[1].valid) || ctx_retire));
  a_ncells_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_ready |-> (alloc_total != '0 && int'(alloc_total) <= MAX_TLP_CELLS));
  a_ncells_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid |-> (out_ctx.meta.ncells == out_ctx.ncells));
  a_grant_takes_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_at_grant |-> (new_slot == alloc_ctx_r));
  a_ahead_same_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ahead_match |-> (ahead_tag_r == i_grant_tag));
  a_ahead_same_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_spec_valid && ahead_valid_r && (ahead_dst_r == i_spec_dst)) |-> (ahead_tag_r == i_spec_tag));
  a_grant_index_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ctx_r[alloc_ctx_r].valid |-> (alloc_index_r == '0));
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cell.valid && !i_cell_ready) |=> (o_cell.valid && ($past(o_cell) == o_cell)));
`endif

endmodule
