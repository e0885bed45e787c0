// Release order and arbitration
module ins_reseq_order
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS   = MAX_PORTS,
    parameter  int NUM_PLANES  = MAX_PLANES,
    parameter  int RELEASES    = 2,
    parameter  int COPY_DEPTH  = 8,
    parameter  int SLOTS       = RESEQ_CELLS,
    parameter  int BANKS       = 8,
    parameter  int DESC_W      = 81,
    localparam int SLOT_W      = $clog2(SLOTS),
    localparam int PLANE_IDX_W = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1,
    localparam int SENT_W      = $clog2(CELLS_PER_BEAT + 1),
    localparam int COPY_CNT_W  = $clog2(COPY_DEPTH + 1),
    localparam int LIST_IDX_W  = $clog2(NUM_PORTS) + VC_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // List of the TLP that each plane may complete next cycle
    input logic [LIST_IDX_W-1:0] i_offer_list[NUM_PLANES],

    // Complete TLPs, at most one per plane
    input logic       [NUM_PLANES-1:0] i_comp_valid,
    input logic       [    SLOT_W-1:0] i_comp_slot [NUM_PLANES],
    input cell_meta_t                  i_comp_meta [NUM_PLANES],
    input logic       [NUM_PLANES-1:0] i_comp_met,
    input logic       [    DESC_W-1:0] i_comp_desc [NUM_PLANES],

    // Planes whose next TLP must not complete yet
    output logic [NUM_PLANES-1:0] o_plane_hold,

    // Output queue room and cells handed over
    input logic [DEPTH_W-1:0] i_tx_room[NUM_VCS][NUM_CLASSES],
    input logic [ SENT_W-1:0] i_tx_sent[NUM_VCS][NUM_CLASSES],

    // Free entries of the copy queue
    input logic [COPY_CNT_W-1:0] i_copy_free,

    // Released TLPs, with their descriptors
    output logic       [RELEASES-1:0] o_rel_valid,
    output logic       [  SLOT_W-1:0] o_rel_slot [RELEASES],
    output cell_meta_t                o_rel_meta [RELEASES],
    output logic       [  DESC_W-1:0] o_rel_desc [RELEASES],

    // Next sequence number to grant per stream
    input logic [SEQ_W-1:0] i_next_grant[NUM_PORTS][NUM_VCS][NUM_CLASSES],

    // Next sequence number to release per stream, the frontier for posted
    output logic [SEQ_W-1:0] o_next_seq[NUM_PORTS][NUM_VCS][NUM_CLASSES]
);

  localparam int KINDS = 4;
  localparam int KIND_W = 2;
  localparam int KIND_EARLY = 3;
  localparam int IDX_W = $clog2(NUM_PORTS);
  localparam int SEQ_LOW_W = 6;
  localparam int BAR_LOW_W = 8;

  // Head fields that the release decision compares
  typedef struct packed {
    logic [SEQ_LOW_W-1:0] seq;
    logic [BAR_LOW_W-1:0] barrier;
    logic                 ro;
    logic                 met;
    logic [NCELLS_W-1:0]  ncells;
  } head_t;

  localparam int HEAD_W = $bits(head_t);
  localparam int LINK_W = 1 + SLOT_W + HEAD_W;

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
    logic [SEQ_LOW_W-1:0]   seq;
    logic [NCELLS_W-1:0]    ncells;
    logic                   ro;
  } commit_t;

  // Lists of complete TLPs per source, VC, kind and plane
  logic    [ NUM_PLANES-1:0] list_valid_nxt [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic    [     SLOT_W-1:0] list_head_r    [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  logic    [     HEAD_W-1:0] head_word      [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  logic    [     HEAD_W-1:0] head_nxt_word  [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  head_t                     head_r         [ NUM_PORTS] [    NUM_VCS] [      KINDS] [NUM_PLANES];
  // Only the next state of the valid bits is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ NUM_PLANES-1:0] list_valid_r   [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  /* verilator lint_on UNUSEDSIGNAL */

  // Posted frontier and class order
  logic    [      SEQ_W-1:0] frontier_r     [ NUM_PORTS] [    NUM_VCS];
  logic    [      SEQ_W-1:0] class_seq_r    [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic                      covered_r      [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic                      after_r        [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic    [            1:0] moved          [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic                      step_posted    [ NUM_PORTS] [    NUM_VCS];
  logic                      step_class     [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];

  // Commits and their fields
  commit_t                   commit_r       [   NUM_VCS] [NUM_CLASSES];
  commit_t                   commit_nxt     [   NUM_VCS] [NUM_CLASSES];
  logic                      commit_good    [   NUM_VCS] [NUM_CLASSES];
  logic    [      IDX_W-1:0] commit_src     [   NUM_VCS] [NUM_CLASSES];
  logic    [     KIND_W-1:0] commit_kind    [   NUM_VCS] [NUM_CLASSES];
  logic    [PLANE_IDX_W-1:0] commit_plane   [   NUM_VCS] [NUM_CLASSES];
  logic    [     SLOT_W-1:0] commit_slot    [   NUM_VCS] [NUM_CLASSES];
  logic    [      SEQ_W-1:0] commit_seq     [   NUM_VCS] [NUM_CLASSES];
  logic    [   NCELLS_W-1:0] commit_ncells  [   NUM_VCS] [NUM_CLASSES];
  logic                      commit_ro      [   NUM_VCS] [NUM_CLASSES];
  logic    [     SLOT_W-1:0] next_slot      [   NUM_VCS] [NUM_CLASSES];
  logic                      next_good      [   NUM_VCS] [NUM_CLASSES];
  logic    [      IDX_W-1:0] next_src       [   NUM_VCS] [NUM_CLASSES];
  logic    [     KIND_W-1:0] next_kind      [   NUM_VCS] [NUM_CLASSES];
  logic    [PLANE_IDX_W-1:0] next_plane     [   NUM_VCS] [NUM_CLASSES];

  // Releases per queue and per lane
  logic                      commit_out     [   NUM_VCS] [NUM_CLASSES];
  logic    [   RELEASES-1:0] next_pop_valid;
  logic    [      IDX_W-1:0] next_pop_src   [  RELEASES];
  logic    [       VC_W-1:0] next_pop_vc    [  RELEASES];
  logic    [     KIND_W-1:0] next_pop_kind  [  RELEASES];
  logic    [PLANE_IDX_W-1:0] next_pop_plane [  RELEASES];
  logic    [   RELEASES-1:0] pop_valid;
  logic    [      IDX_W-1:0] pop_src        [  RELEASES];
  logic    [       VC_W-1:0] pop_vc         [  RELEASES];
  logic    [     KIND_W-1:0] pop_kind       [  RELEASES];
  logic    [PLANE_IDX_W-1:0] pop_plane      [  RELEASES];
  logic    [     SLOT_W-1:0] pop_slot       [  RELEASES];
  logic    [      SEQ_W-1:0] pop_seq        [  RELEASES];
  logic    [   NCELLS_W-1:0] pop_ncells     [  RELEASES];
  logic                      pop_ro         [  RELEASES];
  logic                      pop_chained    [  RELEASES];
  logic    [   RELEASES-1:0] chain_go;
  logic    [   RELEASES-1:0] early_pop;

  // Slot table reads and the links they return
  logic    [   RELEASES-1:0] read_valid;
  logic    [     SLOT_W-1:0] read_slot      [  RELEASES];
  logic                      read_first;
  logic    [     DESC_W-1:0] read_desc      [  RELEASES];
  logic    [     LINK_W-1:0] read_link      [  RELEASES];
  logic    [ NUM_PLANES-1:0] link_valid;
  logic    [     SLOT_W-1:0] link_slot      [NUM_PLANES];
  logic    [     LINK_W-1:0] link_data      [NUM_PLANES];
  logic    [     SLOT_W-1:0] pop_next       [  RELEASES];
  logic    [     HEAD_W-1:0] pop_head       [  RELEASES];
  logic    [   RELEASES-1:0] pop_single;

  // Arrivals
  head_t                     comp_head      [NUM_PLANES];
  logic    [     HEAD_W-1:0] comp_word      [NUM_PLANES];

  // Eligibility and candidates
  logic    [ NUM_PLANES-1:0] eligible       [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  logic    [ NUM_PLANES-1:0] eligible_next  [ NUM_PORTS] [    NUM_VCS] [      KINDS];
  head_t                     cand_head      [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic    [     SLOT_W-1:0] cand_slot      [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic                      early_any      [ NUM_PORTS] [    NUM_VCS];
  logic    [PLANE_IDX_W-1:0] early_plane    [ NUM_PORTS] [    NUM_VCS];
  logic                      early_advance  [ NUM_PORTS] [    NUM_VCS];
  pick_t                     cand           [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic    [  NUM_PORTS-1:0] queue_req      [   NUM_VCS] [NUM_CLASSES];
  logic    [      IDX_W-1:0] queue_src      [   NUM_VCS] [NUM_CLASSES];
  logic                      queue_any      [   NUM_VCS] [NUM_CLASSES];
  logic                      queue_take     [   NUM_VCS] [NUM_CLASSES];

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
      meta                 = i_comp_meta[k];
      comp_head[k].seq     = meta.seq[SEQ_LOW_W-1:0];
      comp_head[k].barrier = meta.barrier[BAR_LOW_W-1:0];
      comp_head[k].ro      = meta.ro;
      comp_head[k].ncells  = meta.ncells;
      comp_head[k].met     = i_comp_met[k];
      comp_word[k]         = comp_head[k];
    end
  end

  // Mark early releases for the posted window
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      early_pop[j] = pop_valid[j] && ((pop_kind[j] == KIND_W'(KIND_EARLY)) ||
                                      ((pop_kind[j] == KIND_W'(CLS_P)) && pop_chained[j]));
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
      .i_offer_list(i_offer_list),
      .i_comp_valid(i_comp_valid),
      .i_comp_slot (i_comp_slot),
      .i_comp_head (comp_word),
      .i_pop_link  (read_link),
      .i_pop_valid (pop_valid),
      .i_pop_src   (pop_src),
      .i_pop_vc    (pop_vc),
      .i_pop_kind  (pop_kind),
      .i_pop_plane (pop_plane),
      .i_frontier  (frontier_r),
      .o_valid     (list_valid_r),
      .o_valid_nxt (list_valid_nxt),
      .o_head_slot (list_head_r),
      .o_head      (head_word),
      .o_head_nxt  (head_nxt_word),
      .o_pop_next  (pop_next),
      .o_pop_head  (pop_head),
      .o_pop_single(pop_single),
      .o_link_valid(link_valid),
      .o_link_slot (link_slot),
      .o_link_data (link_data)
  );

  ins_reseq_table #(
      .NUM_PLANES(NUM_PLANES),
      .RELEASES  (RELEASES),
      .SLOTS     (SLOTS),
      .BANKS     (BANKS),
      .DESC_W    (DESC_W),
      .LINK_W    (LINK_W)
  ) u_table (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_desc_valid(i_comp_valid),
      .i_desc_slot (i_comp_slot),
      .i_desc_data (i_comp_desc),
      .i_link_valid(link_valid),
      .i_link_slot (link_slot),
      .i_link_data (link_data),
      .i_pop_valid (pop_valid),
      .i_pop_slot  (pop_slot),
      .i_read_valid(read_valid),
      .i_read_slot (read_slot),
      .i_read_first(read_first),
      .o_read_desc (read_desc),
      .o_read_link (read_link),
      .o_plane_hold(o_plane_hold)
  );

  // Step the next numbers of the streams that release in order. A chain comes late in the
  // cycle, so only its enable meets the stream decode here, and a posted TLP released by a
  // chain is marked in the window like an early release, which the frontier steps over.
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        step_posted[s][v] = commit_out[v][CLS_P] && (commit_src[v][CLS_P] == IDX_W'(s)) &&
                            (commit_kind[v][CLS_P] == KIND_W'(CLS_P));
        step_class[s][v][CLS_P] = 1'b0;
        for (int c = 1; c < NUM_CLASSES; c++) begin
          step_class[s][v][c] = commit_out[v][c] && (commit_src[v][c] == IDX_W'(s));
          for (int i = 0; i < RELEASES; i++) begin
            if (chain_go[i] && (pop_src[i] == IDX_W'(s)) && (pop_vc[i] == VC_W'(v)) &&
                (pop_kind[i] == KIND_W'(c))) begin
              step_class[s][v][c] = 1'b1;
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
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_step_posted  (step_posted),
      .i_step_class   (step_class),
      .i_early_valid  (early_pop),
      .i_early_src    (pop_src),
      .i_early_vc     (pop_vc),
      .i_early_seq    (pop_seq),
      .i_next_grant   (i_next_grant),
      .o_frontier     (frontier_r),
      .o_class_seq    (class_seq_r),
      .o_covered      (covered_r),
      .o_covered_after(after_r),
      .o_moved        (moved),
      .o_next_seq     (o_next_seq)
  );

  // Take the head fields as their type
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            head_r[s][v][kd][k] = head_word[s][v][kd][k];
          end
        end
      end
    end
  end

  // Report the releases in lane order, moving a lone release of lane 1 to output lane 0.
  // TLPs leave without their barrier, which nothing after the lists reads, and with RO only for
  // completions, whose order needs it. The descriptor carries RO for the output queue.
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      logic lane;
      lane = (j == 0) ? !pop_valid[0] : 1'b1;
      o_rel_valid[j] = pop_valid[lane] && ((j == 0) || pop_valid[0]);
      o_rel_slot[j] = pop_slot[lane];
      o_rel_desc[j] = read_desc[lane];
      o_rel_meta[j] = '0;
      o_rel_meta[j].src = PORT_W'(pop_src[lane]);
      o_rel_meta[j].vc = pop_vc[lane];
      o_rel_meta[j].cls = (pop_kind[lane] == KIND_W'(KIND_EARLY)) ? CLS_P :
          tlp_class_e'(pop_kind[lane]);
      o_rel_meta[j].seq = pop_seq[lane];
      o_rel_meta[j].ncells = pop_ncells[lane];
      o_rel_meta[j].ro = pop_ro[lane];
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
      .i_head         (head_word),
      .i_head_nxt     (head_nxt_word),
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
      .i_commit_good  (next_good),
      .i_commit_src   (next_src),
      .i_commit_kind  (next_kind),
      .i_commit_plane (next_plane),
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
          cand_head[s][v][c] = '0;
          for (int kd = 0; kd < KINDS; kd++) begin
            for (int k = 0; k < NUM_PLANES; k++) begin
              if ((cand[s][v][c].kind == KIND_W'(kd)) &&
                  (cand[s][v][c].plane == PLANE_IDX_W'(k))) begin
                cand_head[s][v][c] = head_r[s][v][kd][k];
              end
            end
          end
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

  // Commit the next choice of a queue that is empty or releasing
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [IDX_W-1:0] src;
        src              = queue_src[v][c];
        queue_take[v][c] = (!commit_r[v][c].valid || commit_out[v][c]) && queue_any[v][c];
        commit_nxt[v][c] = commit_r[v][c];
        if (!commit_r[v][c].valid || commit_out[v][c]) begin
          commit_nxt[v][c].valid  = queue_any[v][c];
          commit_nxt[v][c].src    = src;
          commit_nxt[v][c].kind   = cand[src][v][c].kind;
          commit_nxt[v][c].plane  = cand[src][v][c].plane;
          commit_nxt[v][c].slot   = cand_slot[src][v][c];
          commit_nxt[v][c].seq    = cand_head[src][v][c].seq;
          commit_nxt[v][c].ncells = cand_head[src][v][c].ncells;
          commit_nxt[v][c].ro     = (c == int'(CLS_CPL)) && cand_head[src][v][c].ro;
        end
        commit_good[v][c]   = commit_r[v][c].valid;
        commit_src[v][c]    = commit_r[v][c].src;
        commit_kind[v][c]   = commit_r[v][c].kind;
        commit_plane[v][c]  = commit_r[v][c].plane;
        commit_slot[v][c]   = commit_r[v][c].slot;
        commit_ncells[v][c] = commit_r[v][c].ncells;
        commit_ro[v][c]     = commit_r[v][c].ro;
        next_slot[v][c]     = commit_nxt[v][c].slot;
        next_good[v][c]     = commit_nxt[v][c].valid;
        next_src[v][c]      = commit_nxt[v][c].src;
        next_kind[v][c]     = commit_nxt[v][c].kind;
        next_plane[v][c]    = commit_nxt[v][c].plane;
      end
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        early_advance[s][v] = queue_take[v][CLS_P] && (queue_src[v][CLS_P] == IDX_W'(s)) &&
                              (cand[s][v][CLS_P].kind == KIND_W'(KIND_EARLY));
      end
    end
  end

  // Find the whole sequence number of each commit from the next number of its stream. An
  // unreleased TLP lies within 64 numbers at or past that number, so its low six bits place it.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [SEQ_W-1:0] base;
        logic [SEQ_LOW_W-1:0] ahead;
        base = (c == int'(CLS_P)) ? frontier_r[commit_r[v][c].src][v] :
            class_seq_r[commit_r[v][c].src][v][c];
        ahead = commit_r[v][c].seq - base[SEQ_LOW_W-1:0];
        commit_seq[v][c] = base + SEQ_W'(ahead);
      end
    end
  end

  ins_reseq_lanes #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES),
      .RELEASES  (RELEASES),
      .COPY_DEPTH(COPY_DEPTH),
      .SLOTS     (SLOTS),
      .BANKS     (BANKS)
  ) u_lanes (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_commit_valid (commit_good),
      .i_commit_src   (commit_src),
      .i_commit_kind  (commit_kind),
      .i_commit_plane (commit_plane),
      .i_commit_slot  (commit_slot),
      .i_commit_seq   (commit_seq),
      .i_commit_ncells(commit_ncells),
      .i_commit_ro    (commit_ro),
      .i_next_slot    (next_slot),
      .i_queue_any    (queue_any),
      .i_tx_room      (i_tx_room),
      .i_tx_sent      (i_tx_sent),
      .i_copy_free    (i_copy_free),
      .i_pop_next     (pop_next),
      .i_pop_head     (pop_head),
      .i_pop_single   (pop_single),
      .i_frontier     (frontier_r),
      .i_covered      (covered_r),
      .o_commit_out   (commit_out),
      .o_chain_go     (chain_go),
      .o_next_valid   (next_pop_valid),
      .o_next_src     (next_pop_src),
      .o_next_vc      (next_pop_vc),
      .o_next_kind    (next_pop_kind),
      .o_next_plane   (next_pop_plane),
      .o_pop_valid    (pop_valid),
      .o_pop_src      (pop_src),
      .o_pop_vc       (pop_vc),
      .o_pop_kind     (pop_kind),
      .o_pop_plane    (pop_plane),
      .o_pop_slot     (pop_slot),
      .o_pop_seq      (pop_seq),
      .o_pop_ncells   (pop_ncells),
      .o_pop_ro       (pop_ro),
      .o_pop_chained  (pop_chained),
      .o_read_valid   (read_valid),
      .o_read_slot    (read_slot),
      .o_read_first   (read_first)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          commit_r[v][c] <= '0;
        end
      end
    end else begin
      commit_r <= commit_nxt;
    end
  end

`ifndef SYNTHESIS
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk_vc
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_chk_cls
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
        if (pop_valid[j]) begin
          slot_valid_r[pop_slot[j]] <= 1'b0;
        end
      end
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (i_comp_valid[k]) begin
          slot_valid_r[i_comp_slot[k]] <= 1'b1;
        end
      end
    end
  end

  // Distance that the narrow head numbers rely on: an arriving TLP is less than 64 past the
  // next number of its stream. Its barrier has no such check, because F can run 2,048 or
  // more past a barrier while the TLP waits on a plane, and 12 bits then cannot tell.
  logic [SEQ_W-1:0] arrival_ahead[NUM_PLANES];

  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      logic [IDX_W-1:0] src;
      logic [SEQ_W-1:0] next;
      src = i_comp_meta[k].src[IDX_W-1:0];
      next = (i_comp_meta[k].cls == CLS_P) ? frontier_r[src][i_comp_meta[k].vc] :
          class_seq_r[src][i_comp_meta[k].vc][i_comp_meta[k].cls];
      arrival_ahead[k] = i_comp_meta[k].seq - next;
    end
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_chk_plane
    a_slot_free_on_arrival :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_valid[k] |-> !slot_valid_r[i_comp_slot[k]]);
    a_arrival_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_valid[k] |-> (arrival_ahead[k] < SEQ_W'(RESV_WINDOW)));
  end
  for (genvar j = 0; j < RELEASES; j++) begin : g_chk_lane
    a_release_of_held_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_valid[j] |-> slot_valid_r[pop_slot[j]]);
  end
`endif

endmodule
