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

    // Slots of the TLPs chosen for release, a cycle ahead of the release, per plane
    output logic [SLOT_W-1:0] o_pick_slot[NUM_PLANES][RELEASES],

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
  localparam int ROOM_W = DEPTH_W + 2;
  localparam int QUEUES = NUM_VCS * NUM_CLASSES;
  localparam int Q_W = $clog2(QUEUES);

  typedef reseq_head_t head_t;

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

  // Lists of complete TLPs per source, VC, kind and plane
  logic     [ NUM_PLANES-1:0] list_valid_nxt[ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic     [     SLOT_W-1:0] list_head_r   [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  head_t                      head_r        [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  head_t                      head_nxt      [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  // Only the next state of the valid bits is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [ NUM_PLANES-1:0] list_valid_r  [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  /* verilator lint_on UNUSEDSIGNAL */

  // Posted frontier and class order
  logic     [      SEQ_W-1:0] frontier_r    [ NUM_PORTS] [    NUM_VCS];
  logic     [      SEQ_W-1:0] class_seq_r   [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic                       covered_r     [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic                       after_r       [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic                       step_posted   [ NUM_PORTS] [    NUM_VCS];
  logic                       step_class    [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [   RELEASES-1:0] early_pop;
  logic     [      IDX_W-1:0] pop_src       [  RELEASES];
  logic     [       VC_W-1:0] pop_vc        [  RELEASES];
  logic     [     KIND_W-1:0] pop_kind      [  RELEASES];
  logic     [PLANE_IDX_W-1:0] pop_plane     [  RELEASES];
  logic     [      SEQ_W-1:0] pop_seq       [  RELEASES];
  logic     [   RELEASES-1:0] pop_valid;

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
  logic     [     SLOT_W-1:0] lane_slot_nxt [  RELEASES];
  logic     [PLANE_IDX_W-1:0] lane_plane_nxt[  RELEASES];
  logic     [     SLOT_W-1:0] read_addr_r   [NUM_PLANES] [   RELEASES];
  logic     [     SLOT_W-1:0] read_addr_nxt [NUM_PLANES] [   RELEASES];
  logic     [        Q_W-1:0] rel_ptr_r;
  logic     [        Q_W-1:0] rel_ptr_nxt;
  pop_t                       pop_r         [  RELEASES];
  pop_t                       pop_nxt       [  RELEASES];

  // Arrivals
  head_t                      comp_head     [NUM_PLANES];

  // Pops
  logic     [     SLOT_W-1:0] pop_next      [  RELEASES];
  head_t                      pop_head      [  RELEASES];
  logic     [   RELEASES-1:0] pop_single;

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

  // Eligibility inputs
  logic     [            1:0] moved         [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic     [   RELEASES-1:0] next_pop_valid;
  logic     [      IDX_W-1:0] next_pop_src  [  RELEASES];
  logic     [       VC_W-1:0] next_pop_vc   [  RELEASES];
  logic     [     KIND_W-1:0] next_pop_kind [  RELEASES];
  logic     [PLANE_IDX_W-1:0] next_pop_plane[  RELEASES];
  logic     [      IDX_W-1:0] commit_src    [   NUM_VCS] [NUM_CLASSES];
  logic     [     KIND_W-1:0] commit_kind   [   NUM_VCS] [NUM_CLASSES];
  logic     [PLANE_IDX_W-1:0] commit_plane  [   NUM_VCS] [NUM_CLASSES];

  logic     [     QUEUES-1:0] release_q;

  // Successor of a lone release, released straight from its link
  logic     [   RELEASES-1:0] chain_arm_r;
  logic     [   RELEASES-1:0] chain_arm_nxt;
  logic     [   RELEASES-1:0] chain_ok;
  logic     [   RELEASES-1:0] chain_go;
  logic     [   RELEASES-1:0] chain_lane;
  logic     [   RELEASES-1:0] chain_placed;
  logic     [   RELEASES-1:0] lane_chain;
  logic                       lane_from    [  RELEASES];
  logic     [     QUEUES-1:0] chain_q;
  logic     [     QUEUES-1:0] rel_any;
  logic     [   NCELLS_W-1:0] rel_ncells   [   NUM_VCS] [NUM_CLASSES];
  logic                       commit_good  [   NUM_VCS] [NUM_CLASSES];
  logic     [     SLOT_W-1:0] read_addr    [NUM_PLANES] [   RELEASES];
  logic     [     SLOT_W-1:0] read_slot    [  RELEASES];
  logic     [PLANE_IDX_W-1:0] read_plane   [  RELEASES];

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
      meta                = i_comp_meta[k];
      comp_head[k].seq     = meta.seq;
      comp_head[k].barrier = meta.barrier;
      comp_head[k].ro      = meta.ro;
      comp_head[k].ncells  = meta.ncells;
      comp_head[k].met     = i_comp_met[k];
    end
  end

  // Split the pops into fields
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      pop_valid[j]   = pop_r[j].valid;
      pop_src[j]     = pop_r[j].src;
      pop_vc[j]      = pop_r[j].vc;
      pop_kind[j]    = pop_r[j].kind;
      pop_plane[j]   = pop_r[j].plane;
      pop_seq[j]     = pop_r[j].seq;
      early_pop[j]   = pop_r[j].valid && (pop_r[j].kind == KIND_W'(KIND_EARLY));
    end
  end

  ins_reseq_lists #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES),
      .RELEASES  (RELEASES),
      .SLOTS     (SLOTS)
  ) u_lists (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_comp_valid(i_comp_valid),
      .i_comp_slot (i_comp_slot),
      .i_comp_head (comp_head),
      .i_comp_list (i_comp_list),
      .i_read_addr (read_addr),
      .i_read_slot (read_slot),
      .i_read_plane(read_plane),
      .i_pop_valid (pop_valid),
      .i_pop_src   (pop_src),
      .i_pop_vc    (pop_vc),
      .i_pop_kind  (pop_kind),
      .i_pop_plane (pop_plane),
      .i_frontier  (frontier_r),
      .o_valid     (list_valid_r),
      .o_valid_nxt (list_valid_nxt),
      .o_head_slot (list_head_r),
      .o_head      (head_r),
      .o_head_nxt  (head_nxt),
      .o_pop_next  (pop_next),
      .o_pop_head  (pop_head),
      .o_pop_single(pop_single)
  );

  // Step the next numbers of the streams that release in order, from a commit or a chain
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        step_posted[s][v] = release_q[v*NUM_CLASSES+int'(CLS_P)] &&
                            (commit_r[v][CLS_P].src == IDX_W'(s)) &&
                            (commit_r[v][CLS_P].kind == KIND_W'(CLS_P));
        step_class[s][v][CLS_P] = 1'b0;
        for (int c = 1; c < NUM_CLASSES; c++) begin
          step_class[s][v][c] = release_q[v*NUM_CLASSES+c] && (commit_r[v][c].src == IDX_W'(s));
        end
        for (int i = 0; i < RELEASES; i++) begin
          if (chain_go[i] && (pop_r[i].src == IDX_W'(s)) && (pop_r[i].vc == VC_W'(v))) begin
            if (pop_r[i].kind == KIND_W'(CLS_P)) begin
              step_posted[s][v] = 1'b1;
            end
            for (int c = 1; c < NUM_CLASSES; c++) begin
              if (pop_r[i].kind == KIND_W'(c)) begin
                step_class[s][v][c] = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  ins_reseq_front #(
      .NUM_PORTS(NUM_PORTS),
      .RELEASES (RELEASES)
  ) u_front (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_step_posted(step_posted),
      .i_step_class (step_class),
      .i_early_valid(early_pop),
      .i_early_src  (pop_src),
      .i_early_vc   (pop_vc),
      .i_early_seq  (pop_seq),
      .i_next_grant (i_next_grant),
      .o_frontier   (frontier_r),
      .o_class_seq  (class_seq_r),
      .o_covered    (covered_r),
      .o_covered_after(after_r),
      .o_moved      (moved),
      .o_next_seq   (o_next_seq)
  );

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

  // Pops decided this cycle, split into fields
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      next_pop_valid[j] = pop_nxt[j].valid;
      next_pop_src[j]   = pop_nxt[j].src;
      next_pop_vc[j]    = pop_nxt[j].vc;
      next_pop_kind[j]  = pop_nxt[j].kind;
      next_pop_plane[j] = pop_nxt[j].plane;
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        commit_src[v][c]   = commit_r[v][c].src;
        commit_kind[v][c]  = commit_r[v][c].kind;
        commit_plane[v][c] = commit_r[v][c].plane;
      end
    end
  end

  ins_reseq_elig #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES),
      .RELEASES  (RELEASES)
  ) u_elig (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid_nxt    (list_valid_nxt),
      .i_head         (head_r),
      .i_head_nxt     (head_nxt),
      .i_pop_valid    (next_pop_valid),
      .i_pop_src      (next_pop_src),
      .i_pop_vc       (next_pop_vc),
      .i_pop_kind     (next_pop_kind),
      .i_pop_plane    (next_pop_plane),
      .i_frontier     (frontier_r),
      .i_class_seq    (class_seq_r),
      .i_moved        (moved),
      .i_covered      (covered_r),
      .i_covered_after(after_r),
      .i_commit_good  (commit_good),
      .i_commit_src   (commit_src),
      .i_commit_kind  (commit_kind),
      .i_commit_plane (commit_plane),
      .o_eligible     (eligible),
      .o_eligible_next(eligible_next)
  );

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

  // Release committed TLPs whose queue has room. The room is taken a cycle old, less the cells
  // released since, which keeps the output queue's input off this path. Room only grows apart
  // from the cells handed over, so the old figure never overstates it.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        commit_good[v][c] = commit_r[v][c].valid;
        want[v*NUM_CLASSES+c] = commit_good[v][c] && !room_left_r[v][c][ROOM_W-1] &&
                                (room_left_r[v][c] >= ROOM_W'(commit_r[v][c].ncells));
      end
    end
  end

  // Check the successor of each lone release of the last cycle, read from its link. It goes
  // out in this cycle if it is its stream's next number, its barrier is met and its queue has
  // room. The queue holds no commit then, because a chain is armed only where the queue had no
  // other choice.
  always_comb begin
    for (int i = 0; i < RELEASES; i++) begin
      logic [IDX_W-1:0] src;
      logic [ VC_W-1:0] vc;
      logic [      1:0] cls;
      logic             next_seq;
      logic             barrier_met;
      logic             room_ok;
      logic [SEQ_W-1:0] diff;
      src = pop_r[i].src;
      vc = pop_r[i].vc;
      cls = (pop_r[i].kind == KIND_W'(KIND_EARLY)) ? 2'(CLS_P) : 2'(pop_r[i].kind);
      diff = frontier_r[src][vc] - pop_head[i].barrier;
      next_seq = (pop_r[i].kind == KIND_W'(KIND_EARLY)) ||
                 (pop_head[i].seq == pop_r[i].seq + 1'b1);
      case (pop_r[i].kind)
        KIND_W'(CLS_NP):
        barrier_met = pop_head[i].met || covered_r[src][vc][CLS_NP] || !diff[SEQ_W-1];
        KIND_W'(CLS_CPL):
        barrier_met = pop_head[i].met || pop_head[i].ro || covered_r[src][vc][CLS_CPL] ||
                      !diff[SEQ_W-1];
        default: barrier_met = 1'b1;
      endcase
      room_ok = !room_left_r[vc][cls][ROOM_W-1] &&
                (room_left_r[vc][cls] >= ROOM_W'(pop_head[i].ncells));
      chain_ok[i] = pop_r[i].valid && chain_arm_r[i] && !pop_single[i] && next_seq &&
                    barrier_met && room_ok;
    end
  end

  // Release the commits of the queues that the two lanes read, where they have room. The
  // lanes were given their queues a cycle ahead, so that the RAM read addresses come from
  // registers and not from the release decision. A chain takes a lane that releases no commit.
  always_comb begin
    int                  budget;
    logic [RELEASES-1:0] free;
    budget = int'(i_copy_free);
    for (int j = 0; j < RELEASES; j++) begin
      if (pop_r[j].valid) begin
        budget = budget - 1;
      end
    end
    lane_sel[0] = lane_q_r[0] & want & {QUEUES{budget >= 1}};
    lane_sel[1] = lane_q_r[1] & want & {QUEUES{budget >= ((lane_sel[0] != '0) ? 2 : 1)}};
    release_q   = lane_sel[0] | lane_sel[1];
    for (int j = 0; j < RELEASES; j++) begin
      free[j] = (lane_sel[j] == '0);
      if (!free[j]) begin
        budget = budget - 1;
      end
    end

    // Place the armed chains on free lanes, chain 0 first. The place does not wait for the
    // check, so that the read address comes straight from the link.
    chain_placed[0] = pop_r[0].valid && chain_arm_r[0] && (free != '0);
    chain_lane[0]   = !free[0];
    chain_placed[1] = pop_r[1].valid && chain_arm_r[1] &&
                      (chain_placed[0] ? (free == '1) : (free != '0));
    chain_lane[1]   = chain_placed[0] ? !chain_lane[0] : !free[0];
    chain_go[0]     = chain_placed[0] && chain_ok[0] && (budget >= 1);
    chain_go[1]     = chain_placed[1] && chain_ok[1] && (budget >= (chain_go[0] ? 2 : 1));
    for (int j = 0; j < RELEASES; j++) begin
      lane_chain[j] = 1'b0;
      lane_from[j]  = 1'b0;
      for (int i = 0; i < RELEASES; i++) begin
        if (chain_placed[i] && (chain_lane[i] == 1'(j))) begin
          lane_chain[j] = 1'b1;
          lane_from[j]  = 1'(i);
        end
      end
    end

    // Gather each lane's TLP as an AND-OR over the queues, whose selects are exclusive
    rel_ptr_nxt = rel_ptr_r;
    for (int j = 0; j < RELEASES; j++) begin
      pop_nxt[j] = '0;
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
      end
      if (lane_sel[1][q] && (lane_sel[0] == '0)) begin
        rel_ptr_nxt = (q == QUEUES - 1) ? '0 : Q_W'(q + 1);
      end
      if (lane_sel[0][q]) begin
        rel_ptr_nxt = (q == QUEUES - 1) ? '0 : Q_W'(q + 1);
      end
    end

    // Add the chains, on lanes that no commit uses
    chain_q = '0;
    for (int i = 0; i < RELEASES; i++) begin
      pop_t            entry;
      logic [Q_W-1:0] q;
      entry        = pop_r[i];
      entry.slot   = pop_next[i];
      entry.seq    = pop_head[i].seq;
      entry.ncells = pop_head[i].ncells;
      q = Q_W'(int'(pop_r[i].vc) * NUM_CLASSES +
          ((pop_r[i].kind == KIND_W'(KIND_EARLY)) ? int'(CLS_P) : int'(pop_r[i].kind)));
      if (chain_go[i]) begin
        pop_nxt[chain_lane[i]] = entry;
        chain_q[q] = 1'b1;
      end
    end
    rel_any = release_q | chain_q;
  end

  // Present a chain's successor to the RAM copies of its lane whether or not its check
  // passes, so that the read of its link and descriptor starts in this cycle
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      read_slot[j]  = lane_slot[j];
      read_plane[j] = lane_plane[j];
      for (int k = 0; k < NUM_PLANES; k++) begin
        read_addr[k][j] = read_addr_r[k][j];
      end
      if (lane_chain[j]) begin
        read_slot[j]  = pop_next[lane_from[j]];
        read_plane[j] = pop_r[lane_from[j]].plane;
        for (int k = 0; k < NUM_PLANES; k++) begin
          read_addr[k][j] = (pop_r[lane_from[j]].plane == PLANE_IDX_W'(k)) ?
              pop_next[lane_from[j]] : '0;
        end
      end
    end
  end

  // Form the room left after this cycle both with and without a release, then select
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [ROOM_W-1:0] kept;
        logic [ROOM_W-1:0] spent;
        rel_ncells[v][c] = commit_r[v][c].ncells;
        for (int i = 0; i < RELEASES; i++) begin
          if (chain_go[i] && (pop_r[i].vc == VC_W'(v)) &&
              ((pop_r[i].kind == KIND_W'(c)) ||
               ((c == int'(CLS_P)) && (pop_r[i].kind == KIND_W'(KIND_EARLY))))) begin
            rel_ncells[v][c] = pop_head[i].ncells;
          end
        end
        kept            = ROOM_W'(i_tx_room[v][c]) - inflight_r[v][c];
        spent           = kept - ROOM_W'(rel_ncells[v][c]);
        room_next[v][c] = rel_any[v*NUM_CLASSES+c] ? spent : kept;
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

  // Commit the next choice of a queue that is empty or releasing, and count room in flight. A
  // release whose queue takes no new commit arms a chain, which offers the successor of that
  // TLP in the next cycle straight from its link, so that one list can release every cycle.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic                   released;
        logic [      IDX_W-1:0] src;
        logic [     KIND_W-1:0] kind;
        logic [PLANE_IDX_W-1:0] plane;
        src              = queue_src[v][c];
        kind             = cand[src][v][c].kind;
        plane            = cand[src][v][c].plane;
        released         = rel_any[v*NUM_CLASSES+c];
        queue_take[v][c] = (!commit_good[v][c] || released) && queue_any[v][c];
        commit_nxt[v][c] = commit_r[v][c];
        if (!commit_good[v][c] || released) begin
          commit_nxt[v][c].valid  = queue_any[v][c];
          commit_nxt[v][c].src    = src;
          commit_nxt[v][c].kind   = kind;
          commit_nxt[v][c].plane  = plane;
          commit_nxt[v][c].slot   = cand_slot[src][v][c];
          commit_nxt[v][c].seq    = cand_head[src][v][c].seq;
          commit_nxt[v][c].ncells = cand_head[src][v][c].ncells;
        end

        // Prepare the count for every number of cells handed over, which comes late
        inflight_nxt[v][c] = '0;
        for (int n = 0; n < 2 ** SENT_W; n++) begin
          logic [ROOM_W-1:0] less_idle;
          logic [ROOM_W-1:0] less_rel;
          less_idle = inflight_r[v][c] - ROOM_W'(n);
          less_rel  = inflight_r[v][c] + ROOM_W'(rel_ncells[v][c]) - ROOM_W'(n);
          if (i_tx_sent[v][c] == SENT_W'(n)) begin
            inflight_nxt[v][c] = released ? less_rel : less_idle;
          end
        end
      end
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        early_advance[s][v] = queue_take[v][CLS_P] && (queue_src[v][CLS_P] == IDX_W'(s)) &&
                              (cand[s][v][CLS_P].kind == KIND_W'(KIND_EARLY));
      end
    end

    // Arm a chain behind every release whose queue takes no new commit
    for (int j = 0; j < RELEASES; j++) begin
      logic [1:0] cls;
      cls = (pop_nxt[j].kind == KIND_W'(KIND_EARLY)) ? 2'(CLS_P) : 2'(pop_nxt[j].kind);
      chain_arm_nxt[j] = pop_nxt[j].valid && !queue_any[pop_nxt[j].vc][cls];
    end
  end

  // Give the lanes the first two queues from the pointer that will hold a commit with room. The
  // size of a new commit is known too late here, so a new commit counts if any room is left,
  // and a lane given a queue that turns out too full is left to a chain.
  always_comb begin
    logic [QUEUES-1:0] likely;
    logic [QUEUES-1:0] rotated;
    logic [QUEUES-1:0] first_rot;
    logic [QUEUES-1:0] second_rot;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic                keep;
        logic [NCELLS_W-1:0] need;
        keep = commit_good[v][c] && !release_q[v*NUM_CLASSES+c];
        need = keep ? commit_r[v][c].ncells : NCELLS_W'(1);
        likely[v*NUM_CLASSES+c] = (keep || queue_any[v][c]) &&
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

  // Register each lane's read address from the next commits. Every RAM copy gets its own
  // address, held at zero unless its plane is read, to split the load of the address over
  // the copies.
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      lane_slot_nxt[j]  = '0;
      lane_plane_nxt[j] = '0;
      for (int k = 0; k < NUM_PLANES; k++) begin
        read_addr_nxt[k][j] = '0;
      end
      for (int q = 0; q < QUEUES; q++) begin
        // Only the slot and plane are used
        /* verilator lint_off UNUSEDSIGNAL */
        commit_t next;
        /* verilator lint_on UNUSEDSIGNAL */
        next = commit_nxt[q/NUM_CLASSES][q%NUM_CLASSES];
        lane_slot_nxt[j] = lane_slot_nxt[j] | (next.slot & {SLOT_W{lane_q_nxt[j][q]}});
        lane_plane_nxt[j] = lane_plane_nxt[j] | (next.plane & {PLANE_IDX_W{lane_q_nxt[j][q]}});
        for (int k = 0; k < NUM_PLANES; k++) begin
          read_addr_nxt[k][j] = read_addr_nxt[k][j] |
              (next.slot & {SLOT_W{lane_q_nxt[j][q] && (next.plane == PLANE_IDX_W'(k))}});
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < RELEASES; j++) begin
        lane_slot[j]  <= '0;
        lane_plane[j] <= '0;
        for (int k = 0; k < NUM_PLANES; k++) begin
          read_addr_r[k][j] <= '0;
        end
      end
    end else begin
      for (int j = 0; j < RELEASES; j++) begin
        lane_slot[j]  <= lane_slot_nxt[j];
        lane_plane[j] <= lane_plane_nxt[j];
        for (int k = 0; k < NUM_PLANES; k++) begin
          read_addr_r[k][j] <= read_addr_nxt[k][j];
        end
      end
    end
  end

  assign o_pick_slot = read_addr;

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_ptr_r   <= '0;
      chain_arm_r <= '0;
      for (int j = 0; j < RELEASES; j++) begin
        pop_r[j] <= '0;
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          commit_r[v][c]     <= '0;
          inflight_r[v][c]   <= '0;
        end
      end
    end else begin
      rel_ptr_r    <= rel_ptr_nxt;
      pop_r        <= pop_nxt;
      commit_r     <= commit_nxt;
      inflight_r   <= inflight_nxt;
      chain_arm_r  <= chain_arm_nxt;
    end
  end

`ifndef SYNTHESIS
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk_vc
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_chk_cls
      a_room_kept :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        inflight_r[v][c] <= ROOM_W'(TXQ_CELLS + MAX_TLP_CELLS));
      a_commit_stays_eligible :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        commit_good[v][c] |->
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(release_q) + $countones(chain_go) <= RELEASES);
  a_one_release_per_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_q & chain_q) == '0);
  for (genvar i = 0; i < RELEASES; i++) begin : g_chk_chain
    a_chain_on_empty_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_go[i] |-> !commit_r[pop_r[i].vc][(pop_r[i].kind == KIND_W'(KIND_EARLY)) ?
          int'(CLS_P) : int'(pop_r[i].kind)].valid);
  end
`endif

endmodule
