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
  localparam int POOL_W = $clog2(SHARED_CELLS + 1);
  localparam int RET_W = $clog2(RETURNS * (1 << NCELLS_W) + 1);

  // Room runs from minus the pool less twice a claim up to the pool, and one cycle's cost to
  // a room, twice two TLPs and twice an appointed claim, stays below 128
  localparam int ROOM_W = POOL_W + 2;
  localparam int TAKEN_W = NCELLS_W + 4;

  // A candidate's spare room after its own cells, and after the first take, one bit wider
  localparam int SPARE_W = ROOM_W + 1;

  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] seq;
  } deny_t;

  // Requests as they arrive, then registered for the decision
  resv_req_t                   arrive_r       [NUM_PORTS];
  logic        [    KINDS-1:0] arrive_kind_r  [NUM_PORTS];
  logic        [NUM_PORTS-1:0] beyond_arrive_r;
  resv_req_t                   req_r          [NUM_PORTS];
  logic        [    KINDS-1:0] kind_r         [NUM_PORTS];
  logic        [NUM_PORTS-1:0] floor_fit_r;
  logic        [NUM_PORTS-1:0] claimed_r;
  logic        [ NCELLS_W-1:0] ncells         [NUM_PORTS];
  logic        [NUM_PORTS-1:0] beyond_r;
  logic        [    KINDS-1:0] kind_in        [NUM_PORTS];
  logic        [NUM_PORTS-1:0] beyond_in;
  logic        [NUM_PORTS-1:0] floor_fit_in;
  logic        [NUM_PORTS-1:0] floor_fit_alone;
  logic        [NUM_PORTS-1:0] floor_fit_after;
  logic        [NUM_PORTS-1:0] claimed_in;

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
  logic        [    KINDS-1:0] claim_kinds_next[NUM_PORTS];
  logic        [    KINDS-1:0] claim_kinds_pick[NUM_PORTS];
  logic        [NUM_PORTS-1:0] claimed_pick;
  logic        [ NCELLS_W-1:0] mine_cells     [NUM_PORTS];
  logic        [ NCELLS_W-1:0] fill_cells;
  logic        [    KINDS-1:0] drop_filled;
  logic        [    KINDS-1:0] floor_retire;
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
  logic        [NUM_PORTS-1:0] cand1_r;
  logic        [NUM_PORTS-1:0] cand2_r;
  logic        [NUM_PORTS-1:0] cand1_nxt;
  logic        [NUM_PORTS-1:0] cand2_nxt;
  logic        [NUM_PORTS-1:0] pick_held;
  logic        [NUM_PORTS-1:0] pick_wants;
  logic        [NUM_PORTS-1:0] first_ahead;
  logic        [NUM_PORTS-1:0] second_ahead;
  logic        [NUM_PORTS-1:0] first_all;
  logic        [NUM_PORTS-1:0] second_all;
  logic                        first_is_ahead;
  logic                        second_is_ahead;
  logic                        wraps;
  logic                        cand1_ok;
  logic                        cand2_ok;
  logic        [    KINDS-1:0] kind_cand1;
  logic        [    KINDS-1:0] kind_cand1_r;
  logic        [    KINDS-1:0] kind_cand2_r;
  logic        [ NCELLS_W-1:0] cells_cand1_r;
  logic        [ NCELLS_W-1:0] cells_cand2_r;
  logic        [    KINDS-1:0] kind_cand2;
  logic        [ NCELLS_W-1:0] cells_cand1;
  logic        [ NCELLS_W-1:0] cells_cand2;
  logic                        fits1;
  logic                        fits2;
  logic                        fits2_after;
  logic                        fits1_after_fill;

  // The two takes from the pool: the first is a claim fill or the first candidate
  logic        [    KINDS-1:0] kind1;
  logic        [    KINDS-1:0] kind2;
  logic        [ NCELLS_W-1:0] cells1;
  logic        [ NCELLS_W-1:0] cells2;
  logic                        take1;
  logic                        take2;

  // Space returned, summed per pool as it arrives
  logic        [  FLOOR_W+1:0] ret_floor      [NUM_PORTS];
  logic        [    RET_W-1:0] ret_kind       [    KINDS];
  logic        [    RET_W+2:0] back_all;
  logic        [    RET_W-1:0] back_kind_r    [    KINDS];
  logic        [ NCELLS_W-1:0] unkept_r       [    KINDS];

  // Answers on their way out
  resv_rsp_t                   rsp_now        [NUM_PORTS];

  // Lowest set bit, by a prefix OR rather than a carry chain
  function automatic logic [NUM_PORTS-1:0] lowest(input logic [NUM_PORTS-1:0] mask);
    logic [NUM_PORTS-1:0] below;
    below = mask << 1;
    for (int step = 1; step < NUM_PORTS; step = step * 2) begin
      below = below | (below << step);
    end
    return mask & ~below;
  endfunction

  // Whether one, and whether two or more, bits are set below each bit, by a parallel prefix
  function automatic logic [1:0][NUM_PORTS-1:0] count_below(input logic [NUM_PORTS-1:0] mask);
    logic [NUM_PORTS-1:0] one;
    logic [NUM_PORTS-1:0] two;
    one = mask << 1;
    two = '0;
    for (int step = 1; step < NUM_PORTS; step = step * 2) begin
      two = two | (two << step) | (one & (one << step));
      one = one | (one << step);
    end
    return {two, one};
  endfunction

  // Whether a sequence number is RESV_WINDOW or more past the next to release. The high parts
  // are compared for equality, with and without the borrow of the low parts, so that no
  // subtract of the whole number is needed.
  localparam int WINDOW_W = $clog2(RESV_WINDOW);

  function automatic logic beyond(input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] next);
    logic                       borrow;
    logic [SEQ_W-WINDOW_W-1:0] next_up;
    borrow  = seq[WINDOW_W-1:0] < next[WINDOW_W-1:0];
    next_up = next[SEQ_W-1:WINDOW_W] + 1'b1;
    return borrow ? (seq[SEQ_W-1:WINDOW_W] != next_up) :
                    (seq[SEQ_W-1:WINDOW_W] != next[SEQ_W-1:WINDOW_W]);
  endfunction

  function automatic int kind_of(input logic [VC_W-1:0] vc, input tlp_class_e cls);
    return int'(vc) * NUM_CLASSES + int'(cls);
  endfunction

  // Fit each registered request into its source's floor, both with and without a floor
  // grant to the request being decided, so that the sums start from registers
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [FLOOR_W+2:0] base;
      base = (FLOOR_W + 3)'(floor_used_r[i]) + (FLOOR_W + 3)'(arrive_r[i].ncells) -
             (FLOOR_W + 3)'(ret_floor[i]);
      floor_fit_alone[i] = base <= (FLOOR_W + 3)'(RESEQ_FLOOR);
      floor_fit_after[i] = base + (FLOOR_W + 3)'(req_r[i].ncells) <= (FLOOR_W + 3)'(RESEQ_FLOOR);
    end
  end

  // Register each request as it arrives, with the window check against the next number to
  // release of that cycle. That number is two cycles old at the decision, which can only deny
  // more, never grant past the window.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        arrive_r[i]      <= '0;
        arrive_kind_r[i] <= '0;
      end
      beyond_arrive_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic [KINDS-1:0] beyond_kind;
        logic [KINDS-1:0] kind;
        for (int v = 0; v < NUM_VCS; v++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            beyond_kind[v*NUM_CLASSES+c] = beyond(i_resv_req[i].seq, i_next_seq[i][v][c]);
          end
        end
        kind = KINDS'(1) << kind_of(i_resv_req[i].vc, i_resv_req[i].cls);
        arrive_r[i] <= i_resv_req[i];
        arrive_kind_r[i] <= kind;
        beyond_arrive_r[i] <= (beyond_kind & kind) != '0;
      end
    end
  end

  // Check each registered request against the floor and the claims that this cycle's
  // decision leaves
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      kind_in[i] = arrive_kind_r[i];
      beyond_in[i] = beyond_arrive_r[i];
      floor_fit_in[i] = floor_grant[i] ? floor_fit_after[i] : floor_fit_alone[i];
      claimed_in[i] = (kind_in[i] & claim_kinds_next[i]) != '0;
      claimed_pick[i] = (kind_in[i] & claim_kinds_pick[i]) != '0;
    end
  end

  // Pick the two shared candidates of the next decision now, round-robin from the source
  // after the last first candidate, and register them, so that the decision starts from the
  // candidates. The pick reads the deny and claim state from registers. A request counts as
  // live unless a deny already pending holds it, and as no claimant unless its source held
  // the claim of that (VC, class) before this cycle and its claimant request is not being
  // decided. A request that the decision of this cycle makes held or a claimant after all
  // stays picked and is not tried, which only wastes its slot.
  always_comb begin
    logic [NUM_PORTS-1:0] ahead;
    logic [1:0][NUM_PORTS-1:0] below_ahead;
    logic [1:0][NUM_PORTS-1:0] below_all;
    for (int i = 0; i < NUM_PORTS; i++) begin
      pick_wants[i] = arrive_r[i].valid && !pick_held[i] && !beyond_in[i] &&
                      !floor_fit_in[i] && !claimed_pick[i];
    end
    ahead = pick_wants & rr_mask_r;
    below_ahead = count_below(ahead);
    below_all = count_below(pick_wants);
    first_ahead = ahead & ~below_ahead[0];
    second_ahead = ahead & below_ahead[0] & ~below_ahead[1];
    first_all = pick_wants & ~below_all[0];
    second_all = pick_wants & below_all[0] & ~below_all[1];

    // The second candidate is the second one ahead of the pointer, or else the first one
    // from the start that is not the first candidate
    first_is_ahead = ahead != '0;
    second_is_ahead = second_ahead != '0;
    wraps = (pick_wants & ~rr_mask_r) != '0;
    cand1_nxt = first_is_ahead ? first_ahead : first_all;
    if (second_is_ahead) begin
      cand2_nxt = second_ahead;
    end else if (first_is_ahead && wraps) begin
      cand2_nxt = first_all;
    end else begin
      cand2_nxt = second_all;
    end

    // Rotate the pointer past the first candidate
    if (ahead != '0) begin
      rr_mask_nxt = below_ahead[0];
    end else if (pick_wants != '0) begin
      rr_mask_nxt = below_all[0];
    end else begin
      rr_mask_nxt = rr_mask_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        req_r[i]  <= '0;
        kind_r[i] <= '0;
      end
      beyond_r    <= '0;
      floor_fit_r <= '0;
      claimed_r   <= '0;
      cand1_r     <= '0;
      cand2_r     <= '0;
    end else begin
      req_r       <= arrive_r;
      kind_r      <= kind_in;
      beyond_r    <= beyond_in;
      floor_fit_r <= floor_fit_in;
      claimed_r   <= claimed_in;
      cand1_r     <= cand1_nxt;
      cand2_r     <= cand2_nxt;
    end
  end

  // Register the fields of the two candidates beside the pick. The fields of every choice
  // are read out before the choice is made, so that the read does not follow the pick.
  function automatic logic [KINDS+NCELLS_W-1:0] fields_of(input logic [NUM_PORTS-1:0] hot);
    logic [KINDS+NCELLS_W-1:0] fields;
    fields = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      fields = fields | ({kind_in[i], arrive_r[i].ncells} & {(KINDS + NCELLS_W){hot[i]}});
    end
    return fields;
  endfunction

  always_ff @(posedge i_clk) begin
    logic [KINDS+NCELLS_W-1:0] first_ahead_fields;
    logic [KINDS+NCELLS_W-1:0] second_ahead_fields;
    logic [KINDS+NCELLS_W-1:0] first_all_fields;
    logic [KINDS+NCELLS_W-1:0] second_all_fields;
    first_ahead_fields = fields_of(first_ahead);
    second_ahead_fields = fields_of(second_ahead);
    first_all_fields = fields_of(first_all);
    second_all_fields = fields_of(second_all);
    {kind_cand1_r, cells_cand1_r} <= first_is_ahead ? first_ahead_fields : first_all_fields;
    if (second_is_ahead) begin
      {kind_cand2_r, cells_cand2_r} <= second_ahead_fields;
    end else if (first_is_ahead && wraps) begin
      {kind_cand2_r, cells_cand2_r} <= first_all_fields;
    end else begin
      {kind_cand2_r, cells_cand2_r} <= second_all_fields;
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
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int k = 0; k < KINDS; k++) begin
        claim_kinds_next[i][k] = claim_next[k][i];
        claim_kinds_pick[i][k] = claim[k][i] && !(is_claimant[i] && kind_r[i][k]);
      end
    end
  end

  // Sort every request
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      ncells[i] = req_r[i].ncells;
      held[i] = req_r[i].valid && held_r[i];
      live[i] = req_r[i].valid && !held_r[i] && !beyond_r[i];
      floor_fit[i] = floor_fit_r[i];
      is_claimant[i] = live[i] && claimed_r[i];

      // A claimant takes the cells filled for it, in this cycle or earlier, and no others
      claim_grant[i] = is_claimant[i] && !floor_fit[i] &&
                       ((claim_kinds[i] & (claim_filled | fill_hot)) != '0) &&
                       (req_r[i].ncells == mine_cells[i]);
      claimant_done[i] = is_claimant[i] && (floor_fit[i] || claim_grant[i]);
      wants_shared[i] = live[i] && !floor_fit[i] && !is_claimant[i];
    end
  end

  // Read the two candidates from their registered picks. A candidate that is held or a
  // claimant after all is not tried.
  always_comb begin
    kind_cand1  = kind_cand1_r;
    kind_cand2  = kind_cand2_r;
    cells_cand1 = cells_cand1_r;
    cells_cand2 = cells_cand2_r;
    cand1_ok = (cand1_r & wants_shared) != '0;
    cand2_ok = (cand2_r & wants_shared) != '0;
  end

  // Whether the room covers the claim, room_r at least taken_r
  localparam int COVER_W = (ROOM_W > TAKEN_W ? ROOM_W : TAKEN_W) + 1;

  function automatic logic room_covers(input logic signed [ROOM_W-1:0] room,
                                       input logic [TAKEN_W-1:0] taken);
    return COVER_W'(room) >= signed'(COVER_W'(taken));
  endfunction

  // Take off the last cycle's takes, which wait in a register of their own
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      room_now[k] = room_r[k] - signed'(ROOM_W'(taken_r[k]));
    end
  end

  // Find the claims whose claimant the floor takes in this cycle. Such a claim retires
  // unused, so it is not filled, and what it kept out goes back to the pool. A claim retires
  // in no other way without its cells being used.
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      floor_retire[k] = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        floor_retire[k] = floor_retire[k] ||
            (claim[k][i] && kind_r[i][k] && is_claimant[i] && floor_fit[i]);
      end
    end
  end

  // Fill a claim once its (VC, class) has room for it, whether or not its claimant asks in
  // that cycle, so that other requests cannot take that room before the claimant's next try
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      fill_due[k] = claim_open[k] && !claim_filled[k] && !floor_retire[k] &&
          room_covers(room_r[k], taken_r[k]);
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

  // Fit the two candidates. A candidate's spare room is its room less the last cycle's takes
  // and less twice its own cells, and the second candidate is also checked against its spare
  // less the first candidate's share. A fill takes the first of the two takes, and the first
  // candidate then moves to the second. A candidate behind a fill of its own (VC, class)
  // keeps its room, because the fill only moves the claim's cells into the held cells.
  always_comb begin
    logic signed [ ROOM_W-1:0] room1;
    logic signed [ ROOM_W-1:0] room2;
    logic        [TAKEN_W-1:0] taken1;
    logic        [TAKEN_W-1:0] taken2;
    logic signed [SPARE_W-1:0] spare1;
    logic signed [SPARE_W-1:0] spare2;
    logic        [TAKEN_W-1:0] share1;
    logic        [  KINDS-1:0] behind_fill;
    room1  = '0;
    room2  = '0;
    taken1 = '0;
    taken2 = '0;
    for (int k = 0; k < KINDS; k++) begin
      room1  = room1 | (room_r[k] & {ROOM_W{kind_cand1[k]}});
      room2  = room2 | (room_r[k] & {ROOM_W{kind_cand2[k]}});
      taken1 = taken1 | (taken_r[k] & {TAKEN_W{kind_cand1[k]}});
      taken2 = taken2 | (taken_r[k] & {TAKEN_W{kind_cand2[k]}});
    end
    spare1 = SPARE_W'(room1) - signed'(SPARE_W'(taken1)) -
             signed'(SPARE_W'({cells_cand1, 1'b0}));
    spare2 = SPARE_W'(room2) - signed'(SPARE_W'(taken2)) -
             signed'(SPARE_W'({cells_cand2, 1'b0}));
    share1 = (kind_cand1 == kind_cand2) ? TAKEN_W'({cells_cand1, 1'b0}) :
                                          TAKEN_W'(cells_cand1);
    fits1 = spare1 >= 0;
    fits2 = spare2 >= 0;
    fits2_after = spare2 >= signed'(SPARE_W'(share1));
    for (int k = 0; k < KINDS; k++) begin
      behind_fill[k] = kind_cand1[k] ? fits1 : (spare1 >= signed'(SPARE_W'(claim_cells[k])));
    end
    fits1_after_fill = (behind_fill & fill_hot) != '0;

    fill   = fill_due != '0;
    take1  = fill || (cand1_ok && fits1);
    take2  = fill ? (cand1_ok && fits1_after_fill) : (cand2_ok && (take1 ? fits2_after : fits2));
    cells1 = fill ? fill_cells : cells_cand1;
    kind1  = fill ? fill_hot : kind_cand1;
    cells2 = fill ? cells_cand1 : cells_cand2;
    kind2  = fill ? kind_cand1 : kind_cand2;
  end

  // Decide every request
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      floor_grant[i] = live[i] && floor_fit[i];
      pick_grant[i] = (take1 && !fill && cand1_r[i]) ||
                      (take2 && (fill ? cand1_r[i] : cand2_r[i]));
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
      req = arrive_r[i];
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
      pick_held[i] = !same_stream && old_held;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_nxt_req;
    end
  end

  // Sum the space of TLPs that left per pool as it arrives, and register the sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        ret_floor[i] <= '0;
      end
      for (int k = 0; k < KINDS; k++) begin
        ret_kind[k] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic [FLOOR_W+1:0] sum;
        sum = '0;
        for (int r = 0; r < RETURNS; r++) begin
          if (i_ret_valid[r] && !i_ret_meta[r].pool && (i_ret_meta[r].src[IDX_W-1:0] == IDX_W'(i))) begin
            sum = sum + (FLOOR_W + 2)'(i_ret_meta[r].ncells);
          end
        end
        ret_floor[i] <= sum;
      end
      for (int k = 0; k < KINDS; k++) begin
        logic [RET_W-1:0] sum;
        sum = '0;
        for (int r = 0; r < RETURNS; r++) begin
          if (i_ret_valid[r] && i_ret_meta[r].pool &&
              (kind_of(i_ret_meta[r].vc, i_ret_meta[r].cls) == k)) begin
            sum = sum + RET_W'(i_ret_meta[r].ncells);
          end
        end
        ret_kind[k] <= sum;
      end
    end
  end

  // Register the space that comes back to the pool: returned TLPs a cycle after they arrive,
  // and claims that close without their cells being taken. A (VC, class) gets room twice for
  // its own cells and once for others', because its own count falls as the free count rises.
  // A claim closed before its fill gives back the room it kept out.
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      drop_filled[k]   = floor_retire[k] && claim_filled[k];
      drop_unfilled[k] = floor_retire[k] && !claim_filled[k];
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

      // The last cycle's takes, returns and claims, all from registers
      base = room_r[k] - signed'(ROOM_W'(taken_r[k])) + signed'(ROOM_W'(back_all)) +
             signed'(ROOM_W'(back_kind_r[k])) + signed'(ROOM_W'({unkept_r[k], 1'b0}));
      room_nxt[k] = base;

      // A take costs its own (VC, class) twice its cells and the others once. A fill costs
      // its own nothing, because its cells were already kept out. An appointment keeps its
      // claim out of the room twice until the fill. The cost is registered and taken off in
      // the next cycle, so that no wide adder follows the fit or the appointment.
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
      if (appoint[k]) begin
        taken_nxt[k] = taken_nxt[k] + TAKEN_W'({appoint_cells[k], 1'b0});
      end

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

    // Take granted space
    for (int i = 0; i < NUM_PORTS; i++) begin
      // Only some request fields are used
      /* verilator lint_off UNUSEDSIGNAL */
      resv_req_t req;
      /* verilator lint_on UNUSEDSIGNAL */
      req = req_r[i];
      if (req.valid && !held[i]) begin
        deny_nxt[i][req.vc][req.cls].valid = !granted[i];
        deny_nxt[i][req.vc][req.cls].seq   = req.seq;
      end
      if (granted[i]) begin
        outstanding_nxt[i][req.vc][req.cls] = outstanding_nxt[i][req.vc][req.cls] + 1'b1;
        next_grant_nxt[i][req.vc][req.cls]  = req.seq + 1'b1;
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
      o_resv_rsp    <= rsp_now;
    end
  end

`ifdef FORMAL
  // The buffer returns only cells that it holds: shared cells of TLPs granted to their
  // (VC, class), less those already on their way back, and floor cells of their source
  always_comb begin
    if (i_rst_n) begin
      for (int k = 0; k < KINDS; k++) begin
        assume ((POOL_W + 2)'(ret_kind[k]) + (POOL_W + 2)'(back_kind_r[k]) +
                (claim_filled[k] ? (POOL_W + 2)'(claim_cells[k]) : '0) <=
                (POOL_W + 2)'(used_r[k]));
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        assume (ret_floor[i] <= (FLOOR_W + 2)'(floor_used_r[i]));
      end
    end
  end

  // The checks below as immediate assertions on the current state, for the proof. They are
  // written in widths that hold every sum, which keeps the proof's arithmetic small.
  localparam int CHECK_W = POOL_W + 4;

  always_comb begin
    logic        [CHECK_W-1:0] used_total;
    logic signed [CHECK_W-1:0] claim_kept [KINDS];
    logic                      claimed;
    used_total = '0;
    claimed = 1'b0;
    for (int k = 0; k < KINDS; k++) begin
      used_total = used_total + CHECK_W'(used_r[k]);
      claim_kept[k] = ((claim_open[k] && !claim_filled[k]) ?
                       signed'(CHECK_W'({claim_cells[k], 1'b0})) : '0) +
                      signed'(CHECK_W'({unkept_r[k], 1'b0}));
    end
    if (i_rst_n) begin
      assert (used_total + CHECK_W'(free_r) == CHECK_W'(SHARED_CELLS));
      assert (free_r <= POOL_W'(SHARED_CELLS));
      for (int k = 0; k < KINDS; k++) begin
        assert (CHECK_W'(room_now[k]) == signed'(CHECK_W'(free_r)) -
                signed'(CHECK_W'(used_r[k])) - claim_kept[k]);
        assert (!taken_r[k][TAKEN_W-1]);
        assert (CHECK_W'(used_r[k]) >= CHECK_W'(back_kind_r[k]) +
                (claim_filled[k] ? CHECK_W'(claim_cells[k]) : '0));
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        assert (floor_used_r[i] <= FLOOR_W'(RESEQ_FLOOR));
      end

      // Registered request fields agree with each other, which the induction needs
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (req_r[i].valid) begin
          assert (req_r[i].cls != tlp_class_e'(2'd3));
          assert (kind_r[i] == KINDS'(1) << kind_of(req_r[i].vc, req_r[i].cls));
          assert (floor_fit_r[i] == ((FLOOR_W + 1)'(floor_used_r[i]) +
                                     (FLOOR_W + 1)'(req_r[i].ncells) <=
                                     (FLOOR_W + 1)'(RESEQ_FLOOR)));
          claimed = 1'b0;
          for (int k = 0; k < KINDS; k++) begin
            claimed = claimed | (kind_r[i][k] && claim[k][i]);
          end
          assert (claimed_r[i] == claimed);
        end
        if (arrive_r[i].valid) begin
          assert (arrive_r[i].cls != tlp_class_e'(2'd3));
          assert (arrive_kind_r[i] == KINDS'(1) << kind_of(arrive_r[i].vc, arrive_r[i].cls));
        end
        if (cand1_r[i]) begin
          assert (req_r[i].valid && kind_cand1_r == kind_r[i] && cells_cand1_r == req_r[i].ncells);
        end
        if (cand2_r[i]) begin
          assert (req_r[i].valid && kind_cand2_r == kind_r[i] && cells_cand2_r == req_r[i].ncells);
        end
        if (req_r[i].valid) begin
          assert (req_r[i].ncells != '0 && req_r[i].ncells <= NCELLS_W'(MAX_TLP_CELLS));
        end
        if (arrive_r[i].valid) begin
          assert (arrive_r[i].ncells != '0 && arrive_r[i].ncells <= NCELLS_W'(MAX_TLP_CELLS));
        end
        assert (ret_floor[i] <= (FLOOR_W + 2)'(RETURNS * MAX_TLP_CELLS));
      end
      for (int k = 0; k < KINDS; k++) begin
        assert (taken_r[k] <= TAKEN_W'(6 * MAX_TLP_CELLS));
        assert (unkept_r[k] <= NCELLS_W'(MAX_TLP_CELLS));
        assert (ret_kind[k] <= RET_W'(RETURNS * MAX_TLP_CELLS));
      end
      assert ((cand1_r & (cand1_r - 1'b1)) == '0);
      assert ((cand2_r & (cand2_r - 1'b1)) == '0);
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
    a_pick_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!cand1_r[i] || (req_r[i].valid && kind_cand1_r == kind_r[i] &&
                       cells_cand1_r == req_r[i].ncells)) &&
      (!cand2_r[i] || (req_r[i].valid && kind_cand2_r == kind_r[i] &&
                       cells_cand2_r == req_r[i].ncells)));
    a_request_sizes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!req_r[i].valid || (req_r[i].ncells != '0 &&
                           req_r[i].ncells <= NCELLS_W'(MAX_TLP_CELLS))) &&
      (!arrive_r[i].valid || (arrive_r[i].ncells != '0 &&
                              arrive_r[i].ncells <= NCELLS_W'(MAX_TLP_CELLS))) &&
      ret_floor[i] <= (FLOOR_W + 2)'(RETURNS * MAX_TLP_CELLS));
    a_request_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!req_r[i].valid || (req_r[i].cls != tlp_class_e'(2'd3) &&
                           kind_r[i] == KINDS'(1) << kind_of(req_r[i].vc, req_r[i].cls))) &&
      (!arrive_r[i].valid || (arrive_r[i].cls != tlp_class_e'(2'd3) &&
                              arrive_kind_r[i] == KINDS'(1) << kind_of(arrive_r[i].vc, arrive_r[i].cls))));
    a_request_checks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !req_r[i].valid || (floor_fit_r[i] == ((FLOOR_W + 1)'(floor_used_r[i]) +
                                             (FLOOR_W + 1)'(req_r[i].ncells) <=
                                             (FLOOR_W + 1)'(RESEQ_FLOOR)) &&
                          claimed_r[i] == ((kind_r[i] & claim_kinds[i]) != '0)));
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
      int'(used_r[k]) >= int'(back_kind_r[k]) + (claim_filled[k] ? int'(claim_cells[k]) : 0));
    a_takes_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken_r[k] <= TAKEN_W'(6 * MAX_TLP_CELLS) && unkept_r[k] <= NCELLS_W'(MAX_TLP_CELLS) &&
      ret_kind[k] <= RET_W'(RETURNS * MAX_TLP_CELLS));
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
  a_picks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(cand1_r) && $onehot0(cand2_r) && (cand1_r & cand2_r) == '0 &&
    (cand2_r == '0 || cand1_r != '0));
  for (genvar k = 0; k < KINDS; k++) begin : g_retire
    a_unused_retire_by_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      floor_retire[k] == (retire[k] && !claim_used[k]));
  end
`endif

endmodule
