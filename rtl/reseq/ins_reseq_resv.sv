// Reorder-buffer reservations
module ins_reseq_resv
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS    = MAX_PORTS,
    parameter  int SHARED_CELLS = 67,
    parameter  int DATA_CAP     = 13,
    parameter  int NP_CAP       = 2,
    parameter  int RETURNS      = 4,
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
  localparam int TAKEN_W = NCELLS_W + 1;
  localparam int FITS_W = 2 * SIZES - 1;
  localparam int THERMO_W = FITS_W + 2 * SIZES - 2;

  // Free space runs from minus a claim to the cap, and is compared with up to THERMO_W
  localparam int CAP_MAX = (DATA_CAP > NP_CAP) ? DATA_CAP : NP_CAP;
  localparam int FREE_W = $clog2(CAP_MAX + THERMO_W + 1) + 1;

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
  resv_req_t                   req_r            [NUM_PORTS];
  logic        [    KINDS-1:0] kind_r           [NUM_PORTS];
  logic        [    SIZES-1:0] size_r           [NUM_PORTS];
  logic        [NUM_PORTS-1:0] beyond_r;
  logic        [NUM_PORTS-1:0] large_r;

  // Accounting state. Free space per (VC, class) is the cap less the cells granted and the
  // cells held for its claimant, so it goes negative while a claimant waits. The last
  // cycle's picks are still in taken_r.
  logic        [  FLOOR_W-1:0] floor_used_r     [NUM_PORTS];
  logic        [  FLOOR_W-1:0] floor_used_nxt   [NUM_PORTS];
  logic signed [   FREE_W-1:0] free_r           [    KINDS];
  logic signed [   FREE_W-1:0] free_nxt         [    KINDS];
  logic signed [   FREE_W-1:0] free_now         [    KINDS];
  logic        [ THERMO_W-1:0] free_ge_r        [    KINDS];
  logic        [ THERMO_W-1:0] free_ge_nxt      [    KINDS];
  logic        [   FITS_W-1:0] free_ge          [    KINDS];
  logic        [  TAKEN_W-1:0] taken_r          [    KINDS];
  logic        [  TAKEN_W-1:0] taken_nxt        [    KINDS];
  logic        [  TAKEN_W-1:0] cells12;
  logic        [    OUT_W-1:0] outstanding_r    [NUM_PORTS] [  NUM_VCS] [NUM_CLASSES];
  logic        [    OUT_W-1:0] outstanding_nxt  [NUM_PORTS] [  NUM_VCS] [NUM_CLASSES];
  deny_t                       deny_r           [NUM_PORTS] [  NUM_VCS] [NUM_CLASSES];
  deny_t                       deny_nxt         [NUM_PORTS] [  NUM_VCS] [NUM_CLASSES];
  logic        [    SEQ_W-1:0] next_grant_r     [NUM_PORTS] [  NUM_VCS] [NUM_CLASSES];
  logic        [    SEQ_W-1:0] next_grant_nxt   [NUM_PORTS] [  NUM_VCS] [NUM_CLASSES];
  logic        [NUM_PORTS-1:0] rr_mask_r;
  logic        [NUM_PORTS-1:0] rr_mask_nxt;

  // Claimant per (VC, class), one-hot over sources, and the sources waiting to become one
  logic        [NUM_PORTS-1:0] claim_r          [    KINDS];
  logic        [NUM_PORTS-1:0] claim_nxt        [    KINDS];
  logic        [    KINDS-1:0] claim_stale_r;
  logic        [    KINDS-1:0] claim_stale_nxt;
  logic        [NUM_PORTS-1:0] waiting_r        [    KINDS];
  logic        [NUM_PORTS-1:0] waiting_nxt      [    KINDS];
  logic        [ NCELLS_W-1:0] waiting_cells_r  [    KINDS] [NUM_PORTS];
  logic        [ NCELLS_W-1:0] waiting_cells_nxt[    KINDS] [NUM_PORTS];
  logic        [ NCELLS_W-1:0] claim_cells_r    [    KINDS];
  logic        [ NCELLS_W-1:0] claim_cells_nxt  [    KINDS];
  logic        [ NCELLS_W-1:0] appoint_cells    [    KINDS];
  logic        [NUM_PORTS-1:0] appoint_mask_r   [    KINDS];
  logic        [NUM_PORTS-1:0] appoint_mask_nxt [    KINDS];
  logic        [NUM_PORTS-1:0] appoint_hot      [    KINDS];
  logic        [    KINDS-1:0] appoint;
  logic        [    KINDS-1:0] retire;
  logic        [NUM_PORTS-1:0] claimant_kind    [    KINDS];

  // Decision signals
  logic        [NUM_PORTS-1:0] held;
  logic        [NUM_PORTS-1:0] held_r;
  logic        [NUM_PORTS-1:0] held_nxt;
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
  logic        [NUM_PORTS-1:0] pick1_hot;
  logic        [NUM_PORTS-1:0] pick2_hot;
  logic                        pick1_found;
  logic        [    KINDS-1:0] kind1;
  logic        [    KINDS-1:0] kind2;
  logic        [ NCELLS_W-1:0] cells1;
  logic        [ NCELLS_W-1:0] cells2;
  logic                        fit1;
  logic                        fit2;
  logic        [NUM_PORTS-1:0] fits_alone;
  logic        [NUM_PORTS-1:0] fits_after;
  logic        [    SIZES-1:0] spare_ge         [NUM_PORTS];

  // Space returned, registered as it arrives and summed in the cycle that applies it
  ret_t                        ret_r            [  RETURNS];
  logic        [  FLOOR_W+1:0] ret_floor        [NUM_PORTS];
  logic        [   FREE_W-1:0] ret_kind         [    KINDS];

  // Answers on their way out
  resv_rsp_t                   rsp_now          [NUM_PORTS];
  resv_rsp_t                   rsp_d_r          [NUM_PORTS];

  function automatic logic [NUM_PORTS-1:0] lowest(input logic [NUM_PORTS-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic int kind_of(input logic [VC_W-1:0] vc, input tlp_class_e cls);
    return int'(vc) * NUM_CLASSES + int'(cls);
  endfunction

  function automatic bit kind_np(input int k);
    return (k % NUM_CLASSES) == int'(CLS_NP);
  endfunction

  function automatic logic signed [FREE_W-1:0] cap_of(input int k);
    return kind_np(k) ? FREE_W'(NP_CAP) : FREE_W'(DATA_CAP);
  endfunction

  // Register the requests, with the window check made on arrival. The next number to
  // release is then a cycle old, which can only deny more, never grant past the window.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        req_r[i]  <= '0;
        kind_r[i] <= '0;
        size_r[i] <= '0;
      end
      beyond_r <= '0;
      large_r  <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic [SEQ_W-1:0] ahead;
        ahead = i_resv_req[i].seq - i_next_seq[i][i_resv_req[i].vc][i_resv_req[i].cls];
        req_r[i] <= i_resv_req[i];
        kind_r[i] <= KINDS'(1) << kind_of(i_resv_req[i].vc, i_resv_req[i].cls);
        size_r[i] <= SIZES'(1) << i_resv_req[i].ncells;
        beyond_r[i] <= (ahead >= SEQ_W'(RESV_WINDOW));
        large_r[i] <= i_resv_req[i].ncells >
                      NCELLS_W'((i_resv_req[i].cls == CLS_NP) ? NP_CAP : DATA_CAP);
      end
    end
  end

  // Take off the cells of the last cycle's picks. The checks only ask whether the free space
  // covers a few cells, so they read a registered vector of free_r >= j shifted by the cells
  // taken, and the subtraction itself only feeds the update.
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      free_now[k] = free_r[k] - signed'(FREE_W'(taken_r[k]));
      free_ge[k] = FITS_W'(free_ge_r[k] >> taken_r[k]);
      free_ge_nxt[k] = '0;
      for (int j = 0; j < THERMO_W; j++) begin
        free_ge_nxt[k][j] = free_nxt[k] >= signed'(FREE_W'(j));
      end
    end
  end

  // Check every request on its own against its floor and the free space of its class
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [  FITS_W-1:0] free;
      logic [   SIZES-1:0] row;
      logic [   SIZES-1:0] floor_room;
      logic [NCELLS_W-1:0] held_cells;
      logic                claimed;
      held[i] = req_r[i].valid && held_r[i];
      live[i] = req_r[i].valid && !held_r[i] && !beyond_r[i];
      for (int m = 0; m < SIZES; m++) begin
        floor_room[m] = (FLOOR_W + 1)'(floor_used_r[i]) + (FLOOR_W + 1)'(m) <=
                        (FLOOR_W + 1)'(RESEQ_FLOOR);
      end
      floor_fit[i] = (size_r[i] & floor_room) != '0;
      free = '0;
      held_cells = '0;
      claimed = 1'b0;
      for (int k = 0; k < KINDS; k++) begin
        free = free | (free_ge[k] & {FITS_W{kind_r[i][k]}});
        held_cells = held_cells | (claim_cells_r[k] & {NCELLS_W{kind_r[i][k]}});
        claimed = claimed | (kind_r[i][k] && claim_r[k][i] && !claim_stale_r[k]);
      end
      row = SIZES'(free >> req_r[i].ncells);
      fits_alone[i] = row[0];
      spare_ge[i] = row;
      is_claimant[i] = live[i] && claimed;

      // A claimant takes the cells held for it, ahead of the two picks
      claim_grant[i] = is_claimant[i] && !floor_fit[i] && free[0] &&
                       (req_r[i].ncells == held_cells);
      wants_shared[i] = live[i] && !floor_fit[i] && !claimed;
    end
  end

  // Pick up to two other shared-pool candidates round-robin
  always_comb begin
    logic [NUM_PORTS-1:0] rest;
    logic [NUM_PORTS-1:0] ahead;
    ahead       = wants_shared & rr_mask_r;
    pick1_hot   = (ahead != '0) ? lowest(ahead) : lowest(wants_shared);
    rest        = wants_shared & ~pick1_hot;
    ahead       = rest & rr_mask_r;
    pick2_hot   = (ahead != '0) ? lowest(ahead) : lowest(rest);
    pick1_found = pick1_hot != '0;
  end

  // Fit the first pick, and the second with and without the first granted. The picks and
  // the first pick's size are one-hot, so that each answer is an AND-OR of its own terms.
  always_comb begin
    logic [SIZES-1:0] size1;
    cells1 = '0;
    cells2 = '0;
    kind1  = '0;
    kind2  = '0;
    size1  = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      cells1 = cells1 | (req_r[i].ncells & {NCELLS_W{pick1_hot[i]}});
      cells2 = cells2 | (req_r[i].ncells & {NCELLS_W{pick2_hot[i]}});
      kind1  = kind1 | (kind_r[i] & {KINDS{pick1_hot[i]}});
      kind2  = kind2 | (kind_r[i] & {KINDS{pick2_hot[i]}});
      size1  = size1 | (size_r[i] & {SIZES{pick1_hot[i]}});
    end
    cells12 = TAKEN_W'(cells1) + TAKEN_W'(cells2);
    for (int i = 0; i < NUM_PORTS; i++) begin
      fits_after[i] = ((kind_r[i] & kind1) != '0) ? ((spare_ge[i] & size1) != '0) : fits_alone[i];
    end
    fit1 = |(pick1_hot & fits_alone);
    fit2 = fit1 ? |(pick2_hot & fits_after) : |(pick2_hot & fits_alone);
  end

  // Decide every request
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      floor_grant[i] = live[i] && floor_fit[i];
      pick_grant[i] = (fit1 && pick1_hot[i]) || (fit2 && pick2_hot[i]);
      granted_shared[i] = claim_grant[i] || pick_grant[i];
      granted[i] = floor_grant[i] || granted_shared[i];
      denied_shared[i] = wants_shared[i] && !pick_grant[i] && !large_r[i];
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
        held_nxt[i] = req.valid && !granted[i] && denied_held;
      end else begin
        held_nxt[i] = req.valid && old_held;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_nxt;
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
        ret_kind[k] = ret_kind[k] + (FREE_W'(ret_r[r].ncells) & {FREE_W{ret_r[r].kind[k]}});
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        ret_floor[i] = ret_floor[i] +
                       ((FLOOR_W + 2)'(ret_r[r].ncells) & {(FLOOR_W + 2){ret_r[r].floor[i]}});
      end
    end
  end

  // Appoint claimants round-robin over the sources denied for shared space. The choice is
  // made from registers only, so a source granted in the same cycle can still be appointed.
  // Such a claim is marked stale and retired in the next cycle, because that source may
  // never ask again. A request of a stale claimant is checked as an ordinary candidate.
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      logic [NUM_PORTS-1:0] ahead;
      logic [NUM_PORTS-1:0] granted_kind;
      ahead = waiting_r[k] & appoint_mask_r[k];
      appoint_hot[k] = (claim_r[k] != '0) ?
          '0 : (ahead != '0) ? lowest(ahead) : lowest(waiting_r[k]);
      appoint[k] = appoint_hot[k] != '0;
      appoint_cells[k] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        appoint_cells[k] = appoint_cells[k] | (waiting_cells_r[k][i] & {NCELLS_W{appoint_hot[k][i]}});
      end
      claim_cells_nxt[k] = appoint[k] ? appoint_cells[k] : claim_cells_r[k];
      granted_kind = '0;
      claimant_kind[k] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        granted_kind[i] = granted[i] && kind_r[i][k];
        claimant_kind[k][i] = is_claimant[i] && kind_r[i][k];
      end
      retire[k] = claim_stale_r[k] ||
                  ((claim_r[k] & claimant_kind[k] & (floor_fit | claim_grant)) != '0);
      claim_nxt[k] = retire[k] ? '0 : (claim_r[k] | appoint_hot[k]);
      claim_stale_nxt[k] = (appoint_hot[k] & granted_kind) != '0;
      appoint_mask_nxt[k] = appoint[k] ? ~((appoint_hot[k] << 1) - 1'b1) : appoint_mask_r[k];
      waiting_nxt[k] = 0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        waiting_cells_nxt[k][i] = (denied_shared[i] && kind_r[i][k]) ? req_r[i].ncells :
                                  waiting_cells_r[k][i];
        waiting_nxt[k][i] = (waiting_r[k][i] || (denied_shared[i] && kind_r[i][k])) &&
                            !appoint_hot[k][i] && !granted_kind[i];
      end
    end
  end

  // Update the free space of each class. The cells of this cycle's two picks are kept in a
  // register of their own and taken off in the next cycle, beside the request checks, so
  // that no adder follows the fit.
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      logic signed [FREE_W-1:0] held_back;
      logic                     unused_claim;
      logic                     take1;
      logic                     take2;

      // Give back the cells of a claim that its grant does not take. A claimant is granted
      // shared space only for exactly the cells held, so that grant gives nothing back.
      unused_claim = claim_stale_r[k] || ((claim_r[k] & claimant_kind[k] & floor_fit) != '0);
      held_back = '0;
      if (unused_claim) begin
        held_back = FREE_W'(claim_cells_r[k]);
      end
      if (appoint[k]) begin
        held_back = held_back - FREE_W'(appoint_cells[k]);
      end
      free_nxt[k] = free_now[k] + signed'(ret_kind[k]) + held_back;

      // Select the cells the picks take
      take1 = fit1 && kind1[k];
      take2 = fit2 && kind2[k];
      case ({
        take2, take1
      })
        2'b01:   taken_nxt[k] = TAKEN_W'(cells1);
        2'b10:   taken_nxt[k] = TAKEN_W'(cells2);
        2'b11:   taken_nxt[k] = cells12;
        default: taken_nxt[k] = '0;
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

    // Rotate the shared-pool priority past the first pick
    if (pick1_found) begin
      rr_mask_nxt = ~((pick1_hot << 1) - 1'b1);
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
      rr_mask_r     <= '1;
      claim_stale_r <= '0;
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
        free_r[k] <= cap_of(k);
        for (int j = 0; j < THERMO_W; j++) begin
          free_ge_r[k][j] <= cap_of(k) >= signed'(FREE_W'(j));
        end
        taken_r[k]       <= '0;
        claim_r[k]       <= '0;
        waiting_r[k]     <= '0;
        claim_cells_r[k] <= '0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          waiting_cells_r[k][i] <= '0;
        end
        appoint_mask_r[k] <= '1;
      end
    end else begin
      rr_mask_r       <= rr_mask_nxt;
      floor_used_r    <= floor_used_nxt;
      outstanding_r   <= outstanding_nxt;
      deny_r          <= deny_nxt;
      next_grant_r    <= next_grant_nxt;
      free_r          <= free_nxt;
      free_ge_r       <= free_ge_nxt;
      taken_r         <= taken_nxt;
      claim_r         <= claim_nxt;
      claim_stale_r   <= claim_stale_nxt;
      waiting_r       <= waiting_nxt;
      waiting_cells_r <= waiting_cells_nxt;
      claim_cells_r   <= claim_cells_nxt;
      appoint_mask_r  <= appoint_mask_nxt;
      rsp_d_r         <= rsp_now;
      o_resv_rsp      <= rsp_d_r;
    end
  end

`ifndef SYNTHESIS
  // Cells granted per class, rebuilt from the free space and the claim
  int used_kind  [KINDS];
  int used_total;
  always_comb begin
    used_total = 0;
    for (int k = 0; k < KINDS; k++) begin
      used_kind[k] = int'(cap_of(k)) - int'(free_now[k]) -
          ((claim_r[k] != '0) ? int'(claim_cells_r[k]) : 0);
      used_total = used_total + used_kind[k];
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_chk
    a_floor_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      floor_used_r[i] <= FLOOR_W'(RESEQ_FLOOR));
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
        a_window_limit :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          outstanding_r[i][v][c] <= OUT_W'(RESV_WINDOW));
      end
    end
  end
  for (genvar k = 0; k < KINDS; k++) begin : g_kind
    a_class_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      used_kind[k] >= 0 && used_kind[k] <= int'(cap_of(
        k
    )));
    a_one_claimant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(claim_r[k]));
    a_claimant_not_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (claim_r[k] & waiting_r[k]) == '0);
  end
  a_caps_fit_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    2 * (NUM_CLASSES - 1) * DATA_CAP + 2 * NP_CAP <= SHARED_CELLS);
  a_shared_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_total <= SHARED_CELLS);
  a_two_picks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(pick_grant) <= 2);
`endif

endmodule
