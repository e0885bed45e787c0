// Reservation claimants
module ins_reseq_resv_claim
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS = MAX_PORTS,
    localparam int KINDS     = NUM_VCS * NUM_CLASSES
) (
    input logic i_clk,
    input logic i_rst_n,

    // This cycle's requests
    input logic [    KINDS-1:0] i_kind         [NUM_PORTS],
    input logic [ NCELLS_W-1:0] i_ncells       [NUM_PORTS],
    input logic [NUM_PORTS-1:0] i_live,
    input logic [NUM_PORTS-1:0] i_granted,
    input logic [NUM_PORTS-1:0] i_claimant_done,
    input logic [NUM_PORTS-1:0] i_claim_grant,
    input logic [NUM_PORTS-1:0] i_denied_shared,

    // Claims whose (VC, class) has room for their cells
    input logic [KINDS-1:0] i_fill_due,

    // Claim state, from registers
    output logic [NUM_PORTS-1:0] o_claim       [KINDS],
    output logic [ NCELLS_W-1:0] o_claim_cells [KINDS],
    output logic [    KINDS-1:0] o_claim_open,
    output logic [    KINDS-1:0] o_claim_filled,
    output logic [    KINDS-1:0] o_fill_hot,

    // Claimant of each (VC, class) from the next cycle on
    output logic [NUM_PORTS-1:0] o_claim_next[KINDS],

    // Changes made this cycle
    output logic [   KINDS-1:0] o_appoint,
    output logic [NCELLS_W-1:0] o_appoint_cells[KINDS],
    output logic [   KINDS-1:0] o_retire,
    output logic [   KINDS-1:0] o_claim_used
);

  logic [NUM_PORTS-1:0] claim_r          [KINDS];
  logic [NUM_PORTS-1:0] claim_nxt        [KINDS];
  logic [ NCELLS_W-1:0] claim_cells_r    [KINDS];
  logic [ NCELLS_W-1:0] claim_cells_nxt  [KINDS];
  logic [    KINDS-1:0] filled_r;
  logic [    KINDS-1:0] filled_nxt;
  logic [NUM_PORTS-1:0] waiting_r        [KINDS];
  logic [NUM_PORTS-1:0] waiting_nxt      [KINDS];
  logic [ NCELLS_W-1:0] waiting_cells_r  [KINDS] [NUM_PORTS];
  logic [ NCELLS_W-1:0] waiting_cells_nxt[KINDS] [NUM_PORTS];
  logic [NUM_PORTS-1:0] appoint_mask_r   [KINDS];
  logic [NUM_PORTS-1:0] appoint_mask_nxt [KINDS];
  logic [NUM_PORTS-1:0] appoint_hot      [KINDS];
  logic [NUM_PORTS-1:0] granted_kind     [KINDS];
  logic [    KINDS-1:0] fill_mask_r;
  logic [    KINDS-1:0] fill_mask_nxt;

  function automatic logic [NUM_PORTS-1:0] lowest(input logic [NUM_PORTS-1:0] mask);
    logic [NUM_PORTS-1:0] below;
    below = mask << 1;
    for (int step = 1; step < NUM_PORTS; step = step * 2) begin
      below = below | (below << step);
    end
    return mask & ~below;
  endfunction

  function automatic logic [KINDS-1:0] lowest_kind(input logic [KINDS-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  // Show the claims
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      o_claim[k]       = claim_r[k];
      o_claim_cells[k] = claim_cells_r[k];
      o_claim_open[k]  = claim_r[k] != '0;
    end
    o_claim_filled = filled_r;
  end

  // Fill one claim a cycle, round-robin over the (VC, class) pairs that have room for theirs
  always_comb begin
    logic [KINDS-1:0] ahead;
    ahead         = i_fill_due & fill_mask_r;
    o_fill_hot    = (ahead != '0) ? lowest_kind(ahead) : lowest_kind(i_fill_due);
    fill_mask_nxt = (o_fill_hot != '0) ? ~((o_fill_hot << 1) - 1'b1) : fill_mask_r;
  end

  // Appoint claimants round-robin over the sources denied shared space. The choice is made
  // from registers only. A source whose request of that (VC, class) is being decided in the
  // same cycle could be granted in it, so its appointment waits a cycle instead. The request
  // that follows a deny of its stream is never live, so the wait is one cycle.
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      logic [NUM_PORTS-1:0] ahead;
      logic [NUM_PORTS-1:0] done_kind;
      logic [NUM_PORTS-1:0] used_kind;
      logic [NUM_PORTS-1:0] denied_kind;
      logic [NUM_PORTS-1:0] live_kind;
      logic [NUM_PORTS-1:0] next_hot;
      for (int i = 0; i < NUM_PORTS; i++) begin
        live_kind[i] = i_live[i] && i_kind[i][k];
      end
      ahead = waiting_r[k] & appoint_mask_r[k];
      next_hot = (ahead != '0) ? lowest(ahead) : lowest(waiting_r[k]);
      appoint_hot[k] = ((claim_r[k] != '0) || ((next_hot & live_kind) != '0)) ? '0 : next_hot;
      o_appoint[k] = appoint_hot[k] != '0;
      o_appoint_cells[k] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        o_appoint_cells[k] = o_appoint_cells[k] |
                             (waiting_cells_r[k][i] & {NCELLS_W{appoint_hot[k][i]}});
        granted_kind[k][i] = i_granted[i] && i_kind[i][k];
        done_kind[i] = i_claimant_done[i] && i_kind[i][k];
        used_kind[i] = i_claim_grant[i] && i_kind[i][k];
        denied_kind[i] = i_denied_shared[i] && i_kind[i][k];
      end
      o_retire[k] = (claim_r[k] & done_kind) != '0;
      o_claim_used[k] = (claim_r[k] & used_kind) != '0;
      claim_nxt[k] = o_retire[k] ? '0 : (claim_r[k] | appoint_hot[k]);
      o_claim_next[k] = claim_nxt[k];
      claim_cells_nxt[k] = o_appoint[k] ? o_appoint_cells[k] : claim_cells_r[k];
      filled_nxt[k] = !o_retire[k] && (filled_r[k] || o_fill_hot[k]);
      appoint_mask_nxt[k] = o_appoint[k] ? ~((appoint_hot[k] << 1) - 1'b1) : appoint_mask_r[k];
      for (int i = 0; i < NUM_PORTS; i++) begin
        waiting_cells_nxt[k][i] = denied_kind[i] ? i_ncells[i] : waiting_cells_r[k][i];
        waiting_nxt[k][i] = (waiting_r[k][i] || denied_kind[i]) && !appoint_hot[k][i] &&
                            !granted_kind[k][i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r    <= '0;
      fill_mask_r <= '1;
      for (int k = 0; k < KINDS; k++) begin
        claim_r[k]        <= '0;
        claim_cells_r[k]  <= '0;
        waiting_r[k]      <= '0;
        appoint_mask_r[k] <= '1;
        for (int i = 0; i < NUM_PORTS; i++) begin
          waiting_cells_r[k][i] <= '0;
        end
      end
    end else begin
      filled_r        <= filled_nxt;
      fill_mask_r     <= fill_mask_nxt;
      claim_r         <= claim_nxt;
      claim_cells_r   <= claim_cells_nxt;
      waiting_r       <= waiting_nxt;
      waiting_cells_r <= waiting_cells_nxt;
      appoint_mask_r  <= appoint_mask_nxt;
    end
  end

`ifdef FORMAL
  // Claim state that the pool proof relies on, as immediate assertions on the current state
  always_comb begin
    if (i_rst_n) begin
      for (int k = 0; k < KINDS; k++) begin
        assert ((claim_r[k] & (claim_r[k] - 1'b1)) == '0);
        assert (!filled_r[k] || (claim_r[k] != '0));
        assert (claim_r[k] == '0 ||
                (claim_cells_r[k] != '0 && claim_cells_r[k] <= NCELLS_W'(MAX_TLP_CELLS)));
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (waiting_r[k][i]) begin
            assert (waiting_cells_r[k][i] != '0 &&
                    waiting_cells_r[k][i] <= NCELLS_W'(MAX_TLP_CELLS));
          end
        end
      end
    end
  end
`endif

`ifndef SYNTHESIS
  for (genvar k = 0; k < KINDS; k++) begin : g_chk
    a_one_claimant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(claim_r[k]));
    a_claimant_not_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (claim_r[k] & waiting_r[k]) == '0);
    a_filled_only_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) filled_r[k] |-> claim_r[k] != '0);
    a_claim_sizes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_r[k] != '0 |-> claim_cells_r[k] != '0 && claim_cells_r[k] <= NCELLS_W'(MAX_TLP_CELLS));
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_wait
      a_waiting_sizes :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        waiting_r[k][i] |-> waiting_cells_r[k][i] != '0 &&
                            waiting_cells_r[k][i] <= NCELLS_W'(MAX_TLP_CELLS));
    end
    a_appointed_not_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (appoint_hot[k] & granted_kind[k]) == '0);
    a_fill_only_due :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_hot[k] |-> i_fill_due[k]);
  end
  a_one_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_fill_hot));
`endif

endmodule
