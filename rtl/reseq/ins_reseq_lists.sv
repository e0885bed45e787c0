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
    localparam int LISTS       = NUM_PORTS * NUM_VCS * KINDS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Complete TLPs, at most one per plane, with their lists found a cycle ahead
    input logic        [NUM_PLANES-1:0] i_comp_valid,
    input logic        [    SLOT_W-1:0] i_comp_slot [NUM_PLANES],
    input reseq_head_t                  i_comp_head [NUM_PLANES],
    input logic        [     LISTS-1:0] i_comp_list [NUM_PLANES],

    // Links of the entries being popped, read a cycle ahead
    input logic [SLOT_W+$bits(reseq_head_t)-1:0] i_pop_link[RELEASES],

    // Pops of the release lanes
    input logic [   RELEASES-1:0] i_pop_valid,
    input logic [      IDX_W-1:0] i_pop_src  [RELEASES],
    input logic [       VC_W-1:0] i_pop_vc   [RELEASES],
    input logic [     KIND_W-1:0] i_pop_kind [RELEASES],
    input logic [PLANE_IDX_W-1:0] i_pop_plane[RELEASES],

    // Posted frontier, for barriers met at the heads
    input logic [SEQ_W-1:0] i_frontier[NUM_PORTS][NUM_VCS],

    // Lists and their heads, as registered and as they will be
    output logic        [NUM_PLANES-1:0] o_valid    [NUM_PORTS][NUM_VCS][KINDS],
    output logic        [NUM_PLANES-1:0] o_valid_nxt[NUM_PORTS][NUM_VCS][KINDS],
    output logic        [    SLOT_W-1:0] o_head_slot[NUM_PORTS][NUM_VCS][KINDS][NUM_PLANES],
    output reseq_head_t                  o_head     [NUM_PORTS][NUM_VCS][KINDS][NUM_PLANES],
    output reseq_head_t                  o_head_nxt [NUM_PORTS][NUM_VCS][KINDS][NUM_PLANES],

    // Successor of each popped entry, and whether the pop empties its list
    output logic        [  SLOT_W-1:0] o_pop_next  [RELEASES],
    output reseq_head_t                o_pop_head  [RELEASES],
    output logic        [RELEASES-1:0] o_pop_single,

    // Links to write, at most one per plane
    output logic [                NUM_PLANES-1:0] o_link_valid,
    output logic [                    SLOT_W-1:0] o_link_slot [NUM_PLANES],
    output logic [SLOT_W+$bits(reseq_head_t)-1:0] o_link_data [NUM_PLANES]
);

  // Link from a list entry to the next, with the next entry's head fields
  typedef struct packed {
    logic [SLOT_W-1:0] next;
    reseq_head_t       head;
  } link_t;


  // List pointers and cached head fields per source, VC, kind and plane
  logic        [NUM_PLANES-1:0] list_valid_r  [ NUM_PORTS] [NUM_VCS][KINDS];
  logic        [NUM_PLANES-1:0] list_valid_nxt[ NUM_PORTS] [NUM_VCS][KINDS];
  logic        [    SLOT_W-1:0] list_head_r   [ NUM_PORTS] [NUM_VCS][KINDS] [NUM_PLANES];
  logic        [    SLOT_W-1:0] list_head_nxt [ NUM_PORTS] [NUM_VCS][KINDS] [NUM_PLANES];
  logic        [    SLOT_W-1:0] list_tail_r   [ NUM_PORTS] [NUM_VCS][KINDS] [NUM_PLANES];
  logic        [    SLOT_W-1:0] list_tail_nxt [ NUM_PORTS] [NUM_VCS][KINDS] [NUM_PLANES];
  reseq_head_t                  head_r        [ NUM_PORTS] [NUM_VCS][KINDS] [NUM_PLANES];
  reseq_head_t                  head_nxt      [ NUM_PORTS] [NUM_VCS][KINDS] [NUM_PLANES];

  // Links to write
  logic        [NUM_PLANES-1:0] link_valid;
  logic        [    SLOT_W-1:0] link_addr     [NUM_PLANES];

  // Barrier met when the frontier is not behind it
  function automatic logic reached(input logic [SEQ_W-1:0] frontier,
                                   input logic [SEQ_W-1:0] barrier);
    logic [SEQ_W-1:0] diff;
    diff = frontier - barrier;
    return !diff[SEQ_W-1];
  endfunction

  // Look up the successors of the entries being popped
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      link_t link;
      link = i_pop_link[j];
      o_pop_next[j] = link.next;
      o_pop_head[j] = link.head;
      o_pop_single[j] = list_head_r[i_pop_src[j]][i_pop_vc[j]][i_pop_kind[j]][i_pop_plane[j]] ==
                        list_tail_r[i_pop_src[j]][i_pop_vc[j]][i_pop_kind[j]][i_pop_plane[j]];
    end
  end

  // Pop and append list entries
  always_comb begin
    list_valid_nxt = list_valid_r;
    list_head_nxt  = list_head_r;
    list_tail_nxt  = list_tail_r;
    head_nxt       = head_r;
    link_valid     = '0;
    for (int k = 0; k < NUM_PLANES; k++) begin
      link_addr[k] = '0;
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            logic pop;
            logic append;
            logic linked;
            logic single;
            logic port;
            pop  = 1'b0;
            port = 1'b0;
            for (int j = 0; j < RELEASES; j++) begin
              if (i_pop_valid[j] && (i_pop_src[j] == IDX_W'(s)) && (i_pop_vc[j] == VC_W'(v)) &&
                  (i_pop_kind[j] == KIND_W'(kd)) && (i_pop_plane[j] == PLANE_IDX_W'(k))) begin
                pop  = 1'b1;
                port = 1'(j);
              end
            end
            append = i_comp_valid[k] && i_comp_list[k][(s*NUM_VCS+v)*KINDS+kd];
            single = (list_head_r[s][v][kd][k] == list_tail_r[s][v][kd][k]);

            // Latch barriers met at the head
            if (kd == int'(CLS_NP) || kd == int'(CLS_CPL)) begin
              if (reached(i_frontier[s][v], head_r[s][v][kd][k].barrier)) begin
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
              list_tail_nxt[s][v][kd][k] = i_comp_slot[k];
              if (!list_valid_r[s][v][kd][k] || (pop && single)) begin
                list_valid_nxt[s][v][kd][k] = 1'b1;
                list_head_nxt[s][v][kd][k]  = i_comp_slot[k];
                head_nxt[s][v][kd][k]       = i_comp_head[k];
              end
            end
            linked = append && list_valid_r[s][v][kd][k] && !(pop && single);
            link_valid[k] = link_valid[k] | linked;
            link_addr[k] = link_addr[k] | (list_tail_r[s][v][kd][k] & {SLOT_W{linked}});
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

  // List pointers and cached heads are qualified by the valid bits
  always_ff @(posedge i_clk) begin
    list_head_r <= list_head_nxt;
    list_tail_r <= list_tail_nxt;
    head_r      <= head_nxt;
  end

  // Write each link from the arrival and the tail it follows
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      o_link_valid[k] = link_valid[k];
      o_link_slot[k]  = link_addr[k];
      o_link_data[k]  = {i_comp_slot[k], i_comp_head[k]};
    end
  end

  assign o_valid     = list_valid_r;
  assign o_valid_nxt = list_valid_nxt;
  assign o_head_slot = list_head_r;
  assign o_head      = head_r;
  assign o_head_nxt  = head_nxt;

endmodule
