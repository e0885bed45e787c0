// Release order and arbitration
module ins_reseq_order
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS   = MAX_PORTS,
    parameter  int NUM_PLANES  = MAX_PLANES,
    parameter  int RELEASES    = 2,
    parameter  int COPY_DEPTH  = 8,
    parameter  int SLOTS       = RESEQ_CELLS,
    localparam int SLOT_W      = $clog2(SLOTS),
    localparam int PLANE_IDX_W = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1,
    localparam int SENT_W      = $clog2(CELLS_PER_BEAT + 1),
    localparam int COPY_CNT_W  = $clog2(COPY_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Complete TLPs, at most one per plane
    input logic       [NUM_PLANES-1:0] i_comp_valid,
    input logic       [    SLOT_W-1:0] i_comp_slot [NUM_PLANES],
    input cell_meta_t                  i_comp_meta [NUM_PLANES],

    // Output queue room and cells handed over
    input logic [DEPTH_W-1:0] i_tx_room[NUM_VCS][NUM_CLASSES],
    input logic [ SENT_W-1:0] i_tx_sent[NUM_VCS][NUM_CLASSES],

    // Free entries of the copy queue
    input logic [COPY_CNT_W-1:0] i_copy_free,

    // TLPs chosen for release, a cycle ahead of the release
    output logic [   RELEASES-1:0] o_pick_valid,
    output logic [     SLOT_W-1:0] o_pick_slot [RELEASES],
    output logic [PLANE_IDX_W-1:0] o_pick_plane[RELEASES],

    // Released TLPs
    output logic       [   RELEASES-1:0] o_rel_valid,
    output logic       [     SLOT_W-1:0] o_rel_slot [RELEASES],
    output logic       [PLANE_IDX_W-1:0] o_rel_plane[RELEASES],
    output cell_meta_t                   o_rel_meta [RELEASES],

    // Next sequence number to grant per stream
    input logic [SEQ_W-1:0] i_next_grant[NUM_PORTS][NUM_VCS][NUM_CLASSES],

    // Next sequence number to release per stream, the frontier for posted
    output logic [SEQ_W-1:0] o_next_seq[NUM_PORTS][NUM_VCS][NUM_CLASSES]
);

  localparam int KINDS = 4;
  localparam int KIND_W = 2;
  localparam int KIND_EARLY = 3;
  localparam int IDX_W = $clog2(NUM_PORTS);
  localparam int WIN_W = $clog2(RESV_WINDOW);
  localparam int ROOM_W = DEPTH_W + 2;
  localparam int QUEUES = NUM_VCS * NUM_CLASSES;
  localparam int Q_W = $clog2(QUEUES);
  localparam int SKIP = 4;
  localparam int WINDOW_BITS = RESV_WINDOW;

  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic [SEQ_W-1:0]    barrier;
    logic                ro;
    logic                met;
    logic [NCELLS_W-1:0] ncells;
  } head_t;

  typedef struct packed {
    logic                   valid;
    logic [IDX_W-1:0]       src;
    logic [KIND_W-1:0]      kind;
    logic [PLANE_IDX_W-1:0] plane;
  } pick_t;

  typedef struct packed {
    logic                   valid;
    logic [IDX_W-1:0]       src;
    logic [VC_W-1:0]        vc;
    logic [KIND_W-1:0]      kind;
    logic [PLANE_IDX_W-1:0] plane;
    logic [SLOT_W-1:0]      slot;
    logic [SEQ_W-1:0]       seq;
    logic [NCELLS_W-1:0]    ncells;
  } pop_t;

  // Link from a list entry to the next, with the next entry's head fields
  typedef struct packed {
    logic [SLOT_W-1:0] next;
    head_t             head;
  } link_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] addr;
    link_t             link;
  } link_wr_t;

  // Lists of complete TLPs per source, VC, kind and plane
  logic     [ NUM_PLANES-1:0] list_valid_r  [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic     [ NUM_PLANES-1:0] list_valid_nxt[ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic     [     SLOT_W-1:0] list_head_r   [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  logic     [     SLOT_W-1:0] list_head_nxt [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  logic     [     SLOT_W-1:0] list_tail_r   [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  logic     [     SLOT_W-1:0] list_tail_nxt [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  head_t                      head_r        [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  head_t                      head_nxt      [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];

  // List links in RAM, one copy per plane and release lane
  link_t                      link_rdata    [NUM_PLANES] [   RELEASES];
  link_wr_t                   link_wr_r     [NUM_PLANES];

  // Posted frontier, early-release window and class order
  logic     [      SEQ_W-1:0] frontier_r    [ NUM_PORTS] [    NUM_VCS];
  logic     [      SEQ_W-1:0] frontier_nxt  [ NUM_PORTS] [    NUM_VCS];
  logic     [RESV_WINDOW-1:0] window_r      [ NUM_PORTS] [    NUM_VCS];
  logic     [RESV_WINDOW-1:0] window_nxt    [ NUM_PORTS] [    NUM_VCS];
  logic     [      SEQ_W-1:0] class_seq_r   [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [      SEQ_W-1:0] class_seq_nxt [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];

  // Barrier checkpoint per source and VC. A 12-bit barrier compare reads "not met" once F has
  // run 2,048 past it, so every TLP granted before a checkpoint is marked met when F reaches
  // the posted grant count taken with it.
  logic     [      SEQ_W-1:0] cp_posted_r   [ NUM_PORTS] [    NUM_VCS];
  logic     [      SEQ_W-1:0] cp_posted_nxt [ NUM_PORTS] [    NUM_VCS];
  logic     [      SEQ_W-1:0] cp_seq_r      [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [      SEQ_W-1:0] cp_seq_nxt    [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [      SEQ_W-1:0] met_upto_r    [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [      SEQ_W-1:0] met_upto_nxt  [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];

  // Arbitration state
  pick_t                      commit_r      [   NUM_VCS] [NUM_CLASSES];
  pick_t                      commit_nxt    [   NUM_VCS] [NUM_CLASSES];
  logic     [     ROOM_W-1:0] inflight_r    [   NUM_VCS] [NUM_CLASSES];
  logic     [     ROOM_W-1:0] inflight_nxt  [   NUM_VCS] [NUM_CLASSES];
  logic     [        Q_W-1:0] rel_ptr_r;
  logic     [        Q_W-1:0] rel_ptr_nxt;
  pop_t                       pop_r         [  RELEASES];
  pop_t                       pop_nxt       [  RELEASES];

  // Arrivals
  logic     [     KIND_W-1:0] comp_kind     [NUM_PLANES];
  logic     [ NUM_PLANES-1:0] comp_met;
  head_t                      comp_head     [NUM_PLANES];
  logic     [ NUM_PLANES-1:0] link_valid;
  logic     [     SLOT_W-1:0] link_addr     [NUM_PLANES];

  // Pops
  logic     [     SLOT_W-1:0] pop_next      [  RELEASES];
  head_t                      pop_head      [  RELEASES];

  // Eligibility and candidates
  logic     [ NUM_PLANES-1:0] eligible      [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic                       early_any     [ NUM_PORTS] [    NUM_VCS];
  logic     [PLANE_IDX_W-1:0] early_plane   [ NUM_PORTS] [    NUM_VCS];
  logic                       early_advance [ NUM_PORTS] [    NUM_VCS];
  pick_t                      cand          [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [  NUM_PORTS-1:0] queue_req     [   NUM_VCS] [NUM_CLASSES];
  logic     [      IDX_W-1:0] queue_src     [   NUM_VCS] [NUM_CLASSES];
  logic     [  NUM_PORTS-1:0] queue_grant   [   NUM_VCS] [NUM_CLASSES];
  logic     [  NUM_PORTS-1:0] cand_fits     [   NUM_VCS] [NUM_CLASSES];
  logic                       queue_any     [   NUM_VCS] [NUM_CLASSES];
  logic                       queue_advance [   NUM_VCS] [NUM_CLASSES];
  pick_t                      winner        [   NUM_VCS] [NUM_CLASSES];
  head_t                      winner_head   [   NUM_VCS] [NUM_CLASSES];
  logic     [     SLOT_W-1:0] winner_slot   [   NUM_VCS] [NUM_CLASSES];
  logic     [     QUEUES-1:0] want;

  // Head numbers compared a cycle ahead, and how far each next number moved since
  logic     [ NUM_PLANES-1:0] match_now     [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [ NUM_PLANES-1:0] match_after   [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [ NUM_PLANES-1:0] match_now_r   [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [ NUM_PLANES-1:0] match_after_r [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [            1:0] moved         [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [            1:0] moved_r       [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [ NUM_PLANES-1:0] at_next       [ NUM_PORTS] [    NUM_VCS] [      KINDS];

  // Lists with a head next cycle that is not being popped
  logic     [ NUM_PLANES-1:0] offer_nxt     [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic     [ NUM_PLANES-1:0] offer_r       [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic     [     QUEUES-1:0] release_q;

  // Barrier met when the frontier is not behind it
  function automatic logic reached(input logic [SEQ_W-1:0] frontier,
                                   input logic [SEQ_W-1:0] barrier);
    logic [SEQ_W-1:0] diff;
    diff = frontier - barrier;
    return !diff[SEQ_W-1];
  endfunction

  function automatic logic [PLANE_IDX_W-1:0] lowest_plane(input logic [NUM_PLANES-1:0] vec);
    logic [PLANE_IDX_W-1:0] idx;
    idx = '0;
    for (int plane = NUM_PLANES - 1; plane >= 0; plane--) begin
      if (vec[plane]) begin
        idx = PLANE_IDX_W'(plane);
      end
    end
    return idx;
  endfunction

  // Sort arrivals into early and in-order lists
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      // Only some metadata fields are used
      /* verilator lint_off UNUSEDSIGNAL */
      cell_meta_t meta;
      /* verilator lint_on UNUSEDSIGNAL */
      logic       early;
      logic       met;
      meta = i_comp_meta[k];

      // Compare the barrier with every frontier, then select one result
      met  = 1'b0;
      for (int src = 0; src < NUM_PORTS; src++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if ((meta.src[IDX_W-1:0] == IDX_W'(src)) && (meta.vc == VC_W'(v)) && reached(
                  frontier_r[src][v], meta.barrier
              )) begin
            met = 1'b1;
          end
        end
      end
      early = (meta.cls == CLS_P) && (meta.ro || (meta.ido && met));
      comp_kind[k] = early ? KIND_W'(KIND_EARLY) : KIND_W'(meta.cls);
      comp_met[k] = met;
      comp_head[k].seq = meta.seq;
      comp_head[k].barrier = meta.barrier;
      comp_head[k].ro = meta.ro;
      comp_head[k].ncells = meta.ncells;
      comp_head[k].met = comp_met[k];
    end
  end

  // Read the links of the TLPs chosen for release, one RAM copy per plane and lane
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_link_plane
    for (genvar j = 0; j < RELEASES; j++) begin : g_link_lane
      ins_ram_2p #(
          .DEPTH(SLOTS),
          .WIDTH($bits(link_t))
      ) u_link (
          .i_clk  (i_clk),
          .i_re   (pop_nxt[j].valid && (pop_nxt[j].plane == PLANE_IDX_W'(k))),
          .i_raddr(pop_nxt[j].slot),
          .o_rdata(link_rdata[k][j]),
          .i_we   (link_valid[k]),
          .i_waddr(link_addr[k]),
          .i_wdata({i_comp_slot[k], comp_head[k]})
      );
    end
  end

  // Remember last cycle's link writes. A link written in the cycle of its read is not in
  // the RAM's read data yet, so it is taken from here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        link_wr_r[k].valid <= 1'b0;
      end
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        link_wr_r[k].valid <= link_valid[k];
        link_wr_r[k].addr  <= link_addr[k];
        link_wr_r[k].link  <= {i_comp_slot[k], comp_head[k]};
      end
    end
  end

  // Look up the successors of the TLPs being popped
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      link_wr_t bypass;
      link_t    link;
      bypass = link_wr_r[pop_r[j].plane];
      link   = link_rdata[pop_r[j].plane][j];
      if (bypass.valid && (bypass.addr == pop_r[j].slot)) begin
        link = bypass.link;
      end
      pop_next[j] = link.next;
      pop_head[j] = link.head;
      o_pick_valid[j] = pop_nxt[j].valid;
      o_pick_slot[j] = pop_nxt[j].slot;
      o_pick_plane[j] = pop_nxt[j].plane;
      o_rel_valid[j] = pop_r[j].valid;
      o_rel_slot[j] = pop_r[j].slot;
      o_rel_plane[j] = pop_r[j].plane;
      o_rel_meta[j] = '0;
      o_rel_meta[j].src = PORT_W'(pop_r[j].src);
      o_rel_meta[j].vc = pop_r[j].vc;
      o_rel_meta[j].cls      = (pop_r[j].kind == KIND_W'(KIND_EARLY)) ? CLS_P :
                               tlp_class_e'(pop_r[j].kind);
      o_rel_meta[j].seq = pop_r[j].seq;
      o_rel_meta[j].ncells = pop_r[j].ncells;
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
            logic  pop;
            logic  append;
            logic  single;
            logic  port;
            head_t arriving;
            pop  = 1'b0;
            port = 1'b0;
            for (int j = 0; j < RELEASES; j++) begin
              if (pop_r[j].valid && (pop_r[j].src == IDX_W'(s)) && (pop_r[j].vc == VC_W'(v)) &&
                  (pop_r[j].kind == KIND_W'(kd)) && (pop_r[j].plane == PLANE_IDX_W'(k))) begin
                pop  = 1'b1;
                port = 1'(j);
              end
            end
            append = i_comp_valid[k] && (i_comp_meta[k].src[IDX_W-1:0] == IDX_W'(s)) &&
                     (i_comp_meta[k].vc == VC_W'(v)) && (comp_kind[k] == KIND_W'(kd));
            single = (list_head_r[s][v][kd][k] == list_tail_r[s][v][kd][k]);
            arriving = comp_head[k];

            // Latch barriers met at the head
            if (kd == int'(CLS_NP) || kd == int'(CLS_CPL)) begin
              if (reached(frontier_r[s][v], head_r[s][v][kd][k].barrier)) begin
                head_nxt[s][v][kd][k].met = 1'b1;
              end
            end

            if (pop) begin
              if (single) begin
                list_valid_nxt[s][v][kd][k] = 1'b0;
              end else begin
                list_head_nxt[s][v][kd][k] = pop_next[port];
                head_nxt[s][v][kd][k]      = pop_head[port];
              end
            end

            if (append) begin
              list_tail_nxt[s][v][kd][k] = i_comp_slot[k];
              if (!list_valid_r[s][v][kd][k] || (pop && single)) begin
                list_valid_nxt[s][v][kd][k] = 1'b1;
                list_head_nxt[s][v][kd][k]  = i_comp_slot[k];
                head_nxt[s][v][kd][k]       = arriving;
              end else begin
                link_valid[k] = 1'b1;
                link_addr[k]  = list_tail_r[s][v][kd][k];
              end
            end
          end
        end
      end
    end
  end


  // Compare each next head's number with the next number to release and the one after it,
  // a cycle ahead. The release decision then only says how far the number moved: a head
  // is at the next number if it matched with no step or matched the one after with one
  // step. A posted frontier that moves two or more finds its head a cycle later. A list
  // that is popped next cycle is left out here, so its old head is not offered twice.
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            logic popped;
            popped = 1'b0;
            for (int j = 0; j < RELEASES; j++) begin
              if (pop_nxt[j].valid && (pop_nxt[j].src == IDX_W'(s)) &&
                  (pop_nxt[j].vc == VC_W'(v)) && (pop_nxt[j].kind == KIND_W'(kd)) &&
                  (pop_nxt[j].plane == PLANE_IDX_W'(k))) begin
                popped = 1'b1;
              end
            end
            offer_nxt[s][v][kd][k] = list_valid_nxt[s][v][kd][k] && !popped;
          end
        end
        for (int kd = 0; kd < NUM_CLASSES; kd++) begin
          logic [SEQ_W-1:0] next;
          next = (kd == int'(CLS_P)) ? frontier_r[s][v] : class_seq_r[s][v][kd];
          for (int k = 0; k < NUM_PLANES; k++) begin
            match_now[s][v][kd][k]   = (head_nxt[s][v][kd][k].seq == next);
            match_after[s][v][kd][k] = (head_nxt[s][v][kd][k].seq == next + 1'b1);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          for (int kd = 0; kd < NUM_CLASSES; kd++) begin
            match_now_r[s][v][kd]   <= '0;
            match_after_r[s][v][kd] <= '0;
            moved_r[s][v][kd]       <= 2'd0;
          end
          for (int kd = 0; kd < KINDS; kd++) begin
            offer_r[s][v][kd] <= '0;
          end
        end
      end
    end else begin
      match_now_r   <= match_now;
      match_after_r <= match_after;
      moved_r       <= moved;
      offer_r       <= offer_nxt;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            at_next[s][v][kd][k] = 1'b1;
            if (kd < NUM_CLASSES) begin
              at_next[s][v][kd][k] =
                  (match_now_r[s][v][kd][k] && (moved_r[s][v][kd] == 2'd0)) ||
                  (match_after_r[s][v][kd][k] && (moved_r[s][v][kd] == 2'd1));
            end
          end
        end
      end
    end
  end

  // Find eligible list heads
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            logic ok;
            case (kd)
              int'(CLS_P): ok = at_next[s][v][kd][k];
              int'(CLS_NP):
              ok = at_next[s][v][kd][k] &&
                   (head_r[s][v][kd][k].met || (met_upto_r[s][v][CLS_NP] != class_seq_r[s][v][CLS_NP]));
              int'(CLS_CPL):
              ok = at_next[s][v][kd][k] &&
                   (head_r[s][v][kd][k].met || head_r[s][v][kd][k].ro ||
                    (met_upto_r[s][v][CLS_CPL] != class_seq_r[s][v][CLS_CPL]));
              default: ok = 1'b1;
            endcase
            eligible[s][v][kd][k] = offer_r[s][v][kd][k] && ok;
          end
        end
      end
    end
  end

  // Rotate among the early lists of each source
  for (genvar s = 0; s < NUM_PORTS; s++) begin : g_early_src
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_early_vc
      // Only the grant index is used
      /* verilator lint_off PINCONNECTEMPTY */
      ins_rr_arb #(
          .N(NUM_PLANES)
      ) u_early_arb (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_req      (eligible[s][v][KIND_EARLY]),
          .i_advance  (early_advance[s][v]),
          .o_grant    (),
          .o_grant_idx(early_plane[s][v]),
          .o_valid    (early_any[s][v])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end

  // Offer one candidate per stream
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          cand[s][v][c].valid = |eligible[s][v][c];
          cand[s][v][c].src   = IDX_W'(s);
          cand[s][v][c].kind  = KIND_W'(c);
          cand[s][v][c].plane = lowest_plane(eligible[s][v][c]);
          if (c == int'(CLS_P) && !cand[s][v][c].valid && early_any[s][v]) begin
            cand[s][v][c].valid = 1'b1;
            cand[s][v][c].kind  = KIND_W'(KIND_EARLY);
            cand[s][v][c].plane = early_plane[s][v];
          end
          queue_req[v][c][s] = cand[s][v][c].valid;
        end
      end
    end
  end

  // Choose a source per output queue
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_queue_vc
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_queue_cls
      ins_rr_arb #(
          .N(NUM_PORTS)
      ) u_queue_arb (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_req      (queue_req[v][c]),
          .i_advance  (queue_advance[v][c]),
          .o_grant    (queue_grant[v][c]),
          .o_grant_idx(queue_src[v][c]),
          .o_valid    (queue_any[v][c])
      );
    end
  end

  // Hold each queue's choice until it has room
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic  [ROOM_W-1:0] avail;
        pick_t              pick;
        if (commit_r[v][c].valid) begin
          pick = commit_r[v][c];
        end else begin
          pick = cand[queue_src[v][c]][v][c];
          pick.valid = queue_any[v][c];
        end
        winner[v][c] = pick;
        winner_head[v][c] = head_r[pick.src][v][pick.kind][pick.plane];
        winner_slot[v][c] = list_head_r[pick.src][v][pick.kind][pick.plane];
        // Check every source's candidate against the room, so that the arbiter's grant
        // only selects a result
        avail = ROOM_W'(i_tx_room[v][c]) - inflight_r[v][c];
        for (int s = 0; s < NUM_PORTS; s++) begin
          logic [NCELLS_W-1:0] cand_cells;
          cand_cells = head_r[s][v][cand[s][v][c].kind][cand[s][v][c].plane].ncells;
          cand_fits[v][c][s] = !avail[ROOM_W-1] && (avail >= ROOM_W'(cand_cells));
        end
        if (commit_r[v][c].valid) begin
          want[v*NUM_CLASSES+c] = !avail[ROOM_W-1] && (avail >= ROOM_W'(winner_head[v][c].ncells));
        end else begin
          want[v*NUM_CLASSES+c] = |(queue_grant[v][c] & cand_fits[v][c]);
        end
      end
    end
  end

  // Release up to two TLPs a cycle, the first two wanting queues from the rotating pointer
  always_comb begin
    int                budget;
    logic [QUEUES-1:0] rotated;
    logic [QUEUES-1:0] first_rot;
    logic [QUEUES-1:0] second_rot;
    logic [QUEUES-1:0] chosen_rot;
    logic [QUEUES-1:0] first_q;
    logic [QUEUES-1:0] second_q;
    budget = int'(i_copy_free);
    for (int j = 0; j < RELEASES; j++) begin
      if (pop_r[j].valid) begin
        budget = budget - 1;
      end
    end

    // Rotate so that the pointer's queue is bit 0, then take the lowest two set bits
    rotated = '0;
    for (int o = 0; o < QUEUES; o++) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (((int'(rel_ptr_r) + o) % QUEUES) == q) begin
          rotated[o] = want[q];
        end
      end
    end
    first_rot  = rotated & (~rotated + 1'b1);
    second_rot = (rotated & ~first_rot) & (~(rotated & ~first_rot) + 1'b1);
    chosen_rot = ((budget >= 1) ? first_rot : '0) | ((budget >= 2) ? second_rot : '0);
    first_q    = '0;
    second_q   = '0;
    release_q  = '0;
    for (int o = 0; o < QUEUES; o++) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (((int'(rel_ptr_r) + o) % QUEUES) == q) begin
          release_q[q] = chosen_rot[o];
          first_q[q]   = first_rot[o];
          second_q[q]  = second_rot[o];
        end
      end
    end

    rel_ptr_nxt = rel_ptr_r;
    for (int j = 0; j < RELEASES; j++) begin
      pop_nxt[j] = '0;
    end
    for (int q = 0; q < QUEUES; q++) begin
      logic [VC_W-1:0] v;
      logic [     1:0] c;
      v = VC_W'(q / NUM_CLASSES);
      c = 2'(q % NUM_CLASSES);
      for (int j = 0; j < RELEASES; j++) begin
        if (release_q[q] && ((j == 0) ? first_q[q] : second_q[q])) begin
          pop_nxt[j].valid  = 1'b1;
          pop_nxt[j].src    = winner[v][c].src;
          pop_nxt[j].vc     = v;
          pop_nxt[j].kind   = winner[v][c].kind;
          pop_nxt[j].plane  = winner[v][c].plane;
          pop_nxt[j].slot   = winner_slot[v][c];
          pop_nxt[j].seq    = winner_head[v][c].seq;
          pop_nxt[j].ncells = winner_head[v][c].ncells;
        end
      end
      if (release_q[q] && first_q[q]) begin
        rel_ptr_nxt = (q == QUEUES - 1) ? '0 : Q_W'(q + 1);
      end
    end
  end

  // Update choices, room and the early rotation
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        early_advance[s][v] = release_q[v*NUM_CLASSES+int'(CLS_P)] &&
                              (winner[v][CLS_P].src == IDX_W'(s)) &&
                              (winner[v][CLS_P].kind == KIND_W'(KIND_EARLY));
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic released;
        released = release_q[v*NUM_CLASSES+c];
        queue_advance[v][c] = !commit_r[v][c].valid && queue_any[v][c];
        commit_nxt[v][c]    = commit_r[v][c];
        if (released) begin
          commit_nxt[v][c].valid = 1'b0;
        end else if (!commit_r[v][c].valid && queue_any[v][c]) begin
          commit_nxt[v][c] = winner[v][c];
        end
        inflight_nxt[v][c] = inflight_r[v][c] - ROOM_W'(i_tx_sent[v][c]);
        if (released) begin
          inflight_nxt[v][c] = inflight_nxt[v][c] + ROOM_W'(winner_head[v][c].ncells);
        end
      end
    end
  end

  // Advance the frontier over released posted TLPs. Both outcomes are prepared from
  // registers, and the release decision, which comes late in the cycle, only selects.
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic                   closed;
        logic                   in_order;
        logic [       SKIP-1:0] done;
        logic [      WIN_W-1:0] base;
        int                     steps_idle;
        int                     steps_rel;
        logic [      SEQ_W-1:0] front_idle;
        logic [      SEQ_W-1:0] front_rel;
        logic [WINDOW_BITS-1:0] clear_idle;
        logic [WINDOW_BITS-1:0] clear_rel;
        base = frontier_r[s][v][WIN_W-1:0];
        for (int j = 0; j < SKIP; j++) begin
          done[j] = window_r[s][v][base+WIN_W'(j)];
        end
        steps_idle = 0;
        steps_rel  = 1;
        for (int j = 0; j < SKIP; j++) begin
          if (done[j] && steps_idle == j) begin
            steps_idle = j + 1;
          end
          if (j > 0 && done[j] && steps_rel == j) begin
            steps_rel = j + 1;
          end
        end
        clear_idle = '0;
        clear_rel  = '0;
        for (int j = 0; j < SKIP; j++) begin
          if (j < steps_idle) begin
            clear_idle[base+WIN_W'(j)] = 1'b1;
          end
          if (j < steps_rel) begin
            clear_rel[base+WIN_W'(j)] = 1'b1;
          end
        end
        front_idle = frontier_r[s][v] + SEQ_W'(steps_idle);
        front_rel = frontier_r[s][v] + SEQ_W'(steps_rel);

        in_order = release_q[v*NUM_CLASSES+int'(CLS_P)] && (winner[v][CLS_P].src == IDX_W'(s)) &&
                   (winner[v][CLS_P].kind == KIND_W'(CLS_P));
        window_nxt[s][v] = window_r[s][v] & ~(in_order ? clear_rel : clear_idle);
        for (int j = 0; j < RELEASES; j++) begin
          if (pop_r[j].valid && (pop_r[j].src == IDX_W'(s)) && (pop_r[j].vc == VC_W'(v)) &&
              (pop_r[j].kind == KIND_W'(KIND_EARLY))) begin
            window_nxt[s][v][pop_r[j].seq[WIN_W-1:0]] = 1'b1;
          end
        end
        frontier_nxt[s][v] = in_order ? front_rel : front_idle;
        moved[s][v][CLS_P] = in_order ? ((steps_rel == 1) ? 2'd1 : 2'd2) :
                             ((steps_idle == 0) ? 2'd0 : ((steps_idle == 1) ? 2'd1 : 2'd2));

        // Step non-posted and completion order
        closed = reached(frontier_r[s][v], cp_posted_r[s][v]);
        cp_posted_nxt[s][v] = closed ? i_next_grant[s][v][CLS_P] : cp_posted_r[s][v];
        cp_seq_nxt[s][v] = cp_seq_r[s][v];
        class_seq_nxt[s][v] = class_seq_r[s][v];
        met_upto_nxt[s][v] = met_upto_r[s][v];
        for (int c = 1; c < NUM_CLASSES; c++) begin
          logic             stepped;
          logic [SEQ_W-1:0] seq_inc;
          logic [SEQ_W-1:0] met_idle;
          logic [SEQ_W-1:0] met_rel;
          stepped  = release_q[v*NUM_CLASSES+c] && (winner[v][c].src == IDX_W'(s));
          seq_inc  = class_seq_r[s][v][c] + 1'b1;
          met_idle = met_upto_r[s][v][c];
          met_rel  = met_upto_r[s][v][c];

          // Close the checkpoint once F has reached it, and take a new one
          if (closed) begin
            cp_seq_nxt[s][v][c] = i_next_grant[s][v][c];
            met_idle = reached(cp_seq_r[s][v][c], class_seq_r[s][v][c]) ? cp_seq_r[s][v][c] :
                class_seq_r[s][v][c];
            met_rel = reached(cp_seq_r[s][v][c], seq_inc) ? cp_seq_r[s][v][c] : seq_inc;
          end else if (met_upto_r[s][v][c] == class_seq_r[s][v][c]) begin
            met_rel = seq_inc;
          end
          class_seq_nxt[s][v][c] = stepped ? seq_inc : class_seq_r[s][v][c];
          moved[s][v][c] = stepped ? 2'd1 : 2'd0;
          met_upto_nxt[s][v][c] = stepped ? met_rel : met_idle;
        end
      end
    end
  end

  // Report the next sequence number per stream
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        o_next_seq[s][v][CLS_P]   = frontier_r[s][v];
        o_next_seq[s][v][CLS_NP]  = class_seq_r[s][v][CLS_NP];
        o_next_seq[s][v][CLS_CPL] = class_seq_r[s][v][CLS_CPL];
      end
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_ptr_r <= '0;
      for (int j = 0; j < RELEASES; j++) begin
        pop_r[j] <= '0;
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          commit_r[v][c]   <= '0;
          inflight_r[v][c] <= '0;
        end
      end
      for (int s = 0; s < NUM_PORTS; s++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          frontier_r[s][v] <= '0;
          cp_posted_r[s][v] <= '0;
          window_r[s][v] <= '0;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            class_seq_r[s][v][c] <= '0;
            cp_seq_r[s][v][c]    <= '0;
            met_upto_r[s][v][c]  <= '0;
          end
          for (int kd = 0; kd < KINDS; kd++) begin
            list_valid_r[s][v][kd] <= '0;
          end
        end
      end
    end else begin
      rel_ptr_r    <= rel_ptr_nxt;
      pop_r        <= pop_nxt;
      commit_r     <= commit_nxt;
      inflight_r   <= inflight_nxt;
      frontier_r   <= frontier_nxt;
      window_r     <= window_nxt;
      class_seq_r  <= class_seq_nxt;
      cp_posted_r  <= cp_posted_nxt;
      cp_seq_r     <= cp_seq_nxt;
      met_upto_r   <= met_upto_nxt;
      list_valid_r <= list_valid_nxt;
    end
  end

  // List pointers and cached heads are qualified by the valid bits
  always_ff @(posedge i_clk) begin
    list_head_r <= list_head_nxt;
    list_tail_r <= list_tail_nxt;
    head_r      <= head_nxt;
  end

`ifndef SYNTHESIS
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk_vc
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_chk_cls
      a_room_kept :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        inflight_r[v][c] <= ROOM_W'(TXQ_CELLS + MAX_TLP_CELLS));
      a_commit_stays_eligible :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        commit_r[v][c].valid |->
        eligible[commit_r[v][c].src][v][commit_r[v][c].kind][commit_r[v][c].plane]);
    end
  end
  // Slots in use, for the checks only
  logic [SLOTS-1:0] slot_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      for (int j = 0; j < RELEASES; j++) begin
        if (pop_r[j].valid) begin
          slot_valid_r[pop_r[j].slot] <= 1'b0;
        end
      end
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (i_comp_valid[k]) begin
          slot_valid_r[i_comp_slot[k]] <= 1'b1;
        end
      end
    end
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_chk_plane
    a_slot_free_on_arrival :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_valid[k] |-> !slot_valid_r[i_comp_slot[k]]);
  end
  a_two_releases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(release_q) <= RELEASES);
`endif

endmodule
