// Cell crossbar plane
module ins_plane
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS,
    parameter int AGE_LIMIT = 63,
    parameter int GRANTS    = PLANE_GRANTS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Requests and grants per ingress
    input  logic [NUM_PORTS-1:0] i_req      [NUM_PORTS],
    input  logic [ NCELLS_W-1:0] i_req_cells[NUM_PORTS][NUM_PORTS],
    output logic [NUM_PORTS-1:0] o_grant,
    output logic [   PORT_W-1:0] o_grant_dst[NUM_PORTS],

    // Cells in per ingress, out per egress
    input  cell_t                 i_cell      [NUM_PORTS],
    output logic  [NUM_PORTS-1:0] o_cell_ready,
    output cell_t                 o_cell      [NUM_PORTS],
    input  logic  [NUM_PORTS-1:0] i_out_credit,

    // Status
    output logic [WAIT_W-1:0] o_waiting[NUM_PORTS],
    output logic              o_idle
);

  // An input or output takes its next TLP once its current one has this many cells left
  localparam int LOOKAHEAD = 5;
  localparam int SLOTS = GRANTS;
  localparam int COUNT_W = $clog2(SLOTS + 1);
  localparam int IDX_W = $clog2(NUM_PORTS);
  localparam int AHEAD_W = $clog2(SLOTS * MAX_TLP_CELLS + 2);

  typedef struct packed {
    logic [IDX_W-1:0]    port;
    logic [NCELLS_W-1:0] ncells;
  } slot_t;

  // Room of a queue for one more TLP, without and with a decision being issued to the port,
  // now and once its head has finished, and whether its head has one cell left
  typedef struct packed {
    logic fit;
    logic fit_held;
    logic next_fit;
    logic next_held;
    logic one_left;
  } room_t;

  localparam room_t ROOM_EMPTY = '{
      fit: 1'b1,
      fit_held: (SLOTS > 1),
      next_fit: 1'b1,
      next_held: 1'b1,
      one_left: 1'b0
  };

  // Granted TLPs per input (by output) and per output (by input), oldest in slot 0
  slot_t                 in_slot_r        [NUM_PORTS] [SLOTS];
  slot_t                 in_slot_nxt      [NUM_PORTS] [SLOTS];
  logic  [  COUNT_W-1:0] in_count_r       [NUM_PORTS];
  logic  [  COUNT_W-1:0] in_count_nxt     [NUM_PORTS];
  logic  [ NCELLS_W-1:0] in_left_r        [NUM_PORTS];
  logic  [ NCELLS_W-1:0] in_left_nxt      [NUM_PORTS];
  slot_t                 out_slot_r       [NUM_PORTS] [SLOTS];
  slot_t                 out_slot_nxt     [NUM_PORTS] [SLOTS];
  logic  [  COUNT_W-1:0] out_count_r      [NUM_PORTS];
  logic  [  COUNT_W-1:0] out_count_nxt    [NUM_PORTS];
  logic  [ NCELLS_W-1:0] out_left_r       [NUM_PORTS];
  logic  [ NCELLS_W-1:0] out_left_nxt     [NUM_PORTS];

  logic  [NUM_PORTS-1:0] connected;
  logic  [NUM_PORTS-1:0] connected_nxt;
  logic  [NUM_PORTS-1:0] out_connected_nxt;
  logic  [NUM_PORTS-1:0] in_some_after;
  logic  [NUM_PORTS-1:0] out_some_after;
  logic  [NUM_PORTS-1:0] in_head_now      [NUM_PORTS];
  logic  [NUM_PORTS-1:0] in_head_next     [NUM_PORTS];
  logic  [NUM_PORTS-1:0] out_head_now     [NUM_PORTS];
  logic  [NUM_PORTS-1:0] out_head_next    [NUM_PORTS];
  logic  [NUM_PORTS-1:0] pair_after       [NUM_PORTS];
  logic  [NUM_PORTS-1:0] sending;
  logic                  claims_held;
  logic  [NUM_PORTS-1:0] swap;
  logic  [PLANE_CREDIT_W-1:0] credit_r[NUM_PORTS];
  logic  [PLANE_CREDIT_W-1:0] credit_nxt[NUM_PORTS];
  logic  [NUM_PORTS-1:0] has_credit;
  logic  [NUM_PORTS-1:0] out_connected;
  logic  [    IDX_W-1:0] out_src          [NUM_PORTS];
  logic  [NUM_PORTS-1:0] out_grant;
  logic  [    IDX_W-1:0] out_grant_src    [NUM_PORTS];
  logic  [ NCELLS_W-1:0] out_grant_cells  [NUM_PORTS];
  logic  [NUM_PORTS-1:0] take;
  logic  [NUM_PORTS-1:0] finish;
  logic  [NUM_PORTS-1:0] out_take;
  logic  [NUM_PORTS-1:0] out_finish;
  logic  [NUM_PORTS-1:0] in_eligible;
  logic  [NUM_PORTS-1:0] out_granted_r;
  logic  [ NCELLS_W-1:0] granted_cells    [NUM_PORTS];
  logic  [NUM_PORTS-1:0] out_eligible;
  logic  [NUM_PORTS-1:0] claim_mask       [NUM_PORTS];
  logic  [NUM_PORTS-1:0] short_tlp        [NUM_PORTS];
  logic  [NUM_PORTS-1:0] chosen           [NUM_PORTS];
  logic  [NUM_PORTS-1:0] in_big;
  logic  [NUM_PORTS-1:0] out_big;
  logic  [NUM_PORTS-1:0] next_map         [NUM_PORTS];
  logic  [NUM_PORTS-1:0] in_room;
  logic  [NUM_PORTS-1:0] in_next_room;
  logic  [NUM_PORTS-1:0] out_room;
  logic  [NUM_PORTS-1:0] out_next_room;
  room_t                 in_room_r        [NUM_PORTS];
  room_t                 out_room_r       [NUM_PORTS];
  logic  [NUM_PORTS-1:0] in_early_r;
  logic  [NUM_PORTS-1:0] out_early_r;
  room_t                 in_room_nxt      [NUM_PORTS];
  room_t                 out_room_nxt     [NUM_PORTS];
  logic  [NUM_PORTS-1:0] cand             [NUM_PORTS];
  logic  [NUM_PORTS-1:0] cand_all         [NUM_PORTS];
  logic  [NUM_PORTS-1:0] aside            [NUM_PORTS];
  logic  [NUM_PORTS-1:0] req_r            [NUM_PORTS];
  logic  [    IDX_W-1:0] in_dst           [NUM_PORTS];
  logic  [    IDX_W-1:0] grant_idx        [NUM_PORTS];
  logic  [NUM_PORTS-1:0] issue;
  logic  [NUM_PORTS-1:0] grant;
  logic  [NUM_PORTS-1:0] decision;
  logic  [NUM_PORTS-1:0] decision_map     [NUM_PORTS];
  logic                  match_pending;
  logic                  xbar_busy;

  logic  [NUM_PORTS-1:0] last_due;
  logic  [NUM_PORTS-1:0] has_credit_nxt;
  logic  [NUM_PORTS-1:0] sending_r;
  logic                  idle;
  logic                  idle_r;
  logic  [NUM_PORTS-1:0] out_last_due;

  logic  [NUM_PORTS-1:0] wait_vec_r       [NUM_PORTS];
  logic  [   WAIT_W-1:0] waiting_r        [NUM_PORTS];

  // Work out the room of a queue from its count, the cells left of its head and its slots. A
  // port has room when its queue, with the decision being issued, stays below the grant limit,
  // and is either empty or holds at most the look-ahead in cells. The decision counts as one
  // cell here, and one larger than the look-ahead is refused by the size test of the cycle.
  function automatic room_t room_of(input logic [COUNT_W-1:0] count,
                                    input logic [NCELLS_W-1:0] left, input slot_t slots[SLOTS]);
    logic [AHEAD_W-1:0] sum;
    logic [SLOTS:0] fit;
    logic [SLOTS:0] fit_less;
    logic [SLOTS:0] next_fit;
    logic [SLOTS:0] next_fit_less;
    room_t room;
    sum              = '0;
    fit[0]           = 1'b1;
    fit_less[0]      = 1'b1;
    next_fit[0]      = 1'b1;
    next_fit_less[0] = 1'b1;
    for (int k = 1; k <= SLOTS; k++) begin
      if (k > 1) begin
        sum = sum + AHEAD_W'(slots[k-1].ncells);
      end
      next_fit[k]      = (k == 1) || (sum <= AHEAD_W'(LOOKAHEAD));
      next_fit_less[k] = (sum <= AHEAD_W'(LOOKAHEAD - 1));
      fit[k]           = (k < SLOTS) && ((sum + AHEAD_W'(left)) <= AHEAD_W'(LOOKAHEAD));
      fit_less[k]      = ((sum + AHEAD_W'(left)) <= AHEAD_W'(LOOKAHEAD - 1));
    end
    room = '0;
    for (int k = 0; k <= SLOTS; k++) begin
      if (count == COUNT_W'(k)) begin
        room.fit       = fit[k];
        room.fit_held  = (k < SLOTS - 1) && fit_less[k];
        room.next_fit  = next_fit[k];
        room.next_held = (k < SLOTS) && next_fit_less[k];
      end
    end
    room.one_left = (left == NCELLS_W'(1));
    return room;
  endfunction

  // Find connected inputs and outputs, registered from the next queue state. The last cell of a
  // TLP is known from the plane's own count, which keeps the reader's last flag off the
  // connection state. The cell valid bit is the only late input here.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      last_due[p]     = in_room_r[p].one_left;
      out_last_due[p] = out_room_r[p].one_left;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_dst[i]  = in_slot_r[i][0].port;
      sending[i] = connected[i] && has_credit[in_dst[i]];
      take[i]    = sending[i] && i_cell[i].valid;
      finish[i]  = take[i] && last_due[i];
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      out_src[e]    = out_slot_r[e][0].port;
      out_take[e]   = out_connected[e] && has_credit[e] && i_cell[out_src[e]].valid;
      out_finish[e] = out_take[e] && out_last_due[e];
    end
  end

  // Serve the second TLP of an output first when only its input waits for this output. No swap
  // is made while a claim is held, so that the hold bound of a claim stays as it was.
  always_comb begin
    claims_held = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      claims_held = claims_held || (claim_mask[i] != '1);
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      logic [IDX_W-1:0] first_src;
      logic [IDX_W-1:0] second_src;
      first_src  = out_slot_r[e][0].port;
      second_src = out_slot_r[e][1].port;
      swap[e] = !claims_held && (out_count_r[e] >= COUNT_W'(2)) && !out_connected[e] &&
                (in_count_r[second_src] != '0) && (in_slot_r[second_src][0].port == IDX_W'(e)) &&
                !((in_count_r[first_src] != '0) && (in_slot_r[first_src][0].port == IDX_W'(e)));
    end
  end

  // Decode the head of every queue with and without a finish, from registers only
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [IDX_W-1:0] out_first;
      out_first = swap[p] ? out_slot_r[p][1].port : out_slot_r[p][0].port;
      for (int q = 0; q < NUM_PORTS; q++) begin
        in_head_now[p][q]   = (in_count_r[p] != '0) && (in_slot_r[p][0].port == IDX_W'(q));
        in_head_next[p][q]  = (in_count_r[p] >= COUNT_W'(2)) &&
                              (in_slot_r[p][1].port == IDX_W'(q));
        out_head_now[p][q]  = (out_count_r[p] != '0) && (out_first == IDX_W'(q));
        out_head_next[p][q] = (out_count_r[p] >= COUNT_W'(2)) &&
                              (out_slot_r[p][1].port == IDX_W'(q));
      end
    end
  end

  // A grant changes a connection only where both queues are empty once this cycle's TLPs
  // have finished, so the heads after the finishes and swaps decide the rest without the
  // grants. The finishes select between decoded heads late, because the cells arrive late.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_some_after[p]  = (in_count_r[p] > COUNT_W'(finish[p]));
      out_some_after[p] = (out_count_r[p] > COUNT_W'(out_finish[p]));
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        pair_after[i][e] = (finish[i] ? in_head_next[i][e] : in_head_now[i][e]) &&
                           (out_finish[e] ? out_head_next[e][i] : out_head_now[e][i]);
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      connected_nxt[i] = (pair_after[i] != '0) ||
                         (grant[i] && !in_some_after[i] && !out_some_after[grant_idx[i]]);
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      logic joined;
      logic paired;
      joined = 1'b0;
      paired = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        joined = joined || (grant[i] && chosen[i][e] && !in_some_after[i]);
        paired = paired || pair_after[i][e];
      end
      out_connected_nxt[e] = paired || (joined && !out_some_after[e]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      connected     <= '0;
      out_connected <= '0;
    end else begin
      connected     <= connected_nxt;
      out_connected <= out_connected_nxt;
    end
  end

  // Hold output credits, one per free skid entry behind the output, with the non-zero test
  // in a flop because it reaches both the cell path and eligibility
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      credit_nxt[e]     = credit_r[e] + PLANE_CREDIT_W'(i_out_credit[e]) - PLANE_CREDIT_W'(out_take[e]);
      has_credit_nxt[e] = (credit_nxt[e] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_credit <= '1;
      for (int e = 0; e < NUM_PORTS; e++) begin
        credit_r[e] <= PLANE_CREDIT_W'(PLANE_CREDITS);
      end
    end else begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        credit_r[e]   <= credit_nxt[e];
        has_credit[e] <= has_credit_nxt[e];
      end
    end
  end

  // Pause a connection whose output has no credit, and accept no cell while in reset. The
  // ready to the reader comes from a flop of its own, set from the next connection and credit
  // state, so that it is equal to the sending test of the cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sending_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        sending_r[i] <= connected_nxt[i] && has_credit_nxt[in_slot_nxt[i][0].port];
      end
    end
  end

  assign o_cell_ready = i_rst_n ? sending_r : '0;

  // Narrow the grant output to a port index
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      grant_idx[i] = o_grant_dst[i][IDX_W-1:0];
    end
  end

  // Decide which ports can take another TLP, counting this cycle's grants and finished TLPs.
  // Eligibility counts every registered decision as a grant, also one dropped at issue.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      granted_cells[i] = i_req_cells[i][grant_idx[i]];
      for (int e = 0; e < NUM_PORTS; e++) begin
        short_tlp[i][e] = (i_req_cells[i][e] <= NCELLS_W'(LOOKAHEAD));
        chosen[i][e]    = decision_map[i][e];
      end
      in_big[i] = ((chosen[i] & ~short_tlp[i]) != '0);
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      out_big[e] = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        out_big[e] = out_big[e] || (chosen[i][e] && !short_tlp[i][e]);
      end
    end

    // Select the room of every port from its registered flags, by the decision being issued
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_room[i]      = decision[i] ? in_room_r[i].fit_held : in_room_r[i].fit;
      in_next_room[i] = decision[i] ? in_room_r[i].next_held : in_room_r[i].next_fit;
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      out_room[e]       = out_granted_r[e] ? out_room_r[e].fit_held : out_room_r[e].fit;
      out_next_room[e]  = out_granted_r[e] ? out_room_r[e].next_held : out_room_r[e].next_fit;
    end

    // Exact eligibility of the cycle, for the final check of a decision
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_eligible[i] = (finish[i] ? in_next_room[i] : in_room[i]) && !in_big[i];
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      out_eligible[e] = (out_finish[e] ? out_next_room[e] : out_room[e]) && !out_big[e];
    end

    // Keep a pair granted now only if its input wants nothing else, because its FIFO may be empty
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_PORTS-1:0] others;
      cand_all[i] = in_early_r[i] ? (i_req[i] & out_early_r & claim_mask[i]) : '0;
      others      = cand_all[i] & ~chosen[i];
      cand[i]     = (others != '0) ? others : cand_all[i];
      aside[i]    = ((req_r[i] & ~chosen[i]) != '0) ? chosen[i] : '0;
    end
  end

  // Register every request. The second iteration sets a pair granted now aside by the
  // requests of the cycle before, which keeps the request inputs off it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        req_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        req_r[i] <= i_req[i];
      end
    end
  end

  // Find the early eligibility of the next cycle for the matcher, from the next queue state
  // and the next decision, and register it, so that the first iteration starts from flops. It
  // expects a last cell that is due to be sent, on the input side whatever the credits, and
  // takes the size of a decision from the request of the cycle in which it was made, which
  // differs only when the same pair was granted then. The final check drops a match that this
  // guess allowed wrongly. The outputs of the next decision are registered for the exact value.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_room_nxt[p]  = room_of(in_count_nxt[p], in_left_nxt[p], in_slot_nxt[p]);
      out_room_nxt[p] = room_of(out_count_nxt[p], out_left_nxt[p], out_slot_nxt[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_granted_r <= '0;
      in_early_r    <= {NUM_PORTS{ROOM_EMPTY.fit}};
      out_early_r   <= {NUM_PORTS{ROOM_EMPTY.fit}};
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic due;
        logic free;
        logic held;
        logic decided;
        logic big;
        due     = connected_nxt[i] && in_room_nxt[i].one_left;
        free    = due ? in_room_nxt[i].next_fit : in_room_nxt[i].fit;
        held    = due ? in_room_nxt[i].next_held : in_room_nxt[i].fit_held;
        decided = i_enable && (next_map[i] != '0);
        big     = ((next_map[i] & ~short_tlp[i]) != '0);
        in_early_r[i] <= (decided ? held : free) && !big;
      end
      for (int e = 0; e < NUM_PORTS; e++) begin
        logic due;
        logic free;
        logic held;
        logic granted;
        logic big;
        due     = out_connected_nxt[e] && has_credit_nxt[e] && out_room_nxt[e].one_left;
        free    = due ? out_room_nxt[e].next_fit : out_room_nxt[e].fit;
        held    = due ? out_room_nxt[e].next_held : out_room_nxt[e].fit_held;
        granted = 1'b0;
        big     = 1'b0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          granted = granted || next_map[i][e];
          big     = big || (next_map[i][e] && !short_tlp[i][e]);
        end
        out_granted_r[e] <= granted;
        out_early_r[e]   <= (granted ? held : free) && !big;
      end
    end
  end

  ins_plane_claim #(
      .NUM_PORTS(NUM_PORTS),
      .AGE_LIMIT(AGE_LIMIT)
  ) u_claim (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_grant    (grant),
      .i_grant_dst(grant_idx),
      .o_mask     (claim_mask)
  );

  ins_plane_match #(
      .NUM_PORTS(NUM_PORTS)
  ) u_match (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enable   (i_enable),
      .i_cand     (cand),
      .i_cand_all (cand_all),
      .i_aside    (aside),
      .i_mask     (claim_mask),
      .i_in_ok    (in_eligible),
      .i_out_ok   (out_eligible),
      .o_grant    (issue),
      .o_decision (decision),
      .o_decision_map(decision_map),
      .o_next_map (next_map),
      .o_grant_dst(o_grant_dst),
      .o_pending  (match_pending)
  );

  // Drop a decision whose FIFO emptied with the grant of the cycle before, or that a claim
  // taken since the decision now forbids
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      grant[i] = issue[i] && ((decision_map[i] & i_req[i] & claim_mask[i]) != '0);
    end
  end

  // Grant nothing at the port while in reset. Inside the plane the grant is left ungated,
  // because every register that it reaches takes its reset value in such a cycle, and the
  // reset input would otherwise lie on the path through the grant into the claims.
  assign o_grant = i_rst_n ? grant : '0;

  // Gather the grant of each output, at most one, with an AND-OR over the inputs
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      out_grant[e]       = 1'b0;
      out_grant_src[e]   = '0;
      out_grant_cells[e] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (grant[i] && grant_idx[i] == IDX_W'(e)) begin
          out_grant[e]       = 1'b1;
          out_grant_src[e]   = out_grant_src[e] | IDX_W'(i);
          out_grant_cells[e] = out_grant_cells[e] | granted_cells[i];
        end
      end
    end
  end

  // Retire finished TLPs, then append grants
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_slot_nxt[i]  = in_slot_r[i];
      in_count_nxt[i] = in_count_r[i];
      in_left_nxt[i]  = take[i] ? in_left_r[i] - 1'b1 : in_left_r[i];
      if (finish[i]) begin
        for (int s = 0; s < SLOTS - 1; s++) begin
          in_slot_nxt[i][s] = in_slot_r[i][s+1];
        end
        in_count_nxt[i] = in_count_r[i] - 1'b1;
        in_left_nxt[i]  = in_slot_r[i][1].ncells;
      end
      if (grant[i]) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (in_count_nxt[i] == COUNT_W'(s)) begin
            in_slot_nxt[i][s] = '{port: grant_idx[i], ncells: i_req_cells[i][grant_idx[i]]};
          end
        end
        if (in_count_nxt[i] == '0) begin
          in_left_nxt[i] = i_req_cells[i][grant_idx[i]];
        end
        in_count_nxt[i] = in_count_nxt[i] + 1'b1;
      end
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      out_slot_nxt[e]  = out_slot_r[e];
      out_count_nxt[e] = out_count_r[e];
      out_left_nxt[e]  = out_take[e] ? out_left_r[e] - 1'b1 : out_left_r[e];
      if (swap[e]) begin
        out_slot_nxt[e][0] = out_slot_r[e][1];
        out_slot_nxt[e][1] = out_slot_r[e][0];
        out_left_nxt[e]    = out_slot_r[e][1].ncells;
      end
      if (out_finish[e]) begin
        for (int s = 0; s < SLOTS - 1; s++) begin
          out_slot_nxt[e][s] = out_slot_r[e][s+1];
        end
        out_count_nxt[e] = out_count_r[e] - 1'b1;
        out_left_nxt[e]  = out_slot_r[e][1].ncells;
      end
      if (out_grant[e]) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (out_count_nxt[e] == COUNT_W'(s)) begin
            out_slot_nxt[e][s] = '{port: out_grant_src[e], ncells: out_grant_cells[e]};
          end
        end
        if (out_count_nxt[e] == '0) begin
          out_left_nxt[e] = out_grant_cells[e];
        end
        out_count_nxt[e] = out_count_nxt[e] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        in_count_r[p]  <= '0;
        out_count_r[p] <= '0;
        in_left_r[p]   <= '0;
        out_left_r[p]  <= '0;
        in_room_r[p]   <= ROOM_EMPTY;
        out_room_r[p]  <= ROOM_EMPTY;
        for (int s = 0; s < SLOTS; s++) begin
          in_slot_r[p][s]  <= '0;
          out_slot_r[p][s] <= '0;
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        in_count_r[p]  <= in_count_nxt[p];
        out_count_r[p] <= out_count_nxt[p];
        in_left_r[p]   <= in_left_nxt[p];
        out_left_r[p]  <= out_left_nxt[p];
        in_slot_r[p]   <= in_slot_nxt[p];
        out_slot_r[p]  <= out_slot_nxt[p];
        in_room_r[p]   <= in_room_nxt[p];
        out_room_r[p]  <= out_room_nxt[p];
      end
    end
  end

  ins_plane_xbar #(
      .NUM_PORTS(NUM_PORTS)
  ) u_xbar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cell (i_cell),
      .i_take (take),
      .i_dst  (in_dst),
      .o_cell (o_cell),
      .o_busy (xbar_busy)
  );

  // Count inputs waiting for each output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        wait_vec_r[e] <= '0;
        waiting_r[e]  <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          logic held;
          held = 1'b0;
          for (int s = 0; s < SLOTS; s++) begin
            held = held || (in_count_r[i] > COUNT_W'(s) && in_slot_r[i][s].port == IDX_W'(e));
          end
          wait_vec_r[e][i] <= (i_req[i][e] || held) && !(connected[i] && in_dst[i] == IDX_W'(e));
        end
        waiting_r[e] <= WAIT_W'($countones(wait_vec_r[e]));
      end
    end
  end

  assign o_waiting = waiting_r;

  // Report idle a cycle late from a flop. Work can only start from a request, which the
  // balancer sees in the ready lists in the same cycle, so the late report never hides it.
  always_comb begin
    idle = !match_pending && !xbar_busy && (grant == '0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      idle = idle && (in_count_r[p] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= idle;
    end
  end

  assign o_idle = idle_r;

`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0] in_head_match;
  logic [NUM_PORTS-1:0] out_head_match;
  logic [NUM_PORTS-1:0] short_r[NUM_PORTS];
  logic [NUM_PORTS-1:0] out_granted;
  logic [NUM_PORTS-1:0] early_in_big;
  logic [NUM_PORTS-1:0] early_out_big;
  logic [NUM_PORTS-1:0] in_early;
  logic [NUM_PORTS-1:0] out_early;

  // Recompute the decision flags from the registered decision and request sizes
  always_ff @(posedge i_clk) begin
    short_r <= short_tlp;
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      early_in_big[i] = ((chosen[i] & ~short_r[i]) != '0);
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      out_granted[e]   = 1'b0;
      early_out_big[e] = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        out_granted[e]   = out_granted[e] || chosen[i][e];
        early_out_big[e] = early_out_big[e] || (chosen[i][e] && !short_r[i][e]);
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_early[i] = ((connected[i] && in_room_r[i].one_left) ? in_next_room[i] : in_room[i]) &&
                    !early_in_big[i];
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      out_early[e] = ((out_connected[e] && has_credit[e] && out_room_r[e].one_left) ?
                      out_next_room[e] : out_room[e]) && !early_out_big[e];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_head_match[p] = (in_count_r[p] != '0) && (out_count_r[in_dst[p]] != '0) &&
                         (out_slot_r[in_dst[p]][0].port == IDX_W'(p));
      out_head_match[p] = (out_count_r[p] != '0) && (in_count_r[out_src[p]] != '0) &&
                          (in_slot_r[out_src[p]][0].port == IDX_W'(p));
    end
  end

  a_connected_heads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    connected == in_head_match && out_connected == out_head_match);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    a_ready_is_sending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cell_ready[p] == sending[p]);
    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant[p] |-> i_req[p][grant_idx[p]]);
    a_grant_in_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant[p] |-> (in_count_r[p] < COUNT_W'(SLOTS)) &&
                     (out_count_r[grant_idx[p]] < COUNT_W'(SLOTS)));
    a_grant_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant[p] |-> (i_req_cells[p][grant_idx[p]] != '0) &&
                     (i_req_cells[p][grant_idx[p]] <= NCELLS_W'(MAX_TLP_CELLS)));
    a_no_grant_disabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> !o_grant[p]);
    a_cell_for_connection :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[p] |-> i_cell[p].meta.dst == PORT_W'(in_dst[p]));
    a_first_cell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[p] |-> i_cell[p].first == (in_left_r[p] == in_slot_r[p][0].ncells));
    a_last_cell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[p] |-> i_cell[p].last == (in_left_r[p] == NCELLS_W'(1)));
    a_sides_agree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_take[p] == (take[out_src[p]] && in_dst[out_src[p]] == IDX_W'(p)));
    a_credit_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_take[p] |-> has_credit[p]);
    a_credit_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) has_credit[p] == (credit_r[p] != '0));
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r[p] <= PLANE_CREDIT_W'(PLANE_CREDITS));
    a_credit_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_credit[p] && !out_take[p] |-> credit_r[p] < PLANE_CREDIT_W'(PLANE_CREDITS));
    a_swap_unstarted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swap[p] |-> !out_take[p] && out_left_r[p] == out_slot_r[p][0].ncells);
    a_decision_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_granted_r[p] == out_granted[p] && in_early_r[p] == in_early[p] &&
      out_early_r[p] == out_early[p]);
    a_room_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_room_r[p] == room_of(in_count_r[p], in_left_r[p], in_slot_r[p]) &&
      out_room_r[p] == room_of(out_count_r[p], out_left_r[p], out_slot_r[p]));
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_count_r[p] <= COUNT_W'(SLOTS) && out_count_r[p] <= COUNT_W'(SLOTS));
  end

`endif

endmodule
