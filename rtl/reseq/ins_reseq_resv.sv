// Reorder-buffer reservations
module ins_reseq_resv
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS    = MAX_PORTS,
    parameter  int SHARED_CELLS = RESEQ_SHARED,
    parameter  int RETURNS      = CELLS_PER_BEAT,
    parameter  int RELEASES     = 2,
    localparam int FLOOR_W      = $clog2(RESEQ_FLOOR + 1),
    localparam int OUT_W        = $clog2(RESV_WINDOW + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests and answers
    input  resv_req_t i_resv_req[NUM_PORTS],
    output resv_rsp_t o_resv_rsp[NUM_PORTS],

    // Next sequence number to release per stream, the frontier for posted
    input logic [SEQ_W-1:0] i_next_seq[NUM_PORTS][NUM_VCS][NUM_CLASSES],

    // Space returned once a TLP has left the buffer
    input logic       [RETURNS-1:0] i_ret_valid,
    input cell_meta_t               i_ret_meta [RETURNS],

    // Next sequence number to grant per stream
    output logic [SEQ_W-1:0] o_next_grant[NUM_PORTS][NUM_VCS][NUM_CLASSES],

    // TLPs released this cycle
    input logic       [RELEASES-1:0] i_rel_valid,
    input cell_meta_t                i_rel_meta [RELEASES]
);

  localparam int IDX_W = $clog2(NUM_PORTS);
  localparam int KINDS = NUM_VCS * NUM_CLASSES;
  localparam int SIZES = 1 << NCELLS_W;
  localparam int POOL_W = $clog2(SHARED_CELLS + 1);
  localparam int RET_W = $clog2(RETURNS * SIZES + 1);

  // A candidate behind the first take needs up to twice that take's cells more room
  localparam int AFTER_W = 2 * SIZES - 1;

  // Room runs from minus the pool less twice a claim up to the pool, and one cycle's takes
  // cost a room up to twice two TLPs
  localparam int ROOM_W = POOL_W + 2;
  localparam int TAKEN_W = NCELLS_W + 3;

  // A returned TLP, its pool decoded on arrival
  typedef struct packed {
    logic [NUM_PORTS-1:0] floor;
    logic [KINDS-1:0]     kind;
    logic [NCELLS_W-1:0]  ncells;
  } ret_t;

  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] seq;
  } deny_t;

  // Registered requests
  resv_req_t                   req_r          [NUM_PORTS];
  logic        [    KINDS-1:0] kind_r         [NUM_PORTS];
  logic        [    SIZES-1:0] size_r         [NUM_PORTS];
  logic        [  AFTER_W-1:0] size2_r        [NUM_PORTS];
  logic        [NUM_PORTS-1:0] floor_fit_r;
  logic        [NUM_PORTS-1:0] claimed_r;
  logic        [ NCELLS_W-1:0] ncells         [NUM_PORTS];
  logic        [NUM_PORTS-1:0] beyond_r;

  // Shared pool. free_r and used_r count cells, and room_r is what the checks read: the free
  // cells less those held by the (VC, class) and less twice the cells of its open claim.
  logic        [  FLOOR_W-1:0] floor_used_r   [NUM_PORTS];
  logic        [  FLOOR_W-1:0] floor_used_nxt [NUM_PORTS];
  logic        [   POOL_W-1:0] free_r;
  logic        [   POOL_W-1:0] free_nxt;
  logic        [   POOL_W-1:0] used_r         [    KINDS];
  logic        [   POOL_W-1:0] used_nxt       [    KINDS];
  logic signed [   ROOM_W-1:0] room_r         [    KINDS];
  logic signed [   ROOM_W-1:0] room_nxt       [    KINDS];
  logic signed [   ROOM_W-1:0] room_now       [    KINDS];
  logic        [  TAKEN_W-1:0] taken_r        [    KINDS];
  logic        [  TAKEN_W-1:0] taken_nxt      [    KINDS];

  // Stream state
  logic        [    OUT_W-1:0] outstanding_r  [NUM_PORTS] [NUM_VCS][NUM_CLASSES];
  logic        [    OUT_W-1:0] outstanding_nxt[NUM_PORTS] [NUM_VCS][NUM_CLASSES];
  deny_t                       deny_r         [NUM_PORTS] [NUM_VCS][NUM_CLASSES];
  deny_t                       deny_nxt       [NUM_PORTS] [NUM_VCS][NUM_CLASSES];
  logic        [    SEQ_W-1:0] next_grant_r   [NUM_PORTS] [NUM_VCS][NUM_CLASSES];
  logic        [    SEQ_W-1:0] next_grant_nxt [NUM_PORTS] [NUM_VCS][NUM_CLASSES];
  logic        [NUM_PORTS-1:0] rr_mask_r;
  logic        [NUM_PORTS-1:0] rr_mask_nxt;

  // Claims, from the claim part
  logic        [NUM_PORTS-1:0] claim          [    KINDS];
  logic        [NUM_PORTS-1:0] claim_next     [    KINDS];
  logic        [ NCELLS_W-1:0] claim_cells    [    KINDS];
  logic        [    KINDS-1:0] claim_open;
  logic        [    KINDS-1:0] claim_filled;
  logic        [    KINDS-1:0] appoint;
  logic        [ NCELLS_W-1:0] appoint_cells  [    KINDS];
  logic        [    KINDS-1:0] retire;
  logic        [    KINDS-1:0] fill_due;
  logic        [    KINDS-1:0] fill_hot;
  logic                        fill;
  logic        [    KINDS-1:0] claim_used;
  logic        [    KINDS-1:0] claim_kinds    [NUM_PORTS];
  logic        [ NCELLS_W-1:0] mine_cells     [NUM_PORTS];
  logic        [ NCELLS_W-1:0] fill_cells;
  logic        [    KINDS-1:0] drop_filled;
  logic        [    KINDS-1:0] drop_unfilled;

  // Decision signals
  logic        [NUM_PORTS-1:0] held;
  logic        [NUM_PORTS-1:0] held_r;
  logic        [NUM_PORTS-1:0] held_nxt_req;
  logic        [NUM_PORTS-1:0] claimant_done;
  logic        [NUM_PORTS-1:0] live;
  logic        [NUM_PORTS-1:0] floor_fit;
  logic        [NUM_PORTS-1:0] is_claimant;
  logic        [NUM_PORTS-1:0] claim_grant;
  logic        [NUM_PORTS-1:0] wants_shared;
  logic        [NUM_PORTS-1:0] granted;
  logic        [NUM_PORTS-1:0] floor_grant;
  logic        [NUM_PORTS-1:0] pick_grant;
  logic        [NUM_PORTS-1:0] granted_shared;
  logic        [NUM_PORTS-1:0] denied_shared;
  logic        [NUM_PORTS-1:0] cand1_hot;
  logic        [NUM_PORTS-1:0] cand2_hot;
  logic        [NUM_PORTS-1:0] second_hot;
  logic                        cand1_found;
  logic        [NUM_PORTS-1:0] fits_alone;
  logic        [NUM_PORTS-1:0] fits_after;
  logic        [  AFTER_W-1:0] spare_ge       [NUM_PORTS];

  // The two takes from the pool: the first is a claim fill or the first candidate
  logic        [    KINDS-1:0] kind1;
  logic        [    KINDS-1:0] kind2;
  logic        [ NCELLS_W-1:0] cells1;
  logic        [ NCELLS_W-1:0] cells2;
  logic                        take1;
  logic                        take2;

  // Space returned, registered as it arrives and summed in the cycle that applies it
  ret_t                        ret_r          [  RETURNS];
  logic        [  FLOOR_W+1:0] ret_floor      [NUM_PORTS];
  logic        [    RET_W-1:0] ret_kind       [    KINDS];
  logic        [    RET_W+2:0] back_all;
  logic        [    RET_W-1:0] back_kind_r    [    KINDS];
  logic        [ NCELLS_W-1:0] unkept_r       [    KINDS];

  // Answers on their way out
  resv_rsp_t                   rsp_now        [NUM_PORTS];
  resv_rsp_t                   rsp_d_r        [NUM_PORTS];

  // Lowest set bit, by a prefix OR rather than a carry chain
  function automatic logic [NUM_PORTS-1:0] lowest(input logic [NUM_PORTS-1:0] mask);
    logic [NUM_PORTS-1:0] below;
    below = mask << 1;
    for (int step = 1; step < NUM_PORTS; step = step * 2) begin
      below = below | (below << step);
    end
    return mask & ~below;
  endfunction

  function automatic int kind_of(input logic [VC_W-1:0] vc, input tlp_class_e cls);
    return int'(vc) * NUM_CLASSES + int'(cls);
  endfunction

  // Register the requests, with the window check made on arrival. The next number to
  // release is then a cycle old, which can only deny more, never grant past the window. The
  // floor fit and the claimant are found here too, against the floor and the claims that this
  // cycle's decision leaves, so that the candidates are known early in the deciding cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        req_r[i]   <= '0;
        kind_r[i]  <= '0;
        size_r[i]  <= '0;
        size2_r[i] <= '0;
      end
      beyond_r    <= '0;
      floor_fit_r <= '0;
      claimed_r   <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic [SEQ_W-1:0] ahead;
        logic [KINDS-1:0] kind;
        ahead = i_resv_req[i].seq - i_next_seq[i][i_resv_req[i].vc][i_resv_req[i].cls];
        kind  = KINDS'(1) << kind_of(i_resv_req[i].vc, i_resv_req[i].cls);
        req_r[i] <= i_resv_req[i];
        kind_r[i] <= kind;
        size_r[i] <= SIZES'(1) << i_resv_req[i].ncells;
        size2_r[i] <= AFTER_W'(1) << {i_resv_req[i].ncells, 1'b0};
        beyond_r[i] <= (ahead >= SEQ_W'(RESV_WINDOW));
        floor_fit_r[i] <= (FLOOR_W + 1)'(floor_used_nxt[i]) + (FLOOR_W + 1)'(i_resv_req[i].ncells) <=
                          (FLOOR_W + 1)'(RESEQ_FLOOR);
        claimed_r[i] <= 1'b0;
        for (int k = 0; k < KINDS; k++) begin
          if (kind[k] && claim_next[k][i]) begin
            claimed_r[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Claims seen from each request: the (VC, class) pairs whose live claim its source holds,
  // and their cells
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      claim_kinds[i] = '0;
      for (int k = 0; k < KINDS; k++) begin
        claim_kinds[i][k] = kind_r[i][k] && claim[k][i];
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      mine_cells[i] = '0;
      for (int k = 0; k < KINDS; k++) begin
        mine_cells[i] = mine_cells[i] | (claim_cells[k] & {NCELLS_W{claim_kinds[i][k]}});
      end
    end
    fill_cells = '0;
    for (int k = 0; k < KINDS; k++) begin
      fill_cells = fill_cells | (claim_cells[k] & {NCELLS_W{fill_hot[k]}});
    end
  end

  // Check every request on its own against the room of its (VC, class). The room already
  // leaves out an open claim, so a candidate asks for twice its own cells, on top of the
  // last cycle's takes that the room register does not show yet.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic signed [ ROOM_W-1:0] room;
      logic signed [ ROOM_W-1:0] spare;
      logic        [TAKEN_W-1:0] taken;
      logic        [TAKEN_W-1:0] ask;
      ncells[i] = req_r[i].ncells;
      held[i] = req_r[i].valid && held_r[i];
      live[i] = req_r[i].valid && !held_r[i] && !beyond_r[i];
      floor_fit[i] = floor_fit_r[i];
      is_claimant[i] = live[i] && claimed_r[i];
      room = '0;
      taken = '0;
      for (int k = 0; k < KINDS; k++) begin
        room  = room | (room_r[k] & {ROOM_W{kind_r[i][k]}});
        taken = taken | (taken_r[k] & {TAKEN_W{kind_r[i][k]}});
      end
      ask   = taken + TAKEN_W'({req_r[i].ncells, 1'b0});
      spare = room - signed'(ROOM_W'(ask));
      for (int x = 0; x < AFTER_W; x++) begin
        spare_ge[i][x] = spare >= signed'(ROOM_W'(x));
      end
      fits_alone[i] = spare_ge[i][0];

      // A claimant takes the cells filled for it, in this cycle or earlier, and no others
      claim_grant[i] = is_claimant[i] && !floor_fit[i] &&
                       ((claim_kinds[i] & (claim_filled | fill_hot)) != '0) &&
                       (req_r[i].ncells == mine_cells[i]);
      claimant_done[i] = is_claimant[i] && (floor_fit[i] || claim_grant[i]);
      wants_shared[i] = live[i] && !floor_fit[i] && !is_claimant[i];
    end
  end

  // Pick up to two candidates round-robin
  always_comb begin
    logic [NUM_PORTS-1:0] rest;
    logic [NUM_PORTS-1:0] ahead;
    ahead       = wants_shared & rr_mask_r;
    cand1_hot   = (ahead != '0) ? lowest(ahead) : lowest(wants_shared);
    rest        = wants_shared & ~cand1_hot;
    ahead       = rest & rr_mask_r;
    cand2_hot   = (ahead != '0) ? lowest(ahead) : lowest(rest);
    cand1_found = cand1_hot != '0;
  end

  // Whether the room covers the claim, room_r at least taken_r, compared on the low bits
  // alone, because the takes of a cycle cost less than 64
  function automatic logic room_covers(input logic [ROOM_W-1:0] room,
                                       input logic [TAKEN_W-2:0] taken);
    return !room[ROOM_W-1] && ((room[ROOM_W-2:TAKEN_W-1] != '0) || (room[TAKEN_W-2:0] >= taken));
  endfunction

  // Take off the last cycle's takes, which wait in a register of their own
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      room_now[k] = room_r[k] - signed'(ROOM_W'(taken_r[k]));
    end
  end

  // Fill a claim once its (VC, class) has room for it, whether or not its claimant asks in
  // that cycle, so that other requests cannot take that room before the claimant's next try
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      fill_due[k] = claim_open[k] && !claim_filled[k] &&
          room_covers(room_r[k], taken_r[k][TAKEN_W-2:0]);
    end
  end

  ins_reseq_resv_claim #(
      .NUM_PORTS(NUM_PORTS)
  ) u_claim (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_kind         (kind_r),
      .i_ncells       (ncells),
      .i_live         (live),
      .i_granted      (granted),
      .i_claimant_done(claimant_done),
      .i_claim_grant  (claim_grant),
      .i_denied_shared(denied_shared),
      .i_fill_due     (fill_due),
      .o_claim        (claim),
      .o_claim_cells  (claim_cells),
      .o_claim_open   (claim_open),
      .o_claim_filled (claim_filled),
      .o_fill_hot     (fill_hot),
      .o_claim_next   (claim_next),
      .o_appoint      (appoint),
      .o_appoint_cells(appoint_cells),
      .o_retire       (retire),
      .o_claim_used   (claim_used)
  );

  // Fit the first take, and the second with and without the first. A fill takes the first of
  // the two, and the first candidate moves to the second. The picks and the first take's size
  // are one-hot, so that each answer is an AND-OR of its own terms. A candidate behind a fill
  // of its own (VC, class) keeps its room, because the fill only moves the claim's cells into
  // the held cells.
  always_comb begin
    logic [NCELLS_W-1:0] cells_cand1;
    logic [   KINDS-1:0] kind_cand1;
    logic [ AFTER_W-1:0] step_cand1;
    logic [ AFTER_W-1:0] step2_cand1;
    logic [ AFTER_W-1:0] step_same;
    logic [ AFTER_W-1:0] step_other;
    fill        = fill_due != '0;
    second_hot  = fill ? cand1_hot : cand2_hot;
    cells_cand1 = '0;
    kind_cand1  = '0;
    step_cand1  = '0;
    step2_cand1 = '0;
    cells2      = '0;
    kind2       = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      cells_cand1 = cells_cand1 | (req_r[i].ncells & {NCELLS_W{cand1_hot[i]}});
      kind_cand1  = kind_cand1 | (kind_r[i] & {KINDS{cand1_hot[i]}});
      step_cand1  = step_cand1 | (AFTER_W'(size_r[i]) & {AFTER_W{cand1_hot[i]}});
      step2_cand1 = step2_cand1 | (size2_r[i] & {AFTER_W{cand1_hot[i]}});
      cells2      = cells2 | (req_r[i].ncells & {NCELLS_W{second_hot[i]}});
      kind2       = kind2 | (kind_r[i] & {KINDS{second_hot[i]}});
    end
    cells1     = fill ? fill_cells : cells_cand1;
    kind1      = fill ? fill_hot : kind_cand1;
    step_other = fill ? AFTER_W'(1) << fill_cells : step_cand1;
    step_same  = fill ? AFTER_W'(1) : step2_cand1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      fits_after[i] = ((kind_r[i] & kind1) != '0) ? ((spare_ge[i] & step_same) != '0) :
                                                     ((spare_ge[i] & step_other) != '0);
    end
    take1 = fill || ((cand1_hot & fits_alone) != '0);
    take2 = take1 ? ((second_hot & fits_after) != '0) : ((second_hot & fits_alone) != '0);
  end

  // Decide every request
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      floor_grant[i] = live[i] && floor_fit[i];
      pick_grant[i] = (take1 && !fill && cand1_hot[i]) || (take2 && second_hot[i]);
      granted_shared[i] = claim_grant[i] || pick_grant[i];
      granted[i] = floor_grant[i] || granted_shared[i];
      denied_shared[i] = wants_shared[i] && !pick_grant[i];
    end
  end

  // Work out whether each arriving request meets a pending deny of its stream. The deny
  // state of the cycle's own decision is patched in at the end, so the compare of numbers
  // is made on registers.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      // Only some request fields are used
      /* verilator lint_off UNUSEDSIGNAL */
      resv_req_t req;
      /* verilator lint_on UNUSEDSIGNAL */
      logic      old_held;
      logic      denied_held;
      logic      same_stream;
      req = i_resv_req[i];
      old_held = deny_r[i][req.vc][req.cls].valid &&
                 !(req.retry && (req.seq == deny_r[i][req.vc][req.cls].seq));
      denied_held = !(req.retry && (req.seq == req_r[i].seq));
      same_stream = req_r[i].valid && !held[i] && (req_r[i].vc == req.vc) &&
                    (req_r[i].cls == req.cls);
      if (same_stream) begin
        held_nxt_req[i] = req.valid && !granted[i] && denied_held;
      end else begin
        held_nxt_req[i] = req.valid && old_held;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_nxt_req;
    end
  end

  // Register the space of TLPs that left, then sum it per pool
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RETURNS; r++) begin
        ret_r[r] <= '0;
      end
    end else begin
      for (int r = 0; r < RETURNS; r++) begin
        ret_r[r].floor  <= '0;
        ret_r[r].kind   <= '0;
        ret_r[r].ncells <= i_ret_meta[r].ncells;
        if (i_ret_valid[r] && i_ret_meta[r].pool) begin
          ret_r[r].kind <= KINDS'(1) << kind_of(i_ret_meta[r].vc, i_ret_meta[r].cls);
        end
        if (i_ret_valid[r] && !i_ret_meta[r].pool) begin
          ret_r[r].floor <= NUM_PORTS'(1) << i_ret_meta[r].src[IDX_W-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      ret_floor[i] = '0;
    end
    for (int k = 0; k < KINDS; k++) begin
      ret_kind[k] = '0;
    end
    for (int r = 0; r < RETURNS; r++) begin
      for (int k = 0; k < KINDS; k++) begin
        ret_kind[k] = ret_kind[k] + (RET_W'(ret_r[r].ncells) & {RET_W{ret_r[r].kind[k]}});
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        ret_floor[i] = ret_floor[i] +
                       ((FLOOR_W + 2)'(ret_r[r].ncells) & {(FLOOR_W + 2){ret_r[r].floor[i]}});
      end
    end
  end

  // Register the space that comes back to the pool: returned TLPs a cycle after they arrive,
  // and claims that close without their cells being taken. A (VC, class) gets room twice for
  // its own cells and once for others', because its own count falls as the free count rises.
  // A claim closed before its fill gives back the room it kept out.
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      drop_filled[k]   = retire[k] && !claim_used[k] && (claim_filled[k] || fill_hot[k]);
      drop_unfilled[k] = retire[k] && !claim_used[k] && !(claim_filled[k] || fill_hot[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < KINDS; k++) begin
        back_kind_r[k] <= '0;
        unkept_r[k]    <= '0;
      end
    end else begin
      for (int k = 0; k < KINDS; k++) begin
        back_kind_r[k] <= ret_kind[k] + (drop_filled[k] ? RET_W'(claim_cells[k]) : '0);
        unkept_r[k]    <= drop_unfilled[k] ? claim_cells[k] : '0;
      end
    end
  end

  // Sum the space given back over every pool, from registers
  always_comb begin
    back_all = '0;
    for (int k = 0; k < KINDS; k++) begin
      back_all = back_all + (RET_W + 3)'(back_kind_r[k]);
    end
  end

  // Update the pool: the free count and the held counts at once, for the checks, and the
  // rooms with the takes a cycle late
  always_comb begin
    begin
      logic [POOL_W-1:0] base;
      base = free_r + POOL_W'(back_all);
      case ({
        take2, take1
      })
        2'b01:   free_nxt = base - POOL_W'(cells1);
        2'b10:   free_nxt = base - POOL_W'(cells2);
        2'b11:   free_nxt = base - POOL_W'(cells1) - POOL_W'(cells2);
        default: free_nxt = base;
      endcase
    end
    for (int k = 0; k < KINDS; k++) begin
      logic signed [ ROOM_W-1:0] base;
      logic        [TAKEN_W-1:0] step1;
      logic        [TAKEN_W-1:0] step2;
      logic        [TAKEN_W-1:0] step12;
      logic        [ POOL_W-1:0] used_base;
      logic        [ POOL_W-1:0] used1;
      logic        [ POOL_W-1:0] used2;

      // The last cycle's takes, returns and claims, all from registers. An appointment keeps
      // its claim out of the room twice until the fill.
      base = room_r[k] - signed'(ROOM_W'(taken_r[k])) + signed'(ROOM_W'(back_all)) +
             signed'(ROOM_W'(back_kind_r[k])) + signed'(ROOM_W'({unkept_r[k], 1'b0}));
      if (appoint[k]) begin
        base = base - signed'(ROOM_W'({appoint_cells[k], 1'b0}));
      end
      room_nxt[k] = base;

      // A take costs its own (VC, class) twice its cells and the others once. A fill costs
      // its own nothing, because its cells were already kept out. The cost is registered and
      // taken off in the next cycle, so that no wide adder follows the fit.
      step1 = kind1[k] ? (fill ? '0 : TAKEN_W'({cells1, 1'b0})) : TAKEN_W'(cells1);
      step2 = kind2[k] ? TAKEN_W'({cells2, 1'b0}) : TAKEN_W'(cells2);
      step12 = step1 + step2;
      case ({
        take2, take1
      })
        2'b01:   taken_nxt[k] = step1;
        2'b10:   taken_nxt[k] = step2;
        2'b11:   taken_nxt[k] = step12;
        default: taken_nxt[k] = '0;
      endcase

      used_base = used_r[k] - POOL_W'(back_kind_r[k]);
      used1 = kind1[k] ? POOL_W'(cells1) : '0;
      used2 = kind2[k] ? POOL_W'(cells2) : '0;
      case ({
        take2, take1
      })
        2'b01:   used_nxt[k] = used_base + used1;
        2'b10:   used_nxt[k] = used_base + used2;
        2'b11:   used_nxt[k] = used_base + used1 + used2;
        default: used_nxt[k] = used_base;
      endcase
    end
  end

  // Update the accounting
  always_comb begin
    floor_used_nxt  = floor_used_r;
    outstanding_nxt = outstanding_r;
    deny_nxt        = deny_r;
    next_grant_nxt  = next_grant_r;
    rr_mask_nxt     = rr_mask_r;

    // Take granted space
    for (int i = 0; i < NUM_PORTS; i++) begin
      // Only some request fields are used
      /* verilator lint_off UNUSEDSIGNAL */
      resv_req_t req;
      /* verilator lint_on UNUSEDSIGNAL */
      req = req_r[i];
      if (granted[i]) begin
        outstanding_nxt[i][req.vc][req.cls] = outstanding_nxt[i][req.vc][req.cls] + 1'b1;
        deny_nxt[i][req.vc][req.cls].valid  = 1'b0;
        next_grant_nxt[i][req.vc][req.cls]  = req.seq + 1'b1;
      end else if (req.valid && !held[i]) begin
        deny_nxt[i][req.vc][req.cls].valid = 1'b1;
        deny_nxt[i][req.vc][req.cls].seq   = req.seq;
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      floor_used_nxt[i] = floor_used_r[i] - FLOOR_W'(ret_floor[i]) +
                          (floor_grant[i] ? FLOOR_W'(req_r[i].ncells) : '0);
    end

    // Count releases against the stream
    for (int r = 0; r < RELEASES; r++) begin
      // Only the accounting fields of the metadata are used
      /* verilator lint_off UNUSEDSIGNAL */
      cell_meta_t meta;
      /* verilator lint_on UNUSEDSIGNAL */
      meta = i_rel_meta[r];
      if (i_rel_valid[r]) begin
        outstanding_nxt[meta.src[IDX_W-1:0]][meta.vc][meta.cls] =
            outstanding_nxt[meta.src[IDX_W-1:0]][meta.vc][meta.cls] - 1'b1;
      end
    end

    // Rotate the candidate priority past the first candidate
    if (cand1_found) begin
      rr_mask_nxt = ~((cand1_hot << 1) - 1'b1);
    end
  end

  assign o_next_grant = next_grant_r;

  // Build the answers
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      rsp_now[i].valid = req_r[i].valid;
      rsp_now[i].grant = granted[i];
      rsp_now[i].pool  = granted_shared[i];
      rsp_now[i].vc    = req_r[i].vc;
      rsp_now[i].cls   = req_r[i].cls;
      rsp_now[i].seq   = req_r[i].seq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r <= '1;
      free_r    <= POOL_W'(SHARED_CELLS);
      for (int i = 0; i < NUM_PORTS; i++) begin
        floor_used_r[i] <= '0;
        rsp_d_r[i]      <= '0;
        o_resv_rsp[i]   <= '0;
        for (int v = 0; v < NUM_VCS; v++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            outstanding_r[i][v][c] <= '0;
            deny_r[i][v][c]        <= '0;
            next_grant_r[i][v][c]  <= '0;
          end
        end
      end
      for (int k = 0; k < KINDS; k++) begin
        used_r[k]  <= '0;
        room_r[k]  <= ROOM_W'(SHARED_CELLS);
        taken_r[k] <= '0;
      end
    end else begin
      rr_mask_r     <= rr_mask_nxt;
      free_r        <= free_nxt;
      used_r        <= used_nxt;
      room_r        <= room_nxt;
      taken_r       <= taken_nxt;
      floor_used_r  <= floor_used_nxt;
      outstanding_r <= outstanding_nxt;
      deny_r        <= deny_nxt;
      next_grant_r  <= next_grant_nxt;
      rsp_d_r       <= rsp_now;
      o_resv_rsp    <= rsp_d_r;
    end
  end

`ifdef FORMAL
  // The buffer returns only cells that it holds: shared cells of TLPs granted to their
  // (VC, class), less those already on their way back, and floor cells of their source
  always_comb begin
    if (i_rst_n) begin
      for (int k = 0; k < KINDS; k++) begin
        assume (int'(ret_kind[k]) + int'(back_kind_r[k]) +
                (claim_filled[k] ? int'(claim_cells[k]) : 0) <= int'(used_r[k]));
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        assume (ret_floor[i] <= (FLOOR_W + 2)'(floor_used_r[i]));
      end
    end
  end

  // The checks below as immediate assertions, for the proof
  always_ff @(posedge i_clk) begin
    int   used_total;
    int   claim_kept [KINDS];
    logic claimed;
    used_total = 0;
    for (int k = 0; k < KINDS; k++) begin
      used_total = used_total + int'(used_r[k]);
      claim_kept[k] = ((claim_open[k] && !claim_filled[k]) ? 2 * int'(claim_cells[k]) : 0) +
                      2 * int'(unkept_r[k]);
    end
    if (i_rst_n) begin
      assert (used_total + int'(free_r) == SHARED_CELLS);
      assert (int'(free_r) <= SHARED_CELLS);
      for (int k = 0; k < KINDS; k++) begin
        assert (int'(room_now[k]) == int'(free_r) - int'(used_r[k]) - claim_kept[k]);
        assert (!taken_r[k][TAKEN_W-1]);
        assert (int'(used_r[k]) >= int'(back_kind_r[k]) +
                (claim_filled[k] ? int'(claim_cells[k]) : 0));
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        assert (floor_used_r[i] <= FLOOR_W'(RESEQ_FLOOR));
      end

      // Registered request fields agree with each other, which the induction needs
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (req_r[i].valid) begin
          assert (req_r[i].cls != tlp_class_e'(2'd3));
          assert (kind_r[i] == KINDS'(1) << kind_of(req_r[i].vc, req_r[i].cls));
          assert (size_r[i] == SIZES'(1) << req_r[i].ncells);
          assert (size2_r[i] == AFTER_W'(1) << {req_r[i].ncells, 1'b0});
          assert (floor_fit_r[i] == ((FLOOR_W + 1)'(floor_used_r[i]) +
                                     (FLOOR_W + 1)'(req_r[i].ncells) <=
                                     (FLOOR_W + 1)'(RESEQ_FLOOR)));
          claimed = 1'b0;
          for (int k = 0; k < KINDS; k++) begin
            claimed = claimed | (kind_r[i][k] && claim[k][i]);
          end
          assert (claimed_r[i] == claimed);
        end
      end
      for (int r = 0; r < RETURNS; r++) begin
        assert ((ret_r[r].kind & (ret_r[r].kind - 1'b1)) == '0);
        assert ((ret_r[r].floor & (ret_r[r].floor - 1'b1)) == '0);
        assert (ret_r[r].kind == '0 || ret_r[r].floor == '0);
        assert (ret_r[r].ncells <= NCELLS_W'(MAX_TLP_CELLS));
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // Pool accounting in wide integers
  int used_total;
  int claim_kept [KINDS];
  always_comb begin
    used_total = 0;
    for (int k = 0; k < KINDS; k++) begin
      used_total = used_total + int'(used_r[k]);
      claim_kept[k] = ((claim_open[k] && !claim_filled[k]) ? 2 * int'(claim_cells[k]) : 0) +
                      2 * int'(unkept_r[k]);
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_chk
    a_floor_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      floor_used_r[i] <= FLOOR_W'(RESEQ_FLOOR));
    a_claimant_asks_its_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      is_claimant[i] && !floor_fit[i] |-> req_r[i].ncells == mine_cells[i]);
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
        a_window_limit :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          outstanding_r[i][v][c] <= OUT_W'(RESV_WINDOW));
      end
    end
  end
  for (genvar k = 0; k < KINDS; k++) begin : g_kind
    a_room_matches_pool :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(room_now[k]) == int'(free_r) - int'(used_r[k]) - claim_kept[k]);
    a_filled_claim_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !claim_filled[k] || (used_r[k] >= POOL_W'(claim_cells[k])));
  end
  a_pool_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used_total + int'(free_r) == SHARED_CELLS);
  a_free_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_r) <= SHARED_CELLS);
  a_two_takes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      pick_grant
  ) + int'(fill) <= 2);
`endif

endmodule
