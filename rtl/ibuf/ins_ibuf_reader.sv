// Plane reader with descriptor fetch and two-read prefetch
module ins_ibuf_reader
  import ins_pkg::*;
#(
    parameter  int PREFETCH = 4,
    localparam int ADDR_W   = IBUF_ADDR_W,
    localparam int SLOT_W   = $clog2(IBUF_BCAST_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // TLP granted by the plane
    input logic                  i_grant,
    input logic [DESC_TAG_W-1:0] i_grant_tag,
    input logic                  i_grant_lane,

    // Descriptor and metadata fetches, granted now, answered next cycle
    output logic                  o_desc_req,
    output logic [DESC_TAG_W-1:0] o_desc_tag,
    input  logic                  i_desc_grant,
    input  ibuf_desc_t            i_desc,
    output logic                  o_meta_req,
    output logic [DESC_TAG_W-1:0] o_meta_tag,
    output logic                  o_meta_lane,
    input  logic                  i_meta_grant,
    input  cell_meta_t            i_meta,

    // Two cell buffer read ports, port 0 always the older cell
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
  localparam int CELL_T_W = $bits(cell_t);
  localparam int PF_CNT_W = $clog2(PREFETCH + 1);
  localparam int CTX = PLANE_GRANTS;

  typedef struct packed {
    logic                  valid;
    logic [DESC_TAG_W-1:0] tag;
    logic                  lane;
    logic                  desc_ok;
    logic                  desc_fly;
    logic                  meta_ok;
    logic                  meta_fly;
    ibuf_desc_t            desc;
    cell_meta_t            meta;
  } context_t;

  // Granted TLPs, oldest at ctx_head_r
  context_t                  ctx_r          [CTX];
  logic                      ctx_head_r;
  // The fetch flags and lane of the head context are used through ctx_r only
  /* verilator lint_off UNUSEDSIGNAL */
  context_t                  ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      ctx_ready;
  logic                      ctx_pop;
  logic                      desc_slot;
  logic                      meta_slot;
  logic                      new_slot;
  logic                      desc_at_grant;
  logic                      meta_at_grant;
  logic                      desc_back_r;
  logic                      desc_back_slot_r;
  logic                      meta_back_r;
  logic                      meta_back_slot_r;

  // Fetch position in the head TLP
  logic     [CELL_IDX_W-1:0] fetch_index_r;
  logic     [CELL_IDX_W-1:0] fetch_second;
  logic                      second_exists;
  logic                      fetch_go;
  logic     [           1:0] taken;
  logic     [CELL_IDX_W-1:0] advance;
  logic                      reach_end;

  // Reads in flight and prefetch FIFO
  logic     [           1:0] flight_r;
  cell_t                     flight_cell_r  [  2];
  logic     [           1:0] pf_push;
  logic     [  CELL_T_W-1:0] pf_in          [  2];
  logic     [  CELL_T_W-1:0] pf_out         [  2];
  logic     [  PF_CNT_W-1:0] pf_count;
  logic     [           1:0] pf_pop_count;

  // Broadcast TLP being freed
  logic     [  CELL_IDX_W:0] drain_left_r;
  logic     [CELL_IDX_W-1:0] drain_pos_r;
  logic     [MAX_TLP_CELLS-1:0][ADDR_W-1:0] drain_cells_r;
  logic     [      VC_W-1:0] drain_vc_r;
  tlp_class_e                drain_cls_r;
  logic     [TLP_DCRED_W-1:0] drain_dcred_r;
  logic                      drain_busy;

  // Keep cell indices inside the descriptor; an index past the TLP is never valid
  function automatic logic [CELL_IDX_W-1:0] cell_slot(input logic [CELL_IDX_W-1:0] index);
    return (int'(index) < MAX_TLP_CELLS) ? index : '0;
  endfunction

  assign ctx = ctx_r[ctx_head_r];
  assign ctx_ready = ctx.valid && ctx.desc_ok && ctx.meta_ok;
  assign drain_busy = (drain_left_r != '0);

  // Place a grant in the free context
  always_comb begin
    if (ctx_pop) begin
      new_slot = ctx_r[!ctx_head_r].valid ? ctx_head_r : !ctx_head_r;
    end else begin
      new_slot = ctx_r[ctx_head_r].valid ? !ctx_head_r : ctx_head_r;
    end
  end

  // Ask for the oldest missing descriptor and metadata, else for the grant of this cycle
  always_comb begin
    logic [CTX-1:0] need_desc;
    logic [CTX-1:0] need_meta;
    logic           other;
    other = !ctx_head_r;
    for (int c = 0; c < CTX; c++) begin
      need_desc[c] = ctx_r[c].valid && !ctx_r[c].desc_ok && !ctx_r[c].desc_fly;
      need_meta[c] = ctx_r[c].valid && !ctx_r[c].meta_ok && !ctx_r[c].meta_fly;
    end
    desc_slot   = need_desc[ctx_head_r] ? ctx_head_r : other;
    meta_slot   = need_meta[ctx_head_r] ? ctx_head_r : other;
    desc_at_grant = (need_desc == '0) && i_grant;
    meta_at_grant = (need_meta == '0) && i_grant;
    o_desc_req  = need_desc[desc_slot] || desc_at_grant;
    o_desc_tag  = desc_at_grant ? i_grant_tag : ctx_r[desc_slot].tag;
    o_meta_req  = need_meta[meta_slot] || meta_at_grant;
    o_meta_tag  = meta_at_grant ? i_grant_tag : ctx_r[meta_slot].tag;
    o_meta_lane = meta_at_grant ? i_grant_lane : ctx_r[meta_slot].lane;
  end

  // Issue up to two reads into the room left in the prefetch FIFO
  always_comb begin
    int fetch_room;
    fetch_second  = fetch_index_r + 1'b1;
    second_exists = (fetch_second < ctx.meta.ncells);
    fetch_room    = PREFETCH - int'(pf_count) - int'(flight_r[0]) - int'(flight_r[1]);
    fetch_go      = ctx_ready && (fetch_room >= 1);
    o_rd_valid[0] = fetch_go;
    o_rd_valid[1] = fetch_go && second_exists && (fetch_room >= 2);
    o_rd_addr[0]  = ctx.desc.cells[cell_slot(fetch_index_r)];
    o_rd_addr[1]  = ctx.desc.cells[cell_slot(fetch_second)];
  end

  // A read of the second cell counts only behind the first
  always_comb begin
    taken[0] = o_rd_valid[0] && i_rd_grant[0];
    taken[1] = taken[0] && o_rd_valid[1] && i_rd_grant[1];
    advance  = CELL_IDX_W'(taken[0]) + CELL_IDX_W'(taken[1]);
    reach_end = taken[0] && ((fetch_index_r + advance) == ctx.meta.ncells);

    // The last read of a broadcast copy waits for the previous drain
    if (ctx.desc.bcast && drain_busy && reach_end) begin
      taken     = '0;
      advance   = '0;
      reach_end = 1'b0;
    end
    ctx_pop = reach_end;
  end

  // Keep contexts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < CTX; s++) begin
        ctx_r[s].valid    <= 1'b0;
        ctx_r[s].desc_ok  <= 1'b0;
        ctx_r[s].desc_fly <= 1'b0;
        ctx_r[s].meta_ok  <= 1'b0;
        ctx_r[s].meta_fly <= 1'b0;
      end
      ctx_head_r       <= 1'b0;
      desc_back_r      <= 1'b0;
      desc_back_slot_r <= 1'b0;
      meta_back_r      <= 1'b0;
      meta_back_slot_r <= 1'b0;
      fetch_index_r    <= '0;
      flight_r         <= '0;
    end else begin
      // Data of last cycle's fetches
      if (desc_back_r) begin
        ctx_r[desc_back_slot_r].desc     <= i_desc;
        ctx_r[desc_back_slot_r].desc_ok  <= 1'b1;
        ctx_r[desc_back_slot_r].desc_fly <= 1'b0;
      end
      if (meta_back_r) begin
        ctx_r[meta_back_slot_r].meta     <= i_meta;
        ctx_r[meta_back_slot_r].meta_ok  <= 1'b1;
        ctx_r[meta_back_slot_r].meta_fly <= 1'b0;
      end
      desc_back_r      <= o_desc_req && i_desc_grant;
      desc_back_slot_r <= desc_at_grant ? new_slot : desc_slot;
      meta_back_r      <= o_meta_req && i_meta_grant;
      meta_back_slot_r <= meta_at_grant ? new_slot : meta_slot;
      if (o_desc_req && i_desc_grant && !desc_at_grant) begin
        ctx_r[desc_slot].desc_fly <= 1'b1;
      end
      if (o_meta_req && i_meta_grant && !meta_at_grant) begin
        ctx_r[meta_slot].meta_fly <= 1'b1;
      end

      // Retire the head, then take a grant into the free slot
      if (ctx_pop) begin
        ctx_r[ctx_head_r].valid   <= 1'b0;
        ctx_r[ctx_head_r].desc_ok <= 1'b0;
        ctx_r[ctx_head_r].meta_ok <= 1'b0;
        ctx_head_r                <= !ctx_head_r;
      end
      if (i_grant) begin
        ctx_r[new_slot].valid    <= 1'b1;
        ctx_r[new_slot].tag      <= i_grant_tag;
        ctx_r[new_slot].lane     <= i_grant_lane;
        ctx_r[new_slot].desc_ok  <= 1'b0;
        ctx_r[new_slot].desc_fly <= desc_at_grant && i_desc_grant;
        ctx_r[new_slot].meta_ok  <= 1'b0;
        ctx_r[new_slot].meta_fly <= meta_at_grant && i_meta_grant;
      end

      flight_r <= taken;
      if (taken[0]) begin
        fetch_index_r <= ctx_pop ? '0 : fetch_index_r + advance;
      end
    end
  end

  // Label the cells in flight
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      if (taken[l]) begin
        flight_cell_r[l]       <= '0;
        flight_cell_r[l].valid <= 1'b1;
        flight_cell_r[l].first <= ((fetch_index_r + CELL_IDX_W'(l)) == '0);
        flight_cell_r[l].last  <= ((fetch_index_r + CELL_IDX_W'(l) + 1'b1) == ctx.meta.ncells);
        flight_cell_r[l].meta  <= ctx.meta;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      cell_t labelled;
      labelled      = flight_cell_r[l];
      labelled.data = i_rd_data[l];
      pf_in[l]      = labelled;
    end
    pf_push = flight_r;
  end

  ins_ibuf_fifo2 #(
      .WIDTH(CELL_T_W),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (pf_push),
      .i_data     (pf_in),
      .i_pop_count(pf_pop_count),
      .o_data     (pf_out),
      .o_count    (pf_count)
  );

  // Offer the head cell until the plane takes it
  always_comb begin
    o_cell       = cell_t'(pf_out[0]);
    o_cell.valid = (pf_count != '0);
    pf_pop_count = 2'(o_cell.valid && i_cell_ready);
  end

  // Free forwarded cells as they are read
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      o_free_valid[l] = taken[l] && !ctx.desc.bcast;
      o_free_addr[l]  = o_rd_addr[l];
    end
  end

  assign o_tag_free     = ctx_pop;
  assign o_tag_free_tag = ctx.tag;
  assign o_copy_done    = ctx_pop && ctx.desc.bcast;
  assign o_copy_slot    = ctx.desc.slot;

  // Free a broadcast TLP one cell a cycle after its last copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_left_r <= '0;
      drain_pos_r  <= '0;
    end else if (o_copy_done && i_copy_last) begin
      drain_left_r <= (CELL_IDX_W + 1)'(ctx.meta.ncells);
      drain_pos_r  <= '0;
    end else if (drain_busy) begin
      drain_left_r <= drain_left_r - 1'b1;
      drain_pos_r  <= drain_pos_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_copy_done && i_copy_last) begin
      drain_cells_r <= ctx.desc.cells;
      drain_vc_r    <= ctx.meta.vc;
      drain_cls_r   <= ctx.meta.cls;
      drain_dcred_r <= ctx.desc.dcred;
    end
  end

  assign o_drain_valid = drain_busy;
  assign o_drain_addr  = drain_cells_r[cell_slot(drain_pos_r)];

  // Return credits when the storage is freed
  always_comb begin
    o_credit_valid[0] = ctx_pop && !ctx.desc.bcast;
    o_credit_vc[0]    = ctx.meta.vc;
    o_credit_cls[0]   = ctx.meta.cls;
    o_credit_data[0]  = ctx.desc.dcred;
    o_credit_valid[1] = (drain_left_r == (CELL_IDX_W + 1)'(1));
    o_credit_vc[1]    = drain_vc_r;
    o_credit_cls[1]   = drain_cls_r;
    o_credit_data[1]  = drain_dcred_r;
  end

  assign o_empty = !ctx_r[0].valid && !ctx_r[1].valid && (flight_r == '0) && (pf_count == '0);

`ifndef SYNTHESIS
  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> (!(ctx_r[0].valid && ctx_r[1].valid) || ctx_pop));
  a_ncells_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctx_ready |-> (ctx.meta.ncells != '0 && int'(ctx.meta.ncells) <= MAX_TLP_CELLS));
  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(pf_count) + int'(flight_r[0]) + int'(flight_r[1]) <= PREFETCH);
  a_data_in_flight0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r[0] |-> i_rd_data_valid[0]);
  a_data_in_flight1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r[1] |-> i_rd_data_valid[1]);
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cell.valid && !i_cell_ready) |=> (o_cell.valid && ($past(o_cell) == o_cell)));
`endif

endmodule
