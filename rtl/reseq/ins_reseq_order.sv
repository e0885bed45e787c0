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
    localparam int COPY_CNT_W  = $clog2(COPY_DEPTH + 1),
    localparam int LISTS       = NUM_PORTS * NUM_VCS * 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Complete TLPs, at most one per plane
    input logic       [NUM_PLANES-1:0] i_comp_valid,
    input logic       [    SLOT_W-1:0] i_comp_slot [NUM_PLANES],
    input cell_meta_t                  i_comp_meta [NUM_PLANES],
    input logic       [NUM_PLANES-1:0] i_comp_met,
    input logic       [     LISTS-1:0] i_comp_list [NUM_PLANES],

    // Output queue room and cells handed over
    input logic [DEPTH_W-1:0] i_tx_room[NUM_VCS][NUM_CLASSES],
    input logic [ SENT_W-1:0] i_tx_sent[NUM_VCS][NUM_CLASSES],

    // Free entries of the copy queue
    input logic [COPY_CNT_W-1:0] i_copy_free,

    // Slots of the TLPs chosen for release, a cycle ahead of the release
    output logic [SLOT_W-1:0] o_pick_slot[RELEASES],

    // Released TLPs
    output logic       [   RELEASES-1:0] o_rel_valid,
    output logic       [     SLOT_W-1:0] o_rel_slot [RELEASES],
    output logic       [PLANE_IDX_W-1:0] o_rel_plane[RELEASES],
    output logic                         o_rel_lane [RELEASES],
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
    logic [KIND_W-1:0]      kind;
    logic [PLANE_IDX_W-1:0] plane;
    logic [SLOT_W-1:0]      slot;
    logic [SEQ_W-1:0]       seq;
    logic [NCELLS_W-1:0]    ncells;
  } commit_t;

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
  link_wr_t                   link_old_r    [NUM_PLANES];
  logic     [   RELEASES-1:0] newer_hit_r;
  logic     [   RELEASES-1:0] older_hit_r;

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
  commit_t                    commit_r      [   NUM_VCS] [NUM_CLASSES];
  commit_t                    commit_nxt    [   NUM_VCS] [NUM_CLASSES];
  logic     [     ROOM_W-1:0] inflight_r    [   NUM_VCS] [NUM_CLASSES];
  logic     [     ROOM_W-1:0] inflight_nxt  [   NUM_VCS] [NUM_CLASSES];
  logic     [     ROOM_W-1:0] room_left_r   [   NUM_VCS] [NUM_CLASSES];
  logic     [     ROOM_W-1:0] room_next     [   NUM_VCS] [NUM_CLASSES];
  logic     [     QUEUES-1:0] lane_q_r      [  RELEASES];
  logic     [     QUEUES-1:0] lane_q_nxt    [  RELEASES];
  logic     [     QUEUES-1:0] lane_sel      [  RELEASES];
  logic     [     SLOT_W-1:0] lane_slot     [  RELEASES];
  logic     [PLANE_IDX_W-1:0] lane_plane    [  RELEASES];
  logic     [        Q_W-1:0] rel_ptr_r;
  logic     [        Q_W-1:0] rel_ptr_nxt;
  pop_t                       pop_r         [  RELEASES];
  pop_t                       pop_nxt       [  RELEASES];

  // Arrivals
  logic     [ NUM_PLANES-1:0] comp_met;
  head_t                      comp_head     [NUM_PLANES];
  logic     [ NUM_PLANES-1:0] link_valid;
  logic     [     SLOT_W-1:0] link_addr     [NUM_PLANES];

  // Pops
  logic     [     SLOT_W-1:0] pop_next      [  RELEASES];
  head_t                      pop_head      [  RELEASES];

  // Eligibility and candidates
  logic     [ NUM_PLANES-1:0] eligible      [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic     [ NUM_PLANES-1:0] eligible_next [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  head_t                      cand_head     [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [     SLOT_W-1:0] cand_slot     [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic                       early_any     [ NUM_PORTS] [    NUM_VCS];
  logic     [PLANE_IDX_W-1:0] early_plane   [ NUM_PORTS] [    NUM_VCS];
  logic                       early_advance [ NUM_PORTS] [    NUM_VCS];
  pick_t                      cand          [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [  NUM_PORTS-1:0] queue_req     [   NUM_VCS] [NUM_CLASSES];
  logic     [      IDX_W-1:0] queue_src     [   NUM_VCS] [NUM_CLASSES];
  logic                       queue_any     [   NUM_VCS] [NUM_CLASSES];
  logic                       queue_take    [   NUM_VCS] [NUM_CLASSES];
  logic     [     QUEUES-1:0] want;

  // Head numbers compared a cycle ahead, and how far each next number moved since
  logic     [ NUM_PLANES-1:0] match_now     [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [ NUM_PLANES-1:0] match_after   [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [ NUM_PLANES-1:0] match_now_r   [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [ NUM_PLANES-1:0] match_after_r [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [ NUM_PLANES-1:0] match_two     [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [ NUM_PLANES-1:0] match_two_r   [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [            1:0] moved         [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [            1:0] moved_r       [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [ NUM_PLANES-1:0] at_next       [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic     [ NUM_PLANES-1:0] at_after      [ NUM_PORTS] [    NUM_VCS] [      KINDS];

  // Lists with a head next cycle that is not being popped
  logic     [ NUM_PLANES-1:0] offer_nxt     [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic     [ NUM_PLANES-1:0] offer_r       [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic     [     QUEUES-1:0] release_q;

  // Successor of a lone release, committed straight from its link
  logic                       chain_r       [   NUM_VCS] [NUM_CLASSES];
  logic                       chain_nxt     [   NUM_VCS] [NUM_CLASSES];
  logic                       chain_lane_r  [   NUM_VCS] [NUM_CLASSES];
  logic                       chain_lane_nxt[   NUM_VCS] [NUM_CLASSES];
  logic                       chain_ok      [   NUM_VCS] [NUM_CLASSES];
  logic     [   RELEASES-1:0] pop_single;
  logic     [   RELEASES-1:0] pop_follows;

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

  // Take the head fields of arrivals, whose lists were found a cycle ahead
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      // Only some metadata fields are used
      /* verilator lint_off UNUSEDSIGNAL */
      cell_meta_t meta;
      /* verilator lint_on UNUSEDSIGNAL */
      meta = i_comp_meta[k];
      comp_met[k] = i_comp_met[k];
      comp_head[k].seq = meta.seq;
      comp_head[k].barrier = meta.barrier;
      comp_head[k].ro = meta.ro;
      comp_head[k].ncells = meta.ncells;
      comp_head[k].met = comp_met[k];
    end
  end

  // Read the links of the TLPs chosen for release, one RAM copy per plane and lane. Every copy
  // reads every cycle, because a read enable from the release choice would fan out to all.
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_link_plane
    for (genvar j = 0; j < RELEASES; j++) begin : g_link_lane
      ins_ram_2p #(
          .DEPTH(SLOTS),
          .WIDTH($bits(link_t))
      ) u_link (
          .i_clk  (i_clk),
          .i_re   (1'b1),
          .i_raddr(lane_slot[j]),
          .o_rdata(link_rdata[k][j]),
          .i_we   (link_wr_r[k].valid),
          .i_waddr(link_wr_r[k].addr),
          .i_wdata(link_wr_r[k].link)
      );
    end
  end

  // Write each link a cycle after the append, from registers, and keep it one more cycle. A
  // pop reads the RAM a cycle before it uses the data, so a link written in the cycle of the
  // read or in the cycle of the use is taken from these registers instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        link_wr_r[k].valid  <= 1'b0;
        link_old_r[k].valid <= 1'b0;
      end
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        link_wr_r[k].valid <= link_valid[k];
        link_wr_r[k].addr  <= link_addr[k];
        link_wr_r[k].link  <= {i_comp_slot[k], comp_head[k]};
        link_old_r[k]      <= link_wr_r[k];
      end
    end
  end

  // Compare each lane's read with the two writes it can miss, in the cycle of the read, so
  // that the cycle that uses the link only selects
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newer_hit_r <= '0;
      older_hit_r <= '0;
    end else begin
      for (int j = 0; j < RELEASES; j++) begin
        newer_hit_r[j] <= link_valid[lane_plane[j]] && (link_addr[lane_plane[j]] == lane_slot[j]);
        older_hit_r[j] <= link_wr_r[lane_plane[j]].valid &&
                          (link_wr_r[lane_plane[j]].addr == lane_slot[j]);
      end
    end
  end

  // Look up the successors of the TLPs being popped
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      link_t link;
      link = link_rdata[pop_r[j].plane][j];
      if (newer_hit_r[j]) begin
        link = link_wr_r[pop_r[j].plane].link;
      end else if (older_hit_r[j]) begin
        link = link_old_r[pop_r[j].plane].link;
      end
      pop_next[j] = link.next;
      pop_head[j] = link.head;
      o_pick_slot[j] = lane_slot[j];
    end
  end

  // Report the releases in lane order, moving a lone release of lane 1 to output lane 0
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      pop_t pop;
      logic lane;
      lane = (j == 0) ? !pop_r[0].valid : 1'b1;
      pop  = pop_r[lane];
      if (j == 1 && !pop_r[0].valid) begin
        pop.valid = 1'b0;
      end
      o_rel_valid[j] = pop.valid;
      o_rel_lane[j] = lane;
      o_rel_slot[j] = pop.slot;
      o_rel_plane[j] = pop.plane;
      o_rel_meta[j] = '0;
      o_rel_meta[j].src = PORT_W'(pop.src);
      o_rel_meta[j].vc = pop.vc;
      o_rel_meta[j].cls = (pop.kind == KIND_W'(KIND_EARLY)) ? CLS_P : tlp_class_e'(pop.kind);
      o_rel_meta[j].seq = pop.seq;
      o_rel_meta[j].ncells = pop.ncells;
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
            logic  linked;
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
            append   = i_comp_valid[k] && i_comp_list[k][(s*NUM_VCS+v)*KINDS+kd];
            single   = (list_head_r[s][v][kd][k] == list_tail_r[s][v][kd][k]);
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

            // Link from the tail of any list that was not empty. A tail leaving alone this
            // cycle gets a link that is never read, which keeps the pops off the write path.
            if (append) begin
              list_tail_nxt[s][v][kd][k] = i_comp_slot[k];
              if (!list_valid_r[s][v][kd][k] || (pop && single)) begin
                list_valid_nxt[s][v][kd][k] = 1'b1;
                list_head_nxt[s][v][kd][k]  = i_comp_slot[k];
                head_nxt[s][v][kd][k]       = arriving;
              end
            end
            linked = append && list_valid_r[s][v][kd][k];
            link_valid[k] = link_valid[k] | linked;
            link_addr[k] = link_addr[k] | (list_tail_r[s][v][kd][k] & {SLOT_W{linked}});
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
            match_two[s][v][kd][k]   = (head_nxt[s][v][kd][k].seq == next + SEQ_W'(2));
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
            match_two_r[s][v][kd]   <= '0;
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
      match_two_r   <= match_two;
      moved_r       <= moved;
      offer_r       <= offer_nxt;
    end
  end

  // A stream whose committed TLP may leave this cycle is looked at one number further on, so
  // that its next TLP can be committed while the current one is released
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            at_next[s][v][kd][k]  = 1'b1;
            at_after[s][v][kd][k] = 1'b1;
            if (kd < NUM_CLASSES) begin
              at_next[s][v][kd][k] =
                  (match_now_r[s][v][kd][k] && (moved_r[s][v][kd] == 2'd0)) ||
                  (match_after_r[s][v][kd][k] && (moved_r[s][v][kd] == 2'd1));
              at_after[s][v][kd][k] =
                  (match_after_r[s][v][kd][k] && (moved_r[s][v][kd] == 2'd0)) ||
                  (match_two_r[s][v][kd][k] && (moved_r[s][v][kd] == 2'd1));
            end
          end
        end
      end
    end
  end

  // Find eligible list heads, as they stand and for the next commit
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          logic follows;
          logic covered;
          logic covered_after;
          follows = 1'b0;
          covered = 1'b0;
          covered_after = 1'b0;
          if (kd < NUM_CLASSES) begin
            follows = commit_r[v][kd].valid && (commit_r[v][kd].src == IDX_W'(s)) &&
                      (commit_r[v][kd].kind == KIND_W'(kd));
          end
          if (kd == int'(CLS_NP) || kd == int'(CLS_CPL)) begin
            covered = met_upto_r[s][v][kd] != class_seq_r[s][v][kd];
            covered_after = covered && (met_upto_r[s][v][kd] != class_seq_r[s][v][kd] + 1'b1);
          end
          for (int k = 0; k < NUM_PLANES; k++) begin
            logic ok;
            logic ok_next;
            logic exempt;
            logic held;
            exempt = head_r[s][v][kd][k].met || ((kd == int'(CLS_CPL)) && head_r[s][v][kd][k].ro);
            case (kd)
              int'(CLS_P): begin
                ok      = at_next[s][v][kd][k];
                ok_next = follows ? at_after[s][v][kd][k] : at_next[s][v][kd][k];
              end
              int'(CLS_NP), int'(CLS_CPL): begin
                ok = at_next[s][v][kd][k] && (exempt || covered);
                ok_next = follows ? (at_after[s][v][kd][k] && (exempt || covered_after)) : ok;
              end
              default: begin
                ok      = 1'b1;
                ok_next = 1'b1;
              end
            endcase

            // Leave out the committed early list, which may be popped this cycle
            held = (kd == KIND_EARLY) && commit_r[v][CLS_P].valid &&
                   (commit_r[v][CLS_P].src == IDX_W'(s)) &&
                   (commit_r[v][CLS_P].kind == KIND_W'(KIND_EARLY)) &&
                   (commit_r[v][CLS_P].plane == PLANE_IDX_W'(k));
            eligible[s][v][kd][k] = offer_r[s][v][kd][k] && ok;
            eligible_next[s][v][kd][k] = offer_r[s][v][kd][k] && ok_next && !held;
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
          .i_req      (eligible_next[s][v][KIND_EARLY]),
          .i_advance  (early_advance[s][v]),
          .o_grant    (),
          .o_grant_idx(early_plane[s][v]),
          .o_valid    (early_any[s][v])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end

  // Offer one candidate per stream, with its head fields
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          cand[s][v][c].valid = |eligible_next[s][v][c];
          cand[s][v][c].src   = IDX_W'(s);
          cand[s][v][c].kind  = KIND_W'(c);
          cand[s][v][c].plane = lowest_plane(eligible_next[s][v][c]);
          if (c == int'(CLS_P) && !cand[s][v][c].valid && early_any[s][v]) begin
            cand[s][v][c].valid = 1'b1;
            cand[s][v][c].kind  = KIND_W'(KIND_EARLY);
            cand[s][v][c].plane = early_plane[s][v];
          end
          cand_head[s][v][c] = head_r[s][v][cand[s][v][c].kind][cand[s][v][c].plane];
          cand_slot[s][v][c] = list_head_r[s][v][cand[s][v][c].kind][cand[s][v][c].plane];
          queue_req[v][c][s] = cand[s][v][c].valid;
        end
      end
    end
  end

  // Choose a source per output queue
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_queue_vc
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_queue_cls
      // Only the grant index is used
      /* verilator lint_off PINCONNECTEMPTY */
      ins_rr_arb #(
          .N(NUM_PORTS)
      ) u_queue_arb (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_req      (queue_req[v][c]),
          .i_advance  (queue_take[v][c]),
          .o_grant    (),
          .o_grant_idx(queue_src[v][c]),
          .o_valid    (queue_any[v][c])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end

  // Release committed TLPs whose queue has room for them. The room is taken a cycle old, less
  // the cells released since, which keeps the output queue's input off this path. Room only
  // grows apart from the cells handed over, so the old figure never overstates it.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        want[v*NUM_CLASSES+c] = commit_r[v][c].valid && !room_left_r[v][c][ROOM_W-1] &&
                                (room_left_r[v][c] >= ROOM_W'(commit_r[v][c].ncells));
      end
    end
  end

  // Form the room left after this cycle both with and without the release, then select
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [ROOM_W-1:0] kept;
        logic [ROOM_W-1:0] spent;
        kept            = ROOM_W'(i_tx_room[v][c]) - inflight_r[v][c];
        spent           = kept - ROOM_W'(commit_r[v][c].ncells);
        room_next[v][c] = release_q[v*NUM_CLASSES+c] ? spent : kept;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          room_left_r[v][c] <= '0;
        end
      end
    end else begin
      room_left_r <= room_next;
    end
  end

  // Release the commits of the queues that the two lanes read, where they have room. The
  // lanes were given their queues a cycle ahead, so that the RAM read addresses come from
  // registers and not from the release decision.
  always_comb begin
    int budget;
    budget = int'(i_copy_free);
    for (int j = 0; j < RELEASES; j++) begin
      if (pop_r[j].valid) begin
        budget = budget - 1;
      end
    end
    lane_sel[0] = lane_q_r[0] & want & {QUEUES{budget >= 1}};
    lane_sel[1] = lane_q_r[1] & want & {QUEUES{budget >= ((lane_sel[0] != '0) ? 2 : 1)}};
    release_q   = lane_sel[0] | lane_sel[1];

    // Gather each lane's TLP as an AND-OR over the queues, whose selects are exclusive
    rel_ptr_nxt = rel_ptr_r;
    for (int j = 0; j < RELEASES; j++) begin
      pop_nxt[j]    = '0;
      lane_slot[j]  = '0;
      lane_plane[j] = '0;
    end
    for (int q = 0; q < QUEUES; q++) begin
      logic [VC_W-1:0] v;
      logic [     1:0] c;
      pop_t            entry;
      v            = VC_W'(q / NUM_CLASSES);
      c            = 2'(q % NUM_CLASSES);
      entry.valid  = 1'b1;
      entry.src    = commit_r[v][c].src;
      entry.vc     = v;
      entry.kind   = commit_r[v][c].kind;
      entry.plane  = commit_r[v][c].plane;
      entry.slot   = commit_r[v][c].slot;
      entry.seq    = commit_r[v][c].seq;
      entry.ncells = commit_r[v][c].ncells;
      for (int j = 0; j < RELEASES; j++) begin
        pop_nxt[j] = pop_nxt[j] | (entry & {$bits(pop_t) {lane_sel[j][q]}});
        lane_slot[j] = lane_slot[j] | (commit_r[v][c].slot & {SLOT_W{lane_q_r[j][q]}});
        lane_plane[j] = lane_plane[j] | (commit_r[v][c].plane & {PLANE_IDX_W{lane_q_r[j][q]}});
      end
      if (lane_sel[1][q] && (lane_sel[0] == '0)) begin
        rel_ptr_nxt = (q == QUEUES - 1) ? '0 : Q_W'(q + 1);
      end
      if (lane_sel[0][q]) begin
        rel_ptr_nxt = (q == QUEUES - 1) ? '0 : Q_W'(q + 1);
      end
    end
  end

  // Find which lone releases have a successor that can be committed from its link. The
  // successor must be eligible as it stands, because it skips the eligibility stage: the next
  // number of its stream, and for NP and CPL with its barrier met or exempt.
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      pop_single[j] = list_head_r[pop_r[j].src][pop_r[j].vc][pop_r[j].kind][pop_r[j].plane] ==
                      list_tail_r[pop_r[j].src][pop_r[j].vc][pop_r[j].kind][pop_r[j].plane];
      case (pop_r[j].kind)
        KIND_W'(KIND_EARLY): pop_follows[j] = 1'b1;
        KIND_W'(CLS_P): pop_follows[j] = pop_head[j].seq == pop_r[j].seq + 1'b1;
        KIND_W'(CLS_NP):
        pop_follows[j] = (pop_head[j].seq == pop_r[j].seq + 1'b1) && pop_head[j].met;
        default:
        pop_follows[j] = (pop_head[j].seq == pop_r[j].seq + 1'b1) &&
                         (pop_head[j].met || pop_head[j].ro);
      endcase
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic lane;
        lane = chain_lane_r[v][c];
        chain_ok[v][c] = chain_r[v][c] && !pop_single[lane] && pop_follows[lane];
      end
    end
  end

  // Commit the next choice of a queue that is empty or releasing, and count room in flight. A
  // queue that releases with no other choice takes the successor of that TLP in the next cycle,
  // straight from its link, so that one list can release every second cycle.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic                   released;
        logic                   lane;
        logic [      IDX_W-1:0] src;
        logic [     KIND_W-1:0] kind;
        logic [PLANE_IDX_W-1:0] plane;
        src                  = queue_src[v][c];
        kind                 = cand[src][v][c].kind;
        plane                = cand[src][v][c].plane;
        released             = release_q[v*NUM_CLASSES+c];
        lane                 = chain_lane_r[v][c];
        queue_take[v][c]     = (!commit_r[v][c].valid || released) && queue_any[v][c] &&
                               !chain_ok[v][c];
        chain_nxt[v][c]      = released && !queue_any[v][c];
        chain_lane_nxt[v][c] = lane_sel[1][v*NUM_CLASSES+c];
        commit_nxt[v][c]     = commit_r[v][c];
        if (chain_ok[v][c]) begin
          commit_nxt[v][c].valid  = 1'b1;
          commit_nxt[v][c].src    = pop_r[lane].src;
          commit_nxt[v][c].kind   = pop_r[lane].kind;
          commit_nxt[v][c].plane  = pop_r[lane].plane;
          commit_nxt[v][c].slot   = pop_next[lane];
          commit_nxt[v][c].seq    = pop_head[lane].seq;
          commit_nxt[v][c].ncells = pop_head[lane].ncells;
        end else if (!commit_r[v][c].valid || released) begin
          commit_nxt[v][c].valid  = queue_any[v][c];
          commit_nxt[v][c].src    = src;
          commit_nxt[v][c].kind   = kind;
          commit_nxt[v][c].plane  = plane;
          commit_nxt[v][c].slot   = cand_slot[src][v][c];
          commit_nxt[v][c].seq    = cand_head[src][v][c].seq;
          commit_nxt[v][c].ncells = cand_head[src][v][c].ncells;
        end
        inflight_nxt[v][c] = inflight_r[v][c] - ROOM_W'(i_tx_sent[v][c]);
        if (released) begin
          inflight_nxt[v][c] = inflight_nxt[v][c] + ROOM_W'(commit_r[v][c].ncells);
        end
      end
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        early_advance[s][v] = queue_take[v][CLS_P] && (queue_src[v][CLS_P] == IDX_W'(s)) &&
                              (cand[s][v][CLS_P].kind == KIND_W'(KIND_EARLY));
      end
    end
  end

  // Give the lanes the first two queues from the pointer that will hold a commit with room. The
  // size of a new commit is known too late here, so a new commit counts if any room is left,
  // and a lane given a queue that turns out too full releases nothing for a cycle.
  always_comb begin
    logic [QUEUES-1:0] likely;
    logic [QUEUES-1:0] rotated;
    logic [QUEUES-1:0] first_rot;
    logic [QUEUES-1:0] second_rot;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic                keep;
        logic [NCELLS_W-1:0] need;
        keep = commit_r[v][c].valid && !release_q[v*NUM_CLASSES+c];
        need = keep ? commit_r[v][c].ncells : NCELLS_W'(1);
        likely[v*NUM_CLASSES+c] = (keep || queue_any[v][c] || chain_r[v][c]) &&
                                  !room_next[v][c][ROOM_W-1] && (room_next[v][c] >= ROOM_W'(need));
      end
    end

    // Rotate so that the pointer's queue is bit 0, then take the lowest two set bits
    rotated = '0;
    for (int o = 0; o < QUEUES; o++) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (((int'(rel_ptr_nxt) + o) % QUEUES) == q) begin
          rotated[o] = likely[q];
        end
      end
    end
    first_rot  = rotated & (~rotated + 1'b1);
    second_rot = (rotated & ~first_rot) & (~(rotated & ~first_rot) + 1'b1);
    for (int j = 0; j < RELEASES; j++) begin
      lane_q_nxt[j] = '0;
    end
    for (int o = 0; o < QUEUES; o++) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (((int'(rel_ptr_nxt) + o) % QUEUES) == q) begin
          lane_q_nxt[0][q] = first_rot[o];
          lane_q_nxt[1][q] = second_rot[o];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < RELEASES; j++) begin
        lane_q_r[j] <= '0;
      end
    end else begin
      lane_q_r <= lane_q_nxt;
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
        logic [      SEQ_W-1:0] ahead      [SKIP+1];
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
        // Add every possible step to the frontier alongside the window lookup, then select
        for (int j = 0; j <= SKIP; j++) begin
          ahead[j] = frontier_r[s][v] + SEQ_W'(j);
        end
        front_idle = ahead[0];
        front_rel  = ahead[1];
        for (int j = 1; j <= SKIP; j++) begin
          if (steps_idle == j) begin
            front_idle = ahead[j];
          end
          if (steps_rel == j) begin
            front_rel = ahead[j];
          end
        end

        in_order = release_q[v*NUM_CLASSES+int'(CLS_P)] && (commit_r[v][CLS_P].src == IDX_W'(s)) &&
                   (commit_r[v][CLS_P].kind == KIND_W'(CLS_P));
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
          stepped  = release_q[v*NUM_CLASSES+c] && (commit_r[v][c].src == IDX_W'(s));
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
          commit_r[v][c]     <= '0;
          inflight_r[v][c]   <= '0;
          chain_r[v][c]      <= 1'b0;
          chain_lane_r[v][c] <= 1'b0;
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
      chain_r      <= chain_nxt;
      chain_lane_r <= chain_lane_nxt;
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
