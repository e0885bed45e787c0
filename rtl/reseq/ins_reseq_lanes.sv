// Release lanes
module ins_reseq_lanes
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS   = MAX_PORTS,
    parameter  int NUM_PLANES  = MAX_PLANES,
    parameter  int RELEASES    = 2,
    parameter  int COPY_DEPTH  = 8,
    parameter  int SLOTS       = RESEQ_CELLS,
    parameter  int BANKS       = 8,
    localparam int SLOT_W      = $clog2(SLOTS),
    localparam int PLANE_IDX_W = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1,
    localparam int SENT_W      = $clog2(CELLS_PER_BEAT + 1),
    localparam int COPY_CNT_W  = $clog2(COPY_DEPTH + 1),
    localparam int IDX_W       = $clog2(NUM_PORTS),
    localparam int KIND_W      = 2,
    localparam int SEQ_LOW_W   = 6,
    localparam int BAR_LOW_W   = 8,
    localparam int HEAD_W      = SEQ_LOW_W + BAR_LOW_W + 2 + NCELLS_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Committed choice of every output queue, and the choice it will hold next cycle
    input logic                   i_commit_valid [NUM_VCS][NUM_CLASSES],
    input logic [      IDX_W-1:0] i_commit_src   [NUM_VCS][NUM_CLASSES],
    input logic [     KIND_W-1:0] i_commit_kind  [NUM_VCS][NUM_CLASSES],
    input logic [PLANE_IDX_W-1:0] i_commit_plane [NUM_VCS][NUM_CLASSES],
    input logic [     SLOT_W-1:0] i_commit_slot  [NUM_VCS][NUM_CLASSES],
    input logic [      SEQ_W-1:0] i_commit_seq   [NUM_VCS][NUM_CLASSES],
    input logic [   NCELLS_W-1:0] i_commit_ncells[NUM_VCS][NUM_CLASSES],
    input logic                   i_commit_ro    [NUM_VCS][NUM_CLASSES],
    input logic [     SLOT_W-1:0] i_next_slot    [NUM_VCS][NUM_CLASSES],
    input logic                   i_queue_any    [NUM_VCS][NUM_CLASSES],

    // Output queue room, cells handed over and free entries of the copy queue
    input logic [   DEPTH_W-1:0] i_tx_room  [NUM_VCS][NUM_CLASSES],
    input logic [    SENT_W-1:0] i_tx_sent  [NUM_VCS][NUM_CLASSES],
    input logic [COPY_CNT_W-1:0] i_copy_free,

    // Successors of the last cycle's releases, from their links
    input logic [  SLOT_W-1:0] i_pop_next  [RELEASES],
    input logic [  HEAD_W-1:0] i_pop_head  [RELEASES],
    input logic [RELEASES-1:0] i_pop_single,

    // Posted frontier and barriers known met
    input logic [SEQ_W-1:0] i_frontier[NUM_PORTS][NUM_VCS],
    input logic             i_covered [NUM_PORTS][NUM_VCS][NUM_CLASSES],

    // Commits released this cycle, per output queue, and chains released, per last release
    output logic                o_commit_out[NUM_VCS][NUM_CLASSES],
    output logic [RELEASES-1:0] o_chain_go,

    // Releases decided this cycle, per lane
    output logic [   RELEASES-1:0] o_next_valid,
    output logic [      IDX_W-1:0] o_next_src  [RELEASES],
    output logic [       VC_W-1:0] o_next_vc   [RELEASES],
    output logic [     KIND_W-1:0] o_next_kind [RELEASES],
    output logic [PLANE_IDX_W-1:0] o_next_plane[RELEASES],

    // Releases of the last cycle, per lane
    output logic [   RELEASES-1:0] o_pop_valid,
    output logic [      IDX_W-1:0] o_pop_src    [RELEASES],
    output logic [       VC_W-1:0] o_pop_vc     [RELEASES],
    output logic [     KIND_W-1:0] o_pop_kind   [RELEASES],
    output logic [PLANE_IDX_W-1:0] o_pop_plane  [RELEASES],
    output logic [     SLOT_W-1:0] o_pop_slot   [RELEASES],
    output logic [      SEQ_W-1:0] o_pop_seq    [RELEASES],
    output logic [   NCELLS_W-1:0] o_pop_ncells [RELEASES],
    output logic                   o_pop_ro     [RELEASES],
    output logic                   o_pop_chained[RELEASES],

    // Slot table reads of each lane, and the lane that keeps a bank both read
    output logic [RELEASES-1:0] o_read_valid,
    output logic [  SLOT_W-1:0] o_read_slot [RELEASES],
    output logic                o_read_first
);

  localparam int KIND_EARLY = 3;
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROOM_W = DEPTH_W + 2;
  localparam int QUEUES = NUM_VCS * NUM_CLASSES;
  localparam int Q_W = $clog2(QUEUES);

  // Head fields of a successor, from its link
  typedef struct packed {
    logic [SEQ_LOW_W-1:0] seq;
    logic [BAR_LOW_W-1:0] barrier;
    logic                 ro;
    logic                 met;
    logic [NCELLS_W-1:0]  ncells;
  } head_t;

  typedef struct packed {
    logic                   valid;
    logic [IDX_W-1:0]       src;
    logic [VC_W-1:0]        vc;
    logic [KIND_W-1:0]      kind;
    logic [PLANE_IDX_W-1:0] plane;
    logic [SLOT_W-1:0]      slot;
    logic [SEQ_W-1:0]       seq;
    logic [NCELLS_W-1:0]    ncells;
    logic                   ro;
    logic                   chained;
  } pop_t;

  // Room and lanes
  logic  [  ROOM_W-1:0] inflight_r     [ NUM_VCS] [NUM_CLASSES];
  logic  [  ROOM_W-1:0] inflight_nxt   [ NUM_VCS] [NUM_CLASSES];
  logic  [  ROOM_W-1:0] room_left_r    [ NUM_VCS] [NUM_CLASSES];
  logic  [  ROOM_W-1:0] room_next      [ NUM_VCS] [NUM_CLASSES];
  logic  [  QUEUES-1:0] lane_q_r       [RELEASES];
  logic  [  QUEUES-1:0] lane_q_nxt     [RELEASES];
  logic  [  QUEUES-1:0] lane_sel       [RELEASES];
  logic  [  SLOT_W-1:0] lane_slot      [RELEASES];
  logic  [  SLOT_W-1:0] lane_slot_nxt  [RELEASES];
  logic  [     Q_W-1:0] rel_ptr_r;
  logic  [     Q_W-1:0] rel_ptr_nxt;
  logic  [  QUEUES-1:0] want;
  logic  [  QUEUES-1:0] release_q;
  pop_t                 pop_r          [RELEASES];
  pop_t                 pop_nxt        [RELEASES];

  // Successor of a lone release, released straight from its link
  logic  [     Q_W-1:0] chain_queue    [RELEASES];
  logic  [RELEASES-1:0] chain_arm_r;
  logic  [RELEASES-1:0] chain_arm_nxt;
  logic  [RELEASES-1:0] chain_ok;
  logic  [RELEASES-1:0] chain_go;
  logic  [RELEASES-1:0] chain_ok_early;
  logic  [RELEASES-1:0] chain_go_early;
  logic  [  QUEUES-1:0] chain_q_early;
  logic  [RELEASES-1:0] chain_lane;
  logic  [RELEASES-1:0] free_lane;
  logic  [RELEASES-1:0] chain_placed;
  logic  [RELEASES-1:0] chain_bank_ok;
  logic  [RELEASES-1:0] lane_chain;
  logic                 lane_from      [RELEASES];
  logic  [  QUEUES-1:0] chain_q;
  logic  [NCELLS_W-1:0] chain_cells    [  QUEUES];
  head_t                pop_head       [RELEASES];
  logic  [   SEQ_W-1:0] chain_seq      [RELEASES];

  // Take the successors' head fields as their type
  always_comb begin
    for (int i = 0; i < RELEASES; i++) begin
      pop_head[i] = i_pop_head[i];
    end
  end
  logic [RELEASES-1:0] read_valid;
  logic [  SLOT_W-1:0] read_slot  [RELEASES];
  logic                read_first;

  // Bank of a slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] bank_of(input logic [SLOT_W-1:0] slot);
    return slot[SLOT_W-1-:BANK_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Release committed TLPs whose queue has room. The room is taken a cycle old, less the cells
  // released since, which keeps the output queue's input off this path. Room only grows apart
  // from the cells handed over, so the old figure never overstates it.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        want[v*NUM_CLASSES+c] = i_commit_valid[v][c] && !room_left_r[v][c][ROOM_W-1] &&
                                (room_left_r[v][c] >= ROOM_W'(i_commit_ncells[v][c]));
      end
    end
  end

  // Check the successor of each lone release of the last cycle, read from its link. It goes
  // out in this cycle if it is its stream's next number, its barrier is met and its queue has
  // room. The queue holds no commit then, because a chain is armed only where the queue had no
  // other choice.
  always_comb begin
    for (int i = 0; i < RELEASES; i++) begin
      logic [    IDX_W-1:0] src;
      logic [     VC_W-1:0] vc;
      logic [          1:0] cls;
      logic                 next_seq;
      logic                 barrier_met;
      logic                 room_ok;
      logic [BAR_LOW_W-1:0] diff;
      logic [    SEQ_W-1:0] seq_inc;
      logic [SEQ_LOW_W-1:0] ahead;
      src = pop_r[i].src;
      vc = pop_r[i].vc;
      cls = (pop_r[i].kind == KIND_W'(KIND_EARLY)) ? 2'(CLS_P) : 2'(pop_r[i].kind);
      chain_queue[i] = Q_W'(int'(vc) * NUM_CLASSES + int'(cls));
      diff = i_frontier[src][vc][BAR_LOW_W-1:0] - pop_head[i].barrier;
      seq_inc = pop_r[i].seq + 1'b1;
      next_seq = (pop_r[i].kind == KIND_W'(KIND_EARLY)) ||
                 (pop_head[i].seq == seq_inc[SEQ_LOW_W-1:0]);

      // Place an early successor's number from the frontier, which it is at or past
      ahead = pop_head[i].seq - i_frontier[src][vc][SEQ_LOW_W-1:0];
      chain_seq[i] = (pop_r[i].kind == KIND_W'(KIND_EARLY)) ?
          i_frontier[src][vc] + SEQ_W'(ahead) : seq_inc;
      case (pop_r[i].kind)
        KIND_W'(CLS_NP):
        barrier_met = pop_head[i].met || i_covered[src][vc][CLS_NP] || !diff[BAR_LOW_W-1];
        KIND_W'(CLS_CPL):
        barrier_met = pop_head[i].met || pop_head[i].ro || i_covered[src][vc][CLS_CPL] ||
                      !diff[BAR_LOW_W-1];
        default: barrier_met = 1'b1;
      endcase
      room_ok = !room_left_r[vc][cls][ROOM_W-1] &&
                (room_left_r[vc][cls] >= ROOM_W'(pop_head[i].ncells));
      chain_ok_early[i] = pop_r[i].valid && chain_arm_r[i] && next_seq && barrier_met && room_ok;
      chain_ok[i] = pop_r[i].valid && chain_arm_r[i] && !i_pop_single[i] && next_seq &&
                    barrier_met && room_ok;
    end
  end

  // Release the commits of the queues that the two lanes read, where they have room. The
  // lanes were given their queues a cycle ahead, so that the RAM read addresses come from
  // registers and not from the release decision. A chain takes a lane that releases no commit.
  always_comb begin
    int budget;
    budget = int'(i_copy_free);
    for (int j = 0; j < RELEASES; j++) begin
      if (pop_r[j].valid) begin
        budget = budget - 1;
      end
    end

    // Lane 1 gives way where both commits are in one bank of the slot table
    lane_sel[0] = lane_q_r[0] & want & {QUEUES{budget >= 1}};
    lane_sel[1] = lane_q_r[1] & want & {QUEUES{budget >= ((lane_sel[0] != '0) ? 2 : 1)}} &
                  {QUEUES{(lane_sel[0] == '0) || (bank_of(lane_slot[0]) != bank_of(lane_slot[1]))}};
    release_q = lane_sel[0] | lane_sel[1];
    for (int j = 0; j < RELEASES; j++) begin
      free_lane[j] = (lane_sel[j] == '0);
      if (!free_lane[j]) begin
        budget = budget - 1;
      end
    end

    // Place the armed chains on free lanes, chain 0 first. The place does not wait for the
    // check, so that the read address comes straight from the link. A chain gives way to a
    // commit, and chain 1 to chain 0, in a bank of the slot table.
    chain_placed[0] = pop_r[0].valid && chain_arm_r[0] && (free_lane != '0);
    chain_lane[0] = !free_lane[0];
    chain_placed[1] = pop_r[1].valid && chain_arm_r[1] &&
                      (chain_placed[0] ? (free_lane == '1) : (free_lane != '0));
    chain_lane[1] = chain_placed[0] ? !chain_lane[0] : !free_lane[0];
    for (int i = 0; i < RELEASES; i++) begin
      chain_bank_ok[i] = 1'b1;
      for (int j = 0; j < RELEASES; j++) begin
        if (!free_lane[j] && (bank_of(lane_slot[j]) == bank_of(i_pop_next[i]))) begin
          chain_bank_ok[i] = 1'b0;
        end
      end
    end
    if (chain_placed[0] && (bank_of(i_pop_next[0]) == bank_of(i_pop_next[1]))) begin
      chain_bank_ok[1] = 1'b0;
    end
    chain_go[0] = chain_placed[0] && chain_ok[0] && chain_bank_ok[0] && (budget >= 1);
    chain_go[1] = chain_placed[1] && chain_ok[1] && chain_bank_ok[1] &&
                  (budget >= (chain_go[0] ? 2 : 1));

    // Find the chains as if every popped TLP had a successor, for the lanes of the next
    // cycle only. Whether a successor exists comes with the link from the slot table, and it
    // fans out to every list, so the lane choice leaves it out and may give or keep back a
    // lane that the exact chains would not. The releases themselves check the room exactly.
    chain_go_early[0] = chain_placed[0] && chain_ok_early[0] && chain_bank_ok[0] && (budget >= 1);
    chain_go_early[1] = chain_placed[1] && chain_ok_early[1] && chain_bank_ok[1] &&
                        (budget >= (chain_go_early[0] ? 2 : 1));
    chain_q_early = '0;
    for (int i = 0; i < RELEASES; i++) begin
      if (chain_go_early[i]) begin
        chain_q_early[chain_queue[i]] = 1'b1;
      end
    end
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
      v             = VC_W'(q / NUM_CLASSES);
      c             = 2'(q % NUM_CLASSES);
      entry.valid   = 1'b1;
      entry.src     = i_commit_src[v][c];
      entry.vc      = v;
      entry.kind    = i_commit_kind[v][c];
      entry.plane   = i_commit_plane[v][c];
      entry.slot    = i_commit_slot[v][c];
      entry.seq     = i_commit_seq[v][c];
      entry.ncells  = i_commit_ncells[v][c];
      entry.ro      = i_commit_ro[v][c];
      entry.chained = 1'b0;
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
      pop_t entry;
      entry         = pop_r[i];
      entry.slot    = i_pop_next[i];
      entry.seq     = chain_seq[i];
      entry.ncells  = pop_head[i].ncells;
      entry.ro      = (pop_r[i].kind == KIND_W'(CLS_CPL)) && pop_head[i].ro;
      entry.chained = 1'b1;
      if (chain_go[i]) begin
        pop_nxt[chain_lane[i]]  = entry;
        chain_q[chain_queue[i]] = 1'b1;
      end
    end
  end

  // Read the slot table at each lane's commit, or at a chain's successor whether or not its
  // check passes, so that the read of its link and descriptor starts in this cycle. A commit
  // keeps a bank that a chain also reads, and chain 0 keeps it from chain 1.
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      read_valid[j] = !free_lane[j] || lane_chain[j];
      read_slot[j]  = lane_chain[j] ? i_pop_next[lane_from[j]] : lane_slot[j];
    end
    if (!free_lane[0]) begin
      read_first = 1'b0;
    end else if (!free_lane[1]) begin
      read_first = 1'b1;
    end else begin
      read_first = chain_placed[0] && chain_lane[0];
    end
  end

  // Take the size of the chain that may release on each queue from the registered pops, so
  // that the chain's decision only selects among sums formed beforehand
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      chain_cells[q] = pop_head[0].ncells;
      if (pop_r[1].valid && (chain_queue[1] == Q_W'(q))) begin
        chain_cells[q] = pop_head[1].ncells;
      end
    end
  end

  // Form the room left after this cycle with no release, a commit or a chain, then select
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [ROOM_W-1:0] kept;
        logic [ROOM_W-1:0] spent_commit;
        logic [ROOM_W-1:0] spent_chain;
        kept = ROOM_W'(i_tx_room[v][c]) - inflight_r[v][c];
        spent_commit = kept - ROOM_W'(i_commit_ncells[v][c]);
        spent_chain = kept - ROOM_W'(chain_cells[v*NUM_CLASSES+c]);
        if (release_q[v*NUM_CLASSES+c]) begin
          room_next[v][c] = spent_commit;
        end else if (chain_q[v*NUM_CLASSES+c]) begin
          room_next[v][c] = spent_chain;
        end else begin
          room_next[v][c] = kept;
        end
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

  // Count room in flight, preparing the count for every number of cells handed over, which
  // comes late, and for no release, a commit or a chain
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [ROOM_W-1:0] with_idle;
        logic [ROOM_W-1:0] with_commit;
        logic [ROOM_W-1:0] with_chain;
        with_idle   = inflight_r[v][c];
        with_commit = inflight_r[v][c];
        with_chain  = inflight_r[v][c];
        for (int n = 0; n < 2 ** SENT_W; n++) begin
          if (i_tx_sent[v][c] == SENT_W'(n)) begin
            with_idle   = inflight_r[v][c] - ROOM_W'(n);
            with_commit = inflight_r[v][c] + ROOM_W'(i_commit_ncells[v][c]) - ROOM_W'(n);
            with_chain  = inflight_r[v][c] + ROOM_W'(chain_cells[v*NUM_CLASSES+c]) - ROOM_W'(n);
          end
        end
        if (release_q[v*NUM_CLASSES+c]) begin
          inflight_nxt[v][c] = with_commit;
        end else if (chain_q[v*NUM_CLASSES+c]) begin
          inflight_nxt[v][c] = with_chain;
        end else begin
          inflight_nxt[v][c] = with_idle;
        end
      end
    end
  end

  // Arm a chain behind every release whose queue takes no new commit. The chain offers the
  // successor of that TLP in the next cycle straight from its link, so that one list can
  // release every cycle.
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      logic [1:0] cls;
      cls = (pop_nxt[j].kind == KIND_W'(KIND_EARLY)) ? 2'(CLS_P) : 2'(pop_nxt[j].kind);
      chain_arm_nxt[j] = pop_nxt[j].valid && !i_queue_any[pop_nxt[j].vc][cls];
    end
  end

  // Give the lanes the first two queues from the pointer that will hold a commit with room. The
  // size of a new commit is known too late here, so a new commit counts if any room is left,
  // and a lane given a queue that turns out too full is left to a chain. The room is compared
  // for each outcome of this cycle's release, each in one compare from the room input, and the
  // release only selects.
  always_comb begin
    logic [QUEUES-1:0] likely;
    logic [QUEUES-1:0] rotated;
    logic [QUEUES-1:0] first_rot;
    logic [QUEUES-1:0] second_rot;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [ROOM_W-1:0] room;
        logic [ROOM_W-1:0] idle_need;
        logic [ROOM_W-1:0] commit_need;
        logic              likely_idle;
        logic              likely_commit;
        logic              likely_chain;
        room = ROOM_W'(i_tx_room[v][c]);
        idle_need = inflight_r[v][c] +
            (i_commit_valid[v][c] ? ROOM_W'(i_commit_ncells[v][c]) : ROOM_W'(1));
        commit_need = inflight_r[v][c] + ROOM_W'(i_commit_ncells[v][c]) + ROOM_W'(1);
        likely_idle = (i_commit_valid[v][c] || i_queue_any[v][c]) && (room >= idle_need);
        likely_commit = i_queue_any[v][c] && (room >= commit_need);
        likely_chain = 1'b0;
        for (int i = 0; i < RELEASES; i++) begin
          if (chain_go_early[i] && (chain_queue[i] == Q_W'(v * NUM_CLASSES + c))) begin
            likely_chain = i_queue_any[v][c] &&
                           (room >= inflight_r[v][c] + ROOM_W'(pop_head[i].ncells) + ROOM_W'(1));
          end
        end
        if (release_q[v*NUM_CLASSES+c]) begin
          likely[v*NUM_CLASSES+c] = likely_commit;
        end else if (chain_q_early[v*NUM_CLASSES+c]) begin
          likely[v*NUM_CLASSES+c] = likely_chain;
        end else begin
          likely[v*NUM_CLASSES+c] = likely_idle;
        end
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

  // Register each lane's read slot from the next commits
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      lane_slot_nxt[j] = '0;
      for (int q = 0; q < QUEUES; q++) begin
        lane_slot_nxt[j] = lane_slot_nxt[j] |
            (i_next_slot[q/NUM_CLASSES][q%NUM_CLASSES] & {SLOT_W{lane_q_nxt[j][q]}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < RELEASES; j++) begin
        lane_slot[j] <= '0;
      end
    end else begin
      lane_slot <= lane_slot_nxt;
    end
  end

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
          inflight_r[v][c] <= '0;
        end
      end
    end else begin
      rel_ptr_r   <= rel_ptr_nxt;
      chain_arm_r <= chain_arm_nxt;
      pop_r       <= pop_nxt;
      inflight_r  <= inflight_nxt;
    end
  end

  // Report the commits released per queue
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        o_commit_out[v][c] = release_q[v*NUM_CLASSES+c];
      end
    end
  end

  assign o_chain_go = chain_go;

  // Report the releases per lane
  always_comb begin
    for (int j = 0; j < RELEASES; j++) begin
      o_next_valid[j]  = pop_nxt[j].valid;
      o_next_src[j]    = pop_nxt[j].src;
      o_next_vc[j]     = pop_nxt[j].vc;
      o_next_kind[j]   = pop_nxt[j].kind;
      o_next_plane[j]  = pop_nxt[j].plane;
      o_pop_valid[j]   = pop_r[j].valid;
      o_pop_src[j]     = pop_r[j].src;
      o_pop_vc[j]      = pop_r[j].vc;
      o_pop_kind[j]    = pop_r[j].kind;
      o_pop_plane[j]   = pop_r[j].plane;
      o_pop_slot[j]    = pop_r[j].slot;
      o_pop_seq[j]     = pop_r[j].seq;
      o_pop_ncells[j]  = pop_r[j].ncells;
      o_pop_ro[j]      = pop_r[j].ro;
      o_pop_chained[j] = pop_r[j].chained;
    end
  end

  assign o_read_valid = read_valid;
  assign o_read_slot  = read_slot;
  assign o_read_first = read_first;

`ifndef SYNTHESIS
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk_vc
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_chk_cls
      a_room_kept :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        inflight_r[v][c] <= ROOM_W'(TXQ_CELLS + MAX_TLP_CELLS));
    end
  end
  for (genvar i = 0; i < RELEASES; i++) begin : g_chk_chain
    a_chain_on_empty_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_go[i] |-> !i_commit_valid[pop_r[i].vc][(pop_r[i].kind == KIND_W'(KIND_EARLY)) ?
          int'(CLS_P) : int'(pop_r[i].kind)]);
    a_chain_on_free_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_go[i] |-> (lane_sel[chain_lane[i]] == '0));
  end
  a_two_releases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      release_q
  ) + $countones(
      chain_go
  ) <= RELEASES);
  a_one_release_per_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_q & chain_q) == '0);
  a_chains_on_two_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (chain_placed == '1) |-> (chain_lane[0] != chain_lane[1]));
  a_commit_banks_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((lane_sel[0] != '0) && (lane_sel[1] != '0)) |->
    (bank_of(
      lane_slot[0]
  ) != bank_of(
      lane_slot[1]
  )));
`endif

endmodule
