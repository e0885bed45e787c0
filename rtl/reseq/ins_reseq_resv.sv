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
    localparam int POOL_W       = $clog2(RESEQ_CELLS + 1),
    localparam int OUT_W        = $clog2(RESV_WINDOW + 1),
    localparam int CLAIM_W      = $clog2(NUM_VCS * NUM_CLASSES * MAX_TLP_CELLS + 1)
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
  localparam int SPARE_W = POOL_W + 2;

  typedef struct packed {
    logic                valid;
    logic [IDX_W-1:0]    src;
    logic [SEQ_W-1:0]    seq;
    logic [NCELLS_W-1:0] ncells;
  } claim_t;

  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] seq;
  } deny_t;

  // Registered requests
  resv_req_t                   req_r           [NUM_PORTS];

  // Accounting state
  logic        [  FLOOR_W-1:0] floor_used_r    [NUM_PORTS];
  logic        [  FLOOR_W-1:0] floor_used_nxt  [NUM_PORTS];
  logic        [   POOL_W-1:0] shared_used_r;
  logic        [   POOL_W-1:0] shared_used_nxt;
  logic        [   POOL_W-1:0] class_used_r    [  NUM_VCS] [NUM_CLASSES];
  logic        [   POOL_W-1:0] class_used_nxt  [  NUM_VCS] [NUM_CLASSES];
  logic        [    OUT_W-1:0] outstanding_r   [NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic        [    OUT_W-1:0] outstanding_nxt [NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  deny_t                       deny_r          [NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  deny_t                       deny_nxt        [NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic        [    SEQ_W-1:0] next_grant_r    [NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic        [    SEQ_W-1:0] next_grant_nxt  [NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  claim_t                      claim_r         [  NUM_VCS] [NUM_CLASSES];
  claim_t                      claim_nxt       [  NUM_VCS] [NUM_CLASSES];
  logic        [NUM_PORTS-1:0] rr_mask_r;
  logic        [NUM_PORTS-1:0] rr_mask_nxt;

  // Decision signals
  logic        [NUM_PORTS-1:0] held;
  logic        [NUM_PORTS-1:0] held_r;
  logic        [NUM_PORTS-1:0] held_nxt;
  logic        [NUM_PORTS-1:0] outside;
  logic        [NUM_PORTS-1:0] beyond_r;
  logic        [NUM_PORTS-1:0] floor_fit;
  logic        [NUM_PORTS-1:0] wants_shared;
  logic        [NUM_PORTS-1:0] is_claimant;
  logic        [NUM_PORTS-1:0] granted;
  logic        [NUM_PORTS-1:0] floor_grant;
  logic        [NUM_PORTS-1:0] granted_shared;
  logic        [  CLAIM_W-1:0] claim_total;
  logic        [NUM_PORTS-1:0] pick1_hot;
  logic        [NUM_PORTS-1:0] pick2_hot;
  logic                        pick1_found;
  logic        [    IDX_W-1:0] pick1;
  logic                        pick2_found;
  logic        [    IDX_W-1:0] pick2;
  logic                        fit1;
  logic                        fit2;
  logic                        fit2_after;
  logic                        fit2_alone;
  logic signed [  SPARE_W-1:0] spare_total     [NUM_PORTS];
  logic signed [  SPARE_W-1:0] spare_class     [NUM_PORTS];
  logic        [NUM_PORTS-1:0] fits_alone;

  // Space returned, applied a cycle after the TLP left
  logic        [  FLOOR_W+1:0] ret_floor       [NUM_PORTS];
  logic        [  FLOOR_W+1:0] ret_floor_r     [NUM_PORTS];
  logic        [   POOL_W-1:0] ret_class       [  NUM_VCS] [NUM_CLASSES];
  logic        [   POOL_W-1:0] ret_class_r     [  NUM_VCS] [NUM_CLASSES];
  logic        [   POOL_W-1:0] ret_shared;
  logic        [   POOL_W-1:0] ret_shared_r;
  logic        [   POOL_W-1:0] shared_sum      [        4];
  logic        [   POOL_W-1:0] class_sum       [  NUM_VCS] [NUM_CLASSES] [          4];

  // Answers on their way out
  resv_rsp_t                   rsp_now         [NUM_PORTS];
  resv_rsp_t                   rsp_d_r         [NUM_PORTS];

  function automatic logic [NUM_PORTS-1:0] lowest(input logic [NUM_PORTS-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  // Cap of the shared cells one (VC, class) may hold
  function automatic logic [POOL_W-1:0] cap_of(input tlp_class_e cls);
    return (cls == CLS_NP) ? POOL_W'(NP_CAP) : POOL_W'(DATA_CAP);
  endfunction


  // Register the requests, with the window check made on arrival. The next number to
  // release is then a cycle old, which can only deny more, never grant past the window.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        req_r[i] <= '0;
      end
      beyond_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic [SEQ_W-1:0] ahead;
        ahead = i_resv_req[i].seq - i_next_seq[i][i_resv_req[i].vc][i_resv_req[i].cls];
        req_r[i] <= i_resv_req[i];
        beyond_r[i] <= (ahead >= SEQ_W'(RESV_WINDOW));
      end
    end
  end

  // Sum the cells held back for claimants
  always_comb begin
    claim_total = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (claim_r[v][c].valid) begin
          claim_total = claim_total + CLAIM_W'(claim_r[v][c].ncells);
        end
      end
    end
  end

  // Check every request on its own
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic       [VC_W-1:0] vc;
      tlp_class_e            cls;
      vc = req_r[i].vc;
      cls = req_r[i].cls;
      held[i] = req_r[i].valid && held_r[i];
      outside[i] = req_r[i].valid && !held[i] && beyond_r[i];
      floor_fit[i] = ((FLOOR_W + 1)'(floor_used_r[i]) + (FLOOR_W + 1)'(req_r[i].ncells)) <=
                     (FLOOR_W + 1)'(RESEQ_FLOOR);
      wants_shared[i] = req_r[i].valid && !held[i] && !outside[i] && !floor_fit[i];
      is_claimant[i] = claim_r[vc][cls].valid && (claim_r[vc][cls].src == IDX_W'(i)) &&
                       (claim_r[vc][cls].seq == req_r[i].seq);
    end
  end

  // Pick up to two shared-pool candidates round-robin. Claimants get no priority here: their
  // space is held for them anyway, and a claimant that keeps failing must not take both
  // tries of every cycle from requests that would fit.
  always_comb begin
    logic [NUM_PORTS-1:0] rest;
    logic [NUM_PORTS-1:0] ahead;
    ahead       = wants_shared & rr_mask_r;
    pick1_hot   = (ahead != '0) ? lowest(ahead) : lowest(wants_shared);
    rest        = wants_shared & ~pick1_hot;
    ahead       = rest & rr_mask_r;
    pick2_hot   = (ahead != '0) ? lowest(ahead) : lowest(rest);
    pick1_found = pick1_hot != '0;
    pick2_found = pick2_hot != '0;
    pick1       = '0;
    pick2       = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (pick1_hot[i]) begin
        pick1 = IDX_W'(i);
      end
      if (pick2_hot[i]) begin
        pick2 = IDX_W'(i);
      end
    end
  end

  // Find every candidate's spare shared space after its own cells, for the pool and for its
  // class, before the picks are known
  always_comb begin
    logic signed [SPARE_W-1:0] pool_left;
    pool_left = SPARE_W'(SHARED_CELLS) - SPARE_W'(shared_used_r) - SPARE_W'(claim_total);
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic       [VC_W-1:0] vc;
      tlp_class_e            cls;
      vc = req_r[i].vc;
      cls = req_r[i].cls;
      spare_total[i] = pool_left - SPARE_W'(req_r[i].ncells);
      spare_class[i] = SPARE_W'(cap_of(cls)) - SPARE_W'(class_used_r[vc][cls]) -
          SPARE_W'(req_r[i].ncells);
      if (claim_r[vc][cls].valid) begin
        if (is_claimant[i]) begin
          spare_total[i] = spare_total[i] + SPARE_W'(claim_r[vc][cls].ncells);
        end else begin
          spare_class[i] = spare_class[i] - SPARE_W'(claim_r[vc][cls].ncells);
        end
      end
      fits_alone[i] = (spare_total[i] >= 0) && (spare_class[i] >= 0);
    end
  end

  // Fit the first pick, and the second with and without the first granted. The picks are
  // one-hot, so that each request's answer is an AND of its own terms.
  always_comb begin
    logic signed [  SPARE_W-1:0] cells1;
    logic        [     VC_W-1:0] vc1;
    tlp_class_e                  cls1;
    logic        [NUM_PORTS-1:0] after;
    cells1 = '0;
    vc1    = '0;
    cls1   = CLS_P;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (pick1_hot[i]) begin
        cells1 = SPARE_W'(req_r[i].ncells);
        vc1    = req_r[i].vc;
        cls1   = req_r[i].cls;
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic same_class;
      same_class = (req_r[i].vc == vc1) && (req_r[i].cls == cls1);
      after[i] = (spare_total[i] >= cells1) &&
                 (same_class ? (spare_class[i] >= cells1) : (spare_class[i] >= 0));
    end
    fit1 = |(pick1_hot & fits_alone);
    fit2_alone = |(pick2_hot & fits_alone);
    fit2_after = |(pick2_hot & after);
    fit2 = (pick2_hot != '0) && (fit1 ? fit2_after : fit2_alone);
  end

  // Decide every request
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      floor_grant[i] = req_r[i].valid && !held[i] && !outside[i] && floor_fit[i];
      granted_shared[i] = (fit1 && pick1_hot[i]) || (fit2 && pick2_hot[i]);
      granted[i] = floor_grant[i] || granted_shared[i];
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

  // Sum the space of TLPs that left, per pool
  always_comb begin
    ret_shared = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      ret_floor[i] = '0;
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ret_class[v][c] = '0;
      end
    end
    for (int r = 0; r < RETURNS; r++) begin
      // Only the accounting fields of the metadata are used
      /* verilator lint_off UNUSEDSIGNAL */
      cell_meta_t meta;
      /* verilator lint_on UNUSEDSIGNAL */
      meta = i_ret_meta[r];
      if (i_ret_valid[r]) begin
        if (meta.pool) begin
          ret_shared = ret_shared + POOL_W'(meta.ncells);
          ret_class[meta.vc][meta.cls] = ret_class[meta.vc][meta.cls] + POOL_W'(meta.ncells);
        end else begin
          ret_floor[meta.src[IDX_W-1:0]] = ret_floor[meta.src[IDX_W-1:0]] +
                                           (FLOOR_W + 2)'(meta.ncells);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_shared_r <= '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        ret_floor_r[i] <= '0;
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          ret_class_r[v][c] <= '0;
        end
      end
    end else begin
      ret_shared_r <= ret_shared;
      ret_floor_r  <= ret_floor;
      ret_class_r  <= ret_class;
    end
  end

  // Form the pool and class counts for each outcome of the two picks
  always_comb begin
    logic [POOL_W-1:0] cells1;
    logic [POOL_W-1:0] cells2;
    logic [POOL_W-1:0] base;
    cells1 = '0;
    cells2 = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      cells1 = cells1 | (POOL_W'(req_r[i].ncells) & {POOL_W{pick1_hot[i]}});
      cells2 = cells2 | (POOL_W'(req_r[i].ncells) & {POOL_W{pick2_hot[i]}});
    end
    base = shared_used_r - ret_shared_r;
    shared_sum[0] = base;
    shared_sum[1] = base + cells1;
    shared_sum[2] = base + cells2;
    shared_sum[3] = base + cells1 + cells2;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        base = class_used_r[v][c] - ret_class_r[v][c];
        class_sum[v][c][0] = base;
        class_sum[v][c][1] = base + cells1;
        class_sum[v][c][2] = base + cells2;
        class_sum[v][c][3] = base + cells1 + cells2;
      end
    end
  end

  // Update the accounting
  always_comb begin
    shared_used_nxt = shared_used_r;
    class_used_nxt  = class_used_r;
    floor_used_nxt  = floor_used_r;
    outstanding_nxt = outstanding_r;
    deny_nxt        = deny_r;
    next_grant_nxt  = next_grant_r;
    claim_nxt       = claim_r;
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

    // Retire a claimant once granted, and appoint the first pick of a class that did not fit.
    // Only the two picks can fall short, so the first that did, in pick order, is appointed.
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic short1;
        logic short2;
        short1 = pick1_found && !fit1 && (req_r[pick1].vc == VC_W'(v)) &&
                 (req_r[pick1].cls == tlp_class_e'(c));
        short2 = pick2_found && !fit2 && (req_r[pick2].vc == VC_W'(v)) &&
                 (req_r[pick2].cls == tlp_class_e'(c));
        if (claim_r[v][c].valid) begin
          if (granted[claim_r[v][c].src] && is_claimant[claim_r[v][c].src]) begin
            claim_nxt[v][c].valid = 1'b0;
          end
        end else if (short1) begin
          claim_nxt[v][c].valid  = 1'b1;
          claim_nxt[v][c].src    = pick1;
          claim_nxt[v][c].seq    = req_r[pick1].seq;
          claim_nxt[v][c].ncells = req_r[pick1].ncells;
        end else if (short2) begin
          claim_nxt[v][c].valid  = 1'b1;
          claim_nxt[v][c].src    = pick2;
          claim_nxt[v][c].seq    = req_r[pick2].seq;
          claim_nxt[v][c].ncells = req_r[pick2].ncells;
        end
      end
    end

    // Take shared space of the two picks and return space of TLPs that left. Every sum is
    // formed before the fit is known, which then only selects one.
    shared_used_nxt = shared_sum[{fit2, fit1}];
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic take1;
        logic take2;
        take1 = fit1 && (req_r[pick1].vc == VC_W'(v)) && (req_r[pick1].cls == tlp_class_e'(c));
        take2 = fit2 && (req_r[pick2].vc == VC_W'(v)) && (req_r[pick2].cls == tlp_class_e'(c));
        class_used_nxt[v][c] = class_sum[v][c][{take2, take1}];
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      floor_used_nxt[i] = floor_used_r[i] - FLOOR_W'(ret_floor_r[i]) +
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
      shared_used_r <= '0;
      rr_mask_r     <= '1;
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
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          class_used_r[v][c] <= '0;
          claim_r[v][c]      <= '0;
        end
      end
    end else begin
      shared_used_r <= shared_used_nxt;
      rr_mask_r     <= rr_mask_nxt;
      floor_used_r  <= floor_used_nxt;
      outstanding_r <= outstanding_nxt;
      deny_r        <= deny_nxt;
      next_grant_r  <= next_grant_nxt;
      class_used_r  <= class_used_nxt;
      claim_r       <= claim_nxt;
      rsp_d_r       <= rsp_now;
      o_resv_rsp    <= rsp_d_r;
    end
  end

`ifndef SYNTHESIS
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
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_cap
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
      a_class_cap :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) class_used_r[v][c] <= cap_of(
          tlp_class_e'(c)
      ));
    end
  end
  a_shared_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_used_r <= POOL_W'(SHARED_CELLS));
  a_two_shared_grants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(granted_shared) <= 2);
`endif

endmodule
