// Plane reader with prefetch
module ins_ibuf_reader
  import ins_pkg::*;
#(
    parameter  int PREFETCH = 4,
    localparam int ADDR_W   = IBUF_ADDR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // TLP granted by the plane
    input logic                         i_grant,
    input logic       [ DESC_TAG_W-1:0] i_grant_tag,
    input cell_meta_t                   i_grant_meta,
    input logic       [     ADDR_W-1:0] i_grant_id,
    input logic       [TLP_DCRED_W-1:0] i_grant_dcred,
    input logic                         i_grant_bcast,

    // Cell buffer read port
    output logic              o_rd_valid,
    output logic [ADDR_W-1:0] o_rd_addr,
    input  logic              i_rd_grant,
    input  logic              i_rd_data_valid,
    input  logic [CELL_W-1:0] i_rd_data,

    // Link of the cell being read
    input logic [ADDR_W-1:0] i_rd_next,

    // Cells toward the plane
    output cell_t o_cell,
    input  logic  i_cell_ready,

    // Frees: cells of a forwarded TLP as they are read, a whole broadcast TLP after its last copy
    output logic                  o_free_valid,
    output logic [    ADDR_W-1:0] o_free_addr,
    output logic                  o_drain_valid,
    output logic [    ADDR_W-1:0] o_drain_addr,
    output logic                  o_tag_free,
    output logic [DESC_TAG_W-1:0] o_tag_free_tag,

    // Last read of a broadcast copy, answered in the same cycle
    output logic              o_copy_done,
    output logic [ADDR_W-1:0] o_copy_id,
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

  typedef struct packed {
    logic [DESC_TAG_W-1:0]  tag;
    cell_meta_t             meta;
    logic [ADDR_W-1:0]      id;
    logic [TLP_DCRED_W-1:0] dcred;
    logic                   bcast;
  } context_t;

  localparam int CTX_W = $bits(context_t);
  localparam int CELL_T_W = $bits(cell_t);

  // Granted TLPs
  logic       [             CTX_W-1:0]             ctx_in;
  logic       [             CTX_W-1:0]             ctx_out;
  context_t                                        ctx;
  logic                                            ctx_empty;
  logic                                            ctx_full;
  logic                                            ctx_pop;
  // The context count is not needed beside empty and full
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [                   1:0]             ctx_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fetch position in the head TLP
  logic       [        CELL_IDX_W-1:0]             fetch_index_r;
  logic       [            ADDR_W-1:0]             fetch_addr_r;
  logic                                            fetch_last;
  logic                                            fetch_go;
  logic                                            fetch_won;

  // Read in flight and prefetch FIFO
  logic                                            flight_r;
  cell_t                                           flight_cell_r;
  cell_t                                           pf_in;
  logic       [          CELL_T_W-1:0]             pf_out;
  logic                                            pf_empty;
  logic                                            pf_full;
  logic                                            pf_pop;
  logic       [$clog2(PREFETCH+1)-1:0]             pf_count;

  // Cells of the broadcast TLP being read, and the one being freed
  logic       [     MAX_TLP_CELLS-1:0][ADDR_W-1:0] seen_r;
  logic       [     MAX_TLP_CELLS-1:0][ADDR_W-1:0] drain_r;
  logic       [        CELL_IDX_W-1:0]             drain_left_r;
  logic       [        CELL_IDX_W-1:0]             drain_pos_r;
  logic       [              VC_W-1:0]             drain_vc_r;
  tlp_class_e                                      drain_cls_r;
  logic       [       TLP_DCRED_W-1:0]             drain_dcred_r;
  logic                                            drain_busy;

  assign ctx_in = {i_grant_tag, i_grant_meta, i_grant_id, i_grant_dcred, i_grant_bcast};

  ins_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(PLANE_GRANTS)
  ) u_contexts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_grant),
      .i_data (ctx_in),
      .i_pop  (ctx_pop),
      .o_data (ctx_out),
      .o_empty(ctx_empty),
      .o_full (ctx_full),
      .o_count(ctx_count)
  );

  assign ctx = context_t'(ctx_out);
  assign drain_busy = (drain_left_r != '0);

  // Issue the next read when the prefetch FIFO has room for it.
  // The last read of a broadcast copy waits for the previous drain, so that
  // at most one finished broadcast is being freed.
  always_comb begin
    fetch_last = (fetch_index_r == ctx.meta.ncells - 1'b1);
    fetch_go   = !ctx_empty && ((int'(pf_count) + int'(flight_r)) < PREFETCH) &&
                 !(ctx.bcast && fetch_last && drain_busy);
    o_rd_valid = fetch_go;
    o_rd_addr = (fetch_index_r == '0) ? ctx.id : fetch_addr_r;
    fetch_won = fetch_go && i_rd_grant;
    ctx_pop = fetch_won && fetch_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_index_r <= '0;
      fetch_addr_r  <= '0;
      flight_r      <= 1'b0;
    end else begin
      flight_r <= fetch_won;
      if (fetch_won) begin
        fetch_addr_r  <= i_rd_next;
        fetch_index_r <= fetch_last ? '0 : fetch_index_r + 1'b1;
      end
    end
  end

  // Label the cell in flight
  always_ff @(posedge i_clk) begin
    if (fetch_won) begin
      flight_cell_r       <= '0;
      flight_cell_r.valid <= 1'b1;
      flight_cell_r.first <= (fetch_index_r == '0);
      flight_cell_r.last  <= fetch_last;
      flight_cell_r.meta  <= ctx.meta;
    end
  end

  always_comb begin
    pf_in      = flight_cell_r;
    pf_in.data = i_rd_data;
  end

  ins_fifo #(
      .WIDTH(CELL_T_W),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (flight_r),
      .i_data (pf_in),
      .i_pop  (pf_pop),
      .o_data (pf_out),
      .o_empty(pf_empty),
      .o_full (pf_full),
      .o_count(pf_count)
  );

  // Present the head cell
  always_comb begin
    o_cell       = cell_t'(pf_out);
    o_cell.valid = !pf_empty;
    pf_pop       = !pf_empty && i_cell_ready;
  end

  // Free forwarded cells as they are read
  assign o_free_valid   = fetch_won && !ctx.bcast;
  assign o_free_addr    = o_rd_addr;
  assign o_tag_free     = ctx_pop;
  assign o_tag_free_tag = ctx.tag;
  assign o_copy_done    = ctx_pop && ctx.bcast;
  assign o_copy_id      = ctx.id;

  // Free a broadcast TLP one cell a cycle after its last copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_left_r <= '0;
      drain_pos_r  <= '0;
    end else if (o_copy_done && i_copy_last) begin
      drain_left_r <= ctx.meta.ncells;
      drain_pos_r  <= '0;
    end else if (drain_busy) begin
      drain_left_r <= drain_left_r - 1'b1;
      drain_pos_r  <= drain_pos_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_won && ctx.bcast) begin
      seen_r[fetch_index_r] <= o_rd_addr;
    end
    if (o_copy_done && i_copy_last) begin
      drain_r <= seen_r;
      drain_r[fetch_index_r] <= o_rd_addr;
      drain_vc_r    <= ctx.meta.vc;
      drain_cls_r   <= ctx.meta.cls;
      drain_dcred_r <= ctx.dcred;
    end
  end

  assign o_drain_valid = drain_busy;
  assign o_drain_addr  = drain_r[drain_pos_r];

  // Return credits when the storage is freed
  always_comb begin
    o_credit_valid[0] = ctx_pop && !ctx.bcast;
    o_credit_vc[0]    = ctx.meta.vc;
    o_credit_cls[0]   = ctx.meta.cls;
    o_credit_data[0]  = ctx.dcred;
    o_credit_valid[1] = (drain_left_r == CELL_IDX_W'(1));
    o_credit_vc[1]    = drain_vc_r;
    o_credit_cls[1]   = drain_cls_r;
    o_credit_data[1]  = drain_dcred_r;
  end

  assign o_empty = ctx_empty && !flight_r && pf_empty;

`ifndef SYNTHESIS
  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> (!ctx_full || ctx_pop));
  a_ncells_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ctx_empty |-> (ctx.meta.ncells != '0 && int'(ctx.meta.ncells) <= MAX_TLP_CELLS));
  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r |-> !pf_full);
  a_data_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r == i_rd_data_valid);
`endif

endmodule
