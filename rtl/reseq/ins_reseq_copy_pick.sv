// Read choice of the release copy
module ins_reseq_copy_pick
  import ins_pkg::*;
#(
    parameter  int BANKS  = 8,
    parameter  int WINDOW = 32,
    localparam int SLOT_W = $clog2(RESEQ_CELLS),
    localparam int WIN_W  = $clog2(WINDOW)
) (
    // Clock and reset for the checks only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    // Window entries still to read, their place from the head, and their cell addresses
    input logic [WINDOW-1:0] i_unread,
    input logic [WINDOW-1:0] i_from_head,
    input logic [SLOT_W-1:0] i_addr     [WINDOW],
    input logic [ BANKS-1:0] i_bank     [WINDOW],

    // The oldest unread cell of the four oldest banks, one per read lane
    output logic [        WINDOW-1:0] o_chosen,
    output logic [CELLS_PER_BEAT-1:0] o_choose,
    output logic [         WIN_W-1:0] o_choose_slot[CELLS_PER_BEAT],
    output logic [        SLOT_W-1:0] o_choose_addr[CELLS_PER_BEAT]
);

  localparam int LANES = CELLS_PER_BEAT;
  localparam int BANK_W = $clog2(BANKS);
  localparam int LOW_W = SLOT_W - BANK_W;
  localparam int BANK_RANK_W = $clog2(BANKS);

  logic [     WINDOW-1:0] bank_pick[BANKS];
  logic [      BANKS-1:0] bank_any;
  logic [        WIN_W:0] bank_key [BANKS];
  logic [      LOW_W-1:0] bank_low [BANKS];
  logic [BANK_RANK_W-1:0] bank_rank[BANKS];

  // Keep the lowest set bit of two window lengths, with a prefix OR of log depth
  function automatic logic [2*WINDOW-1:0] lowest_one(input logic [2*WINDOW-1:0] vec);
    logic [2*WINDOW-1:0] below;
    below = vec << 1;
    for (int level = 0; level <= WIN_W; level++) begin
      for (int i = 2 * WINDOW - 1; i >= (1 << level); i--) begin
        below[i] = below[i] | below[i-(1<<level)];
      end
    end
    return vec & ~below;
  endfunction

  // Find the oldest unread entry of every bank, from the bank of each entry decoded as it
  // entered the window. Entries from the head to the end of the ring
  // come before the ones that wrapped, so the entries past the head are put below all
  // entries in a vector of two window lengths and its lowest bit wins. Its place in that
  // vector is the age key.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [  WINDOW-1:0] in_bank;
      logic [2*WINDOW-1:0] first;
      for (int i = 0; i < WINDOW; i++) begin
        in_bank[i] = i_unread[i] && i_bank[i][b];
      end
      first        = lowest_one({in_bank, in_bank & i_from_head});
      bank_pick[b] = first[WINDOW-1:0] | first[2*WINDOW-1:WINDOW];
      bank_any[b]  = (in_bank != '0);
      bank_key[b]  = '0;
      bank_low[b]  = '0;
      for (int k = 0; k < 2 * WINDOW; k++) begin
        if (first[k]) begin
          bank_key[b] = bank_key[b] | (WIN_W + 1)'(unsigned'(k));
        end
      end
      for (int i = 0; i < WINDOW; i++) begin
        if (bank_pick[b][i]) begin
          bank_low[b] = bank_low[b] | i_addr[i][SLOT_W-BANK_W-1:0];
        end
      end
    end
  end

  // Rank the candidates by age over the banks, and give the four oldest the read lanes
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_rank[b] = '0;
      for (int c = 0; c < BANKS; c++) begin
        if ((c != b) && bank_any[c] && (bank_key[c] < bank_key[b])) begin
          bank_rank[b] = bank_rank[b] + 1'b1;
        end
      end
    end
    o_chosen = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_rank[b] < BANK_RANK_W'(LANES)) begin
        o_chosen = o_chosen | bank_pick[b];
      end
    end
    for (int p = 0; p < LANES; p++) begin
      o_choose[p]      = 1'b0;
      o_choose_slot[p] = '0;
      o_choose_addr[p] = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (bank_any[b] && (bank_rank[b] == BANK_RANK_W'(p))) begin
          o_choose[p]      = 1'b1;
          o_choose_slot[p] = o_choose_slot[p] | bank_key[b][WIN_W-1:0];
          o_choose_addr[p] = o_choose_addr[p] | {BANK_W'(unsigned'(b)), bank_low[b]};
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Check the lanes against the oldest unread cell of every bank found over every pair of
  // window entries, and its rank taken over every entry
  logic [WINDOW-1:0] older      [WINDOW];
  logic [WINDOW-1:0] bank_first;
  int                first_rank [WINDOW];

  always_comb begin
    for (int j = 0; j < WINDOW; j++) begin
      for (int i = 0; i < WINDOW; i++) begin
        if (j < i) begin
          older[j][i] = i_from_head[j] || !i_from_head[i];
        end else if (j > i) begin
          older[j][i] = i_from_head[j] && !i_from_head[i];
        end else begin
          older[j][i] = 1'b0;
        end
      end
    end
    for (int i = 0; i < WINDOW; i++) begin
      logic blocked;
      blocked = 1'b0;
      for (int j = 0; j < WINDOW; j++) begin
        if (i_unread[j] && older[j][i] &&
            (i_addr[j][SLOT_W-1-:BANK_W] == i_addr[i][SLOT_W-1-:BANK_W])) begin
          blocked = 1'b1;
        end
      end
      bank_first[i] = i_unread[i] && !blocked;
    end
    for (int i = 0; i < WINDOW; i++) begin
      first_rank[i] = 0;
      for (int j = 0; j < WINDOW; j++) begin
        first_rank[i] = first_rank[i] + int'(bank_first[j] && older[j][i]);
      end
    end
  end

  for (genvar p = 0; p < LANES; p++) begin : g_chk_choice
    a_lane_takes_its_rank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_choose[p] |-> (bank_first[o_choose_slot[p]] && (first_rank[o_choose_slot[p]] == p)));
    a_lane_empty_only_past_candidates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_choose[p] |-> ($countones(
        bank_first
    ) <= p));
  end
  for (genvar i = 0; i < WINDOW; i++) begin : g_chk_bank
    a_bank_matches_addr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_unread[i] |-> (i_bank[i] == (BANKS'(1) << i_addr[i][SLOT_W-1-:BANK_W])));
  end
  for (genvar i = 0; i < WINDOW; i++) begin : g_chk_chosen
    a_chosen_oldest_four :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_chosen[i] == (bank_first[i] && (first_rank[i] < LANES)));
  end
`endif

endmodule
