// Plane matcher
module ins_plane_match
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Candidate pairs, rows per input, already masked by eligibility and claims
    input logic [NUM_PORTS-1:0] i_cand[NUM_PORTS],
    // The same before a pair granted now is set aside, for the second iteration, and the
    // pairs granted now whose inputs request other outputs
    input logic [NUM_PORTS-1:0] i_cand_all[NUM_PORTS],
    input logic [NUM_PORTS-1:0] i_aside[NUM_PORTS],
    // Claim mask and port eligibility of the cycle, for the second iteration
    input logic [NUM_PORTS-1:0] i_mask[NUM_PORTS],
    input logic [NUM_PORTS-1:0] i_in_ok,
    input logic [NUM_PORTS-1:0] i_out_ok,

    output logic [NUM_PORTS-1:0] o_grant,
    output logic [NUM_PORTS-1:0] o_decision,
    output logic [NUM_PORTS-1:0] o_decision_map[NUM_PORTS],
    // The decision that the grant register takes at the end of this cycle
    output logic [NUM_PORTS-1:0] o_next_map[NUM_PORTS],
    output logic [   PORT_W-1:0] o_grant_dst[NUM_PORTS],
    output logic                 o_pending
);

  localparam int IDX_W = $clog2(NUM_PORTS);

  // Grant pointer per output, accept pointer per input, each held as the mask of the
  // positions after the last pick so that no index is decoded on the way to the next pick
  logic [NUM_PORTS-1:0] grant_ptr_r   [NUM_PORTS];
  logic [NUM_PORTS-1:0] grant_ptr_nxt [NUM_PORTS];
  logic [NUM_PORTS-1:0] grant_after_r [NUM_PORTS];
  logic [NUM_PORTS-1:0] accept_ptr_r  [NUM_PORTS];
  logic [NUM_PORTS-1:0] accept_ptr_nxt[NUM_PORTS];

  // First iteration
  logic [NUM_PORTS-1:0] first_grant   [NUM_PORTS];
  logic [NUM_PORTS-1:0] first_offer   [NUM_PORTS];
  logic [NUM_PORTS-1:0] first_accept  [NUM_PORTS];
  logic [NUM_PORTS-1:0] first_match_r [NUM_PORTS];
  logic [NUM_PORTS-1:0] cand_r        [NUM_PORTS];

  // Second iteration
  logic [NUM_PORTS-1:0] late_cand     [NUM_PORTS];
  logic [NUM_PORTS-1:0] kept          [NUM_PORTS];
  logic [NUM_PORTS-1:0] in_matched;
  logic [NUM_PORTS-1:0] out_matched;
  logic [NUM_PORTS-1:0] second_cand   [NUM_PORTS];
  logic [NUM_PORTS-1:0] second_grant  [NUM_PORTS];
  logic [NUM_PORTS-1:0] second_offer  [NUM_PORTS];
  logic [NUM_PORTS-1:0] second_accept [NUM_PORTS];
  logic [NUM_PORTS-1:0] round_match   [NUM_PORTS];
  logic [NUM_PORTS-1:0] final_match   [NUM_PORTS];
  logic [NUM_PORTS-1:0] grant_r;
  logic [NUM_PORTS-1:0] grant_map_r   [NUM_PORTS];
  logic [    IDX_W-1:0] grant_dst_r   [NUM_PORTS];

  // Keep the lowest set bit, with a log-depth prefix OR instead of an increment, which would
  // be built as a ripple chain across the vector
  function automatic logic [NUM_PORTS-1:0] lowest(input logic [NUM_PORTS-1:0] vec);
    logic [NUM_PORTS-1:0] below;
    below = vec << 1;
    for (int span = 1; span < NUM_PORTS; span = span * 2) begin
      below = below | (below << span);
    end
    return vec & ~below;
  endfunction

  // Round-robin pick from the first position the pointer mask allows, wrapping to the lowest
  function automatic logic [NUM_PORTS-1:0] rr_pick(input logic [NUM_PORTS-1:0] vec,
                                                   input logic [NUM_PORTS-1:0] after);
    logic [NUM_PORTS-1:0] upper;
    upper = vec & after;
    return (upper != '0) ? lowest(upper) : lowest(vec);
  endfunction

  // Mask of the positions above a one-hot pick; empty after the last position, which wraps
  function automatic logic [NUM_PORTS-1:0] above(input logic [NUM_PORTS-1:0] onehot);
    logic [NUM_PORTS-1:0] mask;
    mask = onehot << 1;
    for (int span = 1; span < NUM_PORTS; span = span * 2) begin
      mask = mask | (mask << span);
    end
    return mask;
  endfunction

  function automatic logic [IDX_W-1:0] index_of(input logic [NUM_PORTS-1:0] onehot);
    logic [IDX_W-1:0] index;
    index = '0;
    for (int b = 0; b < NUM_PORTS; b++) begin
      if (onehot[b]) begin
        index = index | IDX_W'(b);
      end
    end
    return index;
  endfunction

  // Grant and accept of the first iteration
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      logic [NUM_PORTS-1:0] column;
      for (int i = 0; i < NUM_PORTS; i++) begin
        column[i] = i_cand[i][e];
      end
      first_grant[e] = rr_pick(column, grant_ptr_nxt[e]);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        first_offer[i][e] = first_grant[e][i];
      end
      first_accept[i] = rr_pick(first_offer[i], accept_ptr_nxt[i]);
    end
  end

  // Move pointers one past first-iteration accepts. The move is made from the registered
  // match at the start of the next cycle, which keeps it off the path from the requests. A
  // grant that is accepted is the only one in its column, so the mask above each grant is
  // registered beside the match, and the match only chooses it.
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      logic [NUM_PORTS-1:0] column;
      for (int i = 0; i < NUM_PORTS; i++) begin
        column[i] = first_match_r[i][e];
      end
      grant_ptr_nxt[e] = (column != '0) ? grant_after_r[e] : grant_ptr_r[e];
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      accept_ptr_nxt[i] = (first_match_r[i] != '0) ? above(first_match_r[i]) : accept_ptr_r[i];
    end
  end

  // Register the first iteration with the candidates it saw
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        grant_ptr_r[p]   <= '0;
        accept_ptr_r[p]  <= '0;
        first_match_r[p] <= '0;
        cand_r[p]        <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        grant_ptr_r[p]   <= grant_ptr_nxt[p];
        accept_ptr_r[p]  <= accept_ptr_nxt[p];
        first_match_r[p] <= i_enable ? first_accept[p] : '0;
        cand_r[p]        <= i_cand[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      grant_after_r[e] <= above(first_grant[e]);
    end
  end

  // Run the second iteration on the candidates of this cycle and of the cycle before, under
  // this cycle's claims. The kept pairs come from registers only, so this cycle's candidates
  // enter late, and only the final pairs are checked against this cycle's exact eligibility.
  // A pair granted now is not kept, and is offered again only through this cycle's
  // candidates and only while its input requested no other output in the cycle before,
  // because its FIFO may be empty.
  always_comb begin
    out_matched = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      late_cand[i]  = ((cand_r[i] & ~grant_map_r[i]) | (i_cand_all[i] & ~i_aside[i])) & i_mask[i];
      kept[i]       = first_match_r[i] & i_mask[i] & ~grant_map_r[i];
      in_matched[i] = (kept[i] != '0);
      out_matched   = out_matched | kept[i];
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      second_cand[i] = in_matched[i] ? '0 : (late_cand[i] & ~out_matched);
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      logic [NUM_PORTS-1:0] column;
      for (int i = 0; i < NUM_PORTS; i++) begin
        column[i] = second_cand[i][e];
      end
      second_grant[e] = rr_pick(column, grant_ptr_nxt[e]);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        second_offer[i][e] = second_grant[e][i];
      end
      second_accept[i] = rr_pick(second_offer[i], accept_ptr_nxt[i]);
    end
  end

  // Register the decision and issue it next cycle
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      round_match[i] = kept[i] | second_accept[i];
      final_match[i] = i_in_ok[i] ? (round_match[i] & i_out_ok) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        grant_r[i]     <= 1'b0;
        grant_map_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        grant_r[i]     <= i_enable && (final_match[i] != '0);
        grant_map_r[i] <= final_match[i];
      end
    end
  end

  // Encode the destination before the register, so that it leaves the plane from a flop
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      grant_dst_r[i] <= index_of(final_match[i]);
    end
  end

  always_comb begin
    o_pending = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_grant[i]     = i_enable && grant_r[i];
      o_decision[i]  = grant_r[i];
      o_decision_map[i] = grant_map_r[i];
      o_next_map[i]  = final_match[i];
      o_grant_dst[i] = PORT_W'(grant_dst_r[i]);
      o_pending      = o_pending || (first_match_r[i] != '0) || grant_r[i];
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_pointer
    logic [NUM_PORTS-1:0] column;
    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        column[i] = first_match_r[i][e];
      end
    end

    a_grant_pointer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      column != '0 |-> grant_ptr_nxt[e] == above(column));
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_check
    a_one_output_per_input :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(final_match[i]));
    a_decision_is_candidate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      final_match[i] != '0 |-> (final_match[i] & late_cand[i]) != '0);
  end

  logic output_shared;
  always_comb begin
    logic [NUM_PORTS-1:0] used;
    used          = '0;
    output_shared = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      output_shared = output_shared | ((used & final_match[i]) != '0);
      used          = used | final_match[i];
    end
  end

  a_one_input_per_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !output_shared);
`endif

endmodule
