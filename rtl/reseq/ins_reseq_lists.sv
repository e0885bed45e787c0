// Lists of complete TLPs
module ins_reseq_lists
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS   = MAX_PORTS,
    parameter  int NUM_PLANES  = MAX_PLANES,
    parameter  int RELEASES    = 2,
    parameter  int SLOTS       = RESEQ_CELLS,
    localparam int SLOT_W      = $clog2(SLOTS),
    localparam int PLANE_IDX_W = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1,
    localparam int IDX_W       = $clog2(NUM_PORTS),
    localparam int KINDS       = 4,
    localparam int KIND_W      = 2,
    localparam int LISTS       = NUM_PORTS * NUM_VCS * KINDS,
    localparam int LIST_IDX_W  = IDX_W + VC_W + KIND_W,
    localparam int SEQ_LOW_W   = 6,
    localparam int BAR_LOW_W   = 8,
    localparam int HEAD_W      = SEQ_LOW_W + BAR_LOW_W + 2 + NCELLS_W,
    localparam int LINK_W      = 1 + SLOT_W + HEAD_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // List of the TLP that each plane may complete next cycle, for the tail read
    input logic [LIST_IDX_W-1:0] i_offer_list[NUM_PLANES],

    // Complete TLPs, at most one per plane, whose lists were offered a cycle ahead
    input logic [NUM_PLANES-1:0] i_comp_valid,
    input logic [    SLOT_W-1:0] i_comp_slot [NUM_PLANES],
    input logic [    HEAD_W-1:0] i_comp_head [NUM_PLANES],

    // Links of the entries being popped, read a cycle ahead
    input logic [LINK_W-1:0] i_pop_link[RELEASES],

    // Pops of the release lanes
    input logic [   RELEASES-1:0] i_pop_valid,
    input logic [      IDX_W-1:0] i_pop_src  [RELEASES],
    input logic [       VC_W-1:0] i_pop_vc   [RELEASES],
    input logic [     KIND_W-1:0] i_pop_kind [RELEASES],
    input logic [PLANE_IDX_W-1:0] i_pop_plane[RELEASES],

    // Posted frontier, for barriers met at the heads
    input logic [SEQ_W-1:0] i_frontier[NUM_PORTS][NUM_VCS],

    // Lists and their heads, as registered and as they will be
    output logic [NUM_PLANES-1:0] o_valid    [NUM_PORTS][NUM_VCS][KINDS],
    output logic [NUM_PLANES-1:0] o_valid_nxt[NUM_PORTS][NUM_VCS][KINDS],
    output logic [    SLOT_W-1:0] o_head_slot[NUM_PORTS][NUM_VCS][KINDS][NUM_PLANES],
    output logic [    HEAD_W-1:0] o_head     [NUM_PORTS][NUM_VCS][KINDS][NUM_PLANES],
    output logic [    HEAD_W-1:0] o_head_nxt [NUM_PORTS][NUM_VCS][KINDS][NUM_PLANES],

    // Successor of each popped entry, and whether the pop empties its list
    output logic [  SLOT_W-1:0] o_pop_next  [RELEASES],
    output logic [  HEAD_W-1:0] o_pop_head  [RELEASES],
    output logic [RELEASES-1:0] o_pop_single,

    // Links to write, at most one per plane
    output logic [NUM_PLANES-1:0] o_link_valid,
    output logic [    SLOT_W-1:0] o_link_slot [NUM_PLANES],
    output logic [    LINK_W-1:0] o_link_data [NUM_PLANES]
);

  localparam int TAIL_DEPTH = NUM_PORTS * NUM_VCS;
  localparam int TAIL_ADDR_W = $clog2(TAIL_DEPTH);
  localparam int TAIL_W = KINDS * SLOT_W;

  // Head fields that the release decision compares: the sequence number and posted barrier
  // modulo 64 and 256, which the reservation window and the restamp keep unambiguous
  typedef struct packed {
    logic [SEQ_LOW_W-1:0] seq;
    logic [BAR_LOW_W-1:0] barrier;
    logic                 ro;
    logic                 met;
    logic [NCELLS_W-1:0]  ncells;
  } head_t;

  // Link from a list entry to the next, with the next entry's head fields
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] next;
    head_t             head;
  } link_t;

  // List heads and valid bits per source, VC, kind and plane
  logic  [ NUM_PLANES-1:0] list_valid_r   [ NUM_PORTS] [NUM_VCS][KINDS];
  logic  [ NUM_PLANES-1:0] list_valid_nxt [ NUM_PORTS] [NUM_VCS][KINDS];
  logic  [     SLOT_W-1:0] list_head_r    [ NUM_PORTS] [NUM_VCS][KINDS] [NUM_PLANES];
  logic  [     SLOT_W-1:0] list_head_nxt  [ NUM_PORTS] [NUM_VCS][KINDS] [NUM_PLANES];
  head_t                   head_r         [ NUM_PORTS] [NUM_VCS][KINDS] [NUM_PLANES];
  head_t                   head_nxt       [ NUM_PORTS] [NUM_VCS][KINDS] [NUM_PLANES];

  // Tail table, one per plane, since a plane appends only to its own lists
  logic  [TAIL_ADDR_W-1:0] tail_raddr     [NUM_PLANES];
  logic  [     TAIL_W-1:0] tail_rdata     [NUM_PLANES];
  logic  [     TAIL_W-1:0] tail_wdata     [NUM_PLANES];
  logic  [     TAIL_W-1:0] tail_wmask     [NUM_PLANES];
  logic  [ LIST_IDX_W-1:0] read_list_r    [NUM_PLANES];
  logic  [ NUM_PLANES-1:0] tail_fwd_r;
  logic  [     SLOT_W-1:0] tail_fwd_slot_r[NUM_PLANES];
  logic  [     SLOT_W-1:0] tail           [NUM_PLANES];
  logic  [      LISTS-1:0] comp_list      [NUM_PLANES];

  // Links to write
  logic  [ NUM_PLANES-1:0] link_valid;

  // Barrier met when the frontier is not behind it, modulo 256
  function automatic logic reached(input logic [BAR_LOW_W-1:0] frontier,
                                   input logic [BAR_LOW_W-1:0] barrier);
    logic [BAR_LOW_W-1:0] diff;
    diff = frontier - barrier;
    return !diff[BAR_LOW_W-1];
  endfunction

  // Look up the successors of the entries being popped. A popped entry without a link is its
  // list's tail.
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      link_t link;
      link = i_pop_link[j];
      o_pop_next[j] = link.next;
      o_pop_head[j] = link.head;
      o_pop_single[j] = !link.valid;
    end
  end

  // Read each plane's tail word a cycle ahead of the completion, and register the list read
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      tail_raddr[k] = TAIL_ADDR_W'(i_offer_list[k] >> KIND_W);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      read_list_r[k] <= i_offer_list[k];
    end
  end

  // Decode the list that each completing TLP joins
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      comp_list[k] = LISTS'(1) << read_list_r[k];
    end
  end

  // Forward a tail written in the cycle of the read, which the RAM returns old
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_fwd_r <= '0;
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        tail_fwd_r[k] <= i_comp_valid[k] && (i_offer_list[k] == read_list_r[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      tail_fwd_slot_r[k] <= i_comp_slot[k];
    end
  end

  // Write the completing TLP as its list's tail, under the mask of its kind
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      logic [KIND_W-1:0] kind;
      kind = read_list_r[k][KIND_W-1:0];
      tail_wdata[k] = '0;
      tail_wmask[k] = '0;
      tail[k] = '0;
      for (int kd = 0; kd < KINDS; kd++) begin
        if (kind == KIND_W'(kd)) begin
          tail_wdata[k][kd*SLOT_W+:SLOT_W] = i_comp_slot[k];
          tail_wmask[k][kd*SLOT_W+:SLOT_W] = '1;
          tail[k] = tail_rdata[k][kd*SLOT_W+:SLOT_W];
        end
      end
      if (tail_fwd_r[k]) begin
        tail[k] = tail_fwd_slot_r[k];
      end
    end
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_tail
    ins_reseq_ram #(
        .DEPTH(TAIL_DEPTH),
        .WIDTH(TAIL_W),
        .SMALL(1'b1)
    ) u_tail (
        .i_clk  (i_clk),
        .i_re   (1'b1),
        .i_raddr(tail_raddr[k]),
        .o_rdata(tail_rdata[k]),
        .i_we   (i_comp_valid[k]),
        .i_waddr(TAIL_ADDR_W'(read_list_r[k] >> KIND_W)),
        .i_wdata(tail_wdata[k]),
        .i_wmask(tail_wmask[k])
    );
  end

  // Pop and append list entries
  always_comb begin
    list_valid_nxt = list_valid_r;
    list_head_nxt  = list_head_r;
    head_nxt       = head_r;
    link_valid     = '0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            logic pop;
            logic append;
            logic linked;
            logic single;
            logic port;
            pop    = 1'b0;
            port   = 1'b0;
            single = 1'b0;
            for (int j = 0; j < RELEASES; j++) begin
              if (i_pop_valid[j] && (i_pop_src[j] == IDX_W'(s)) && (i_pop_vc[j] == VC_W'(v)) &&
                  (i_pop_kind[j] == KIND_W'(kd)) && (i_pop_plane[j] == PLANE_IDX_W'(k))) begin
                pop    = 1'b1;
                port   = 1'(j);
                single = o_pop_single[j];
              end
            end
            append = i_comp_valid[k] && comp_list[k][(s*NUM_VCS+v)*KINDS+kd];

            // Latch barriers met at the head
            if (kd == int'(CLS_NP) || kd == int'(CLS_CPL)) begin
              if (reached(i_frontier[s][v][BAR_LOW_W-1:0], head_r[s][v][kd][k].barrier)) begin
                head_nxt[s][v][kd][k].met = 1'b1;
              end
            end

            if (pop) begin
              if (single) begin
                list_valid_nxt[s][v][kd][k] = 1'b0;
              end else begin
                list_head_nxt[s][v][kd][k] = o_pop_next[port];
                head_nxt[s][v][kd][k]      = o_pop_head[port];
              end
            end

            // Link from the tail of any list that was not empty, except a tail leaving alone
            // this cycle, whose link would be written to a freed slot
            if (append) begin
              if (!list_valid_r[s][v][kd][k] || (pop && single)) begin
                list_valid_nxt[s][v][kd][k] = 1'b1;
                list_head_nxt[s][v][kd][k]  = i_comp_slot[k];
                head_nxt[s][v][kd][k]       = i_comp_head[k];
              end
            end
            linked = append && list_valid_r[s][v][kd][k] && !(pop && single);
            link_valid[k] = link_valid[k] | linked;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          for (int kd = 0; kd < KINDS; kd++) begin
            list_valid_r[s][v][kd] <= '0;
          end
        end
      end
    end else begin
      list_valid_r <= list_valid_nxt;
    end
  end

  // Heads are qualified by the valid bits
  always_ff @(posedge i_clk) begin
    list_head_r <= list_head_nxt;
    head_r      <= head_nxt;
  end

  // Write each link from the arrival and the tail it follows
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      link_t link;
      link.valid = 1'b1;
      link.next = i_comp_slot[k];
      link.head = i_comp_head[k];
      o_link_valid[k] = link_valid[k];
      o_link_slot[k] = tail[k];
      o_link_data[k] = link;
    end
  end

  assign o_valid     = list_valid_r;
  assign o_valid_nxt = list_valid_nxt;
  assign o_head_slot = list_head_r;

  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            o_head[s][v][kd][k]     = head_r[s][v][kd][k];
            o_head_nxt[s][v][kd][k] = head_nxt[s][v][kd][k];
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Tails as flops, for the checks only
  logic [SLOT_W-1:0] shadow_tail_r[NUM_PORTS][NUM_VCS][KINDS][NUM_PLANES];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            if (i_comp_valid[k] && comp_list[k][(s*NUM_VCS+v)*KINDS+kd]) begin
              shadow_tail_r[s][v][kd][k] <= i_comp_slot[k];
            end
          end
        end
      end
    end
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_chk_plane
    logic [ IDX_W-1:0] read_src;
    logic [  VC_W-1:0] read_vc;
    logic [KIND_W-1:0] read_kind;
    assign read_kind = read_list_r[k][KIND_W-1:0];
    assign read_vc   = read_list_r[k][KIND_W+:VC_W];
    assign read_src  = read_list_r[k][KIND_W+VC_W+:IDX_W];
    a_tail_read_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_link_valid[k] |-> (tail[k] == shadow_tail_r[read_src][read_vc][read_kind][k]));
  end
  // Appends to a list whose lone entry leaves in the same cycle, for the tests only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PLANES-1:0] append_on_lone_pop;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      append_on_lone_pop[k] = 1'b0;
      for (int j = 0; j < RELEASES; j++) begin
        if (i_comp_valid[k] && i_pop_valid[j] && o_pop_single[j] &&
            (i_pop_plane[j] == PLANE_IDX_W'(k)) &&
            ({i_pop_src[j], i_pop_vc[j], i_pop_kind[j]} == read_list_r[k])) begin
          append_on_lone_pop[k] = 1'b1;
        end
      end
    end
  end

  for (genvar j = 0; j < RELEASES; j++) begin : g_chk_pop
    a_single_is_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid[j] |-> (o_pop_single[j] == (
        list_head_r[i_pop_src[j]][i_pop_vc[j]][i_pop_kind[j]][i_pop_plane[j]] ==
        shadow_tail_r[i_pop_src[j]][i_pop_vc[j]][i_pop_kind[j]][i_pop_plane[j]])));
  end
`endif

endmodule
