// Aged request claims
module ins_plane_claim
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS,
    parameter int AGE_LIMIT = 63,
    localparam int AGE_W    = $clog2(AGE_LIMIT + 1),
    localparam int IDX_W    = $clog2(NUM_PORTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_PORTS-1:0] i_req      [NUM_PORTS],
    input logic [NUM_PORTS-1:0] i_grant,
    input logic [    IDX_W-1:0] i_grant_dst[NUM_PORTS],

    // Request mask, rows per input
    output logic [NUM_PORTS-1:0] o_mask[NUM_PORTS]
);

  logic [    AGE_W-1:0] age_r      [NUM_PORTS] [NUM_PORTS];
  logic [NUM_PORTS-1:0] aged       [NUM_PORTS];
  logic [NUM_PORTS-1:0] served     [NUM_PORTS];

  // Frame members and claims, one claim per input and per output at most
  logic [NUM_PORTS-1:0] frame_r    [NUM_PORTS];
  logic [NUM_PORTS-1:0] frame_nxt  [NUM_PORTS];
  logic                 frame_empty;
  logic [NUM_PORTS-1:0] in_claim_r;
  logic [    IDX_W-1:0] in_dst_r   [NUM_PORTS];
  logic [NUM_PORTS-1:0] out_claim_r;
  logic [NUM_PORTS-1:0] in_done;
  logic [NUM_PORTS-1:0] in_claim_nxt;
  logic [    IDX_W-1:0] in_dst_nxt [NUM_PORTS];
  logic [NUM_PORTS-1:0] out_claim_nxt;
  logic [NUM_PORTS-1:0] mask_r     [NUM_PORTS];
  logic [NUM_PORTS-1:0] mask_nxt   [NUM_PORTS];

  // Claim picker
  logic [NUM_PORTS-1:0] free       [NUM_PORTS];
  logic [NUM_PORTS-1:0] free_inputs;
  logic [NUM_PORTS-1:0] pick_src;
  logic [NUM_PORTS-1:0] pick_dst;
  logic [    IDX_W-1:0] src_index;
  logic [    IDX_W-1:0] dst_index;
  logic                 pick_valid;
  logic                 row_valid_r;
  logic [    IDX_W-1:0] row_src_r;
  logic [NUM_PORTS-1:0] row_r;
  logic                 pick_valid_r;
  logic [    IDX_W-1:0] pick_src_r;
  logic [    IDX_W-1:0] pick_dst_r;
  logic                 commit;
  logic [    IDX_W-1:0] src_ptr_r;
  logic [    IDX_W-1:0] dst_ptr_r  [NUM_PORTS];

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

  function automatic logic [NUM_PORTS-1:0] rr_pick(input logic [NUM_PORTS-1:0] vec,
                                                   input logic [IDX_W-1:0] ptr);
    logic [NUM_PORTS-1:0] upper;
    upper = vec & ~((NUM_PORTS'(1) << ptr) - 1'b1);
    return (upper != '0) ? lowest(upper) : lowest(vec);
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

  function automatic logic [IDX_W-1:0] next_index(input logic [IDX_W-1:0] index);
    return (index == IDX_W'(NUM_PORTS - 1)) ? '0 : index + 1'b1;
  endfunction

  // Mark pairs that are granted now or whose request went away
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        served[i][e] = !i_req[i][e] || (i_grant[i] && i_grant_dst[i] == IDX_W'(e));
      end
    end
  end

  // Age every request that is not granted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int e = 0; e < NUM_PORTS; e++) begin
          age_r[i][e] <= '0;
        end
      end
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int e = 0; e < NUM_PORTS; e++) begin
          if (served[i][e]) begin
            age_r[i][e] <= '0;
          end else if (age_r[i][e] != AGE_W'(AGE_LIMIT)) begin
            age_r[i][e] <= age_r[i][e] + 1'b1;
          end
        end
      end
    end
  end

  // Admit every aged pair at once when the frame has emptied, and drop members as they are served.
  // A pair that ages during a frame waits for the next one, so that no younger pair can take a
  // port ahead of a member more than once per frame.
  always_comb begin
    frame_empty = 1'b1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      frame_empty = frame_empty && (frame_r[i] == '0);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        aged[i][e] = (age_r[i][e] == AGE_W'(AGE_LIMIT));
      end
      frame_nxt[i] = (frame_empty ? aged[i] : frame_r[i]) & ~served[i];
    end
  end

  // Pick a new claim in three steps, one pick at a time: an input with an unclaimed member
  // whose output is unclaimed, then one of its outputs, then the claim is taken if its pair is
  // still a member. Each step is one round-robin choice, which keeps the picker short.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      free[i]        = in_claim_r[i] ? '0 : (frame_r[i] & ~out_claim_r);
      free_inputs[i] = (free[i] != '0);
    end
    pick_valid = !row_valid_r && !pick_valid_r && (free_inputs != '0);
    pick_src   = rr_pick(free_inputs, src_ptr_r);
    src_index  = index_of(pick_src);
    pick_dst   = rr_pick(row_r, dst_ptr_r[row_src_r]);
    dst_index  = index_of(pick_dst);
    commit     = pick_valid_r && frame_r[pick_src_r][pick_dst_r] && !served[pick_src_r][pick_dst_r];
  end

  // End a claim when its pair is granted or its request goes away
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_done[i] = in_claim_r[i] && served[i][in_dst_r[i]];
    end
  end

  // Drop served claims, then take the committed one
  always_comb begin
    in_claim_nxt  = in_claim_r;
    out_claim_nxt = out_claim_r;
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_dst_nxt[i] = in_dst_r[i];
      if (in_done[i]) begin
        in_claim_nxt[i]            = 1'b0;
        out_claim_nxt[in_dst_r[i]] = 1'b0;
      end
    end
    if (commit) begin
      in_claim_nxt[pick_src_r]  = 1'b1;
      in_dst_nxt[pick_src_r]    = pick_dst_r;
      out_claim_nxt[pick_dst_r] = 1'b1;
    end
  end

  // Hold each claimed input and output for each other, with the mask in flops because it
  // gates every request of the matcher
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      mask_nxt[i] = in_claim_nxt[i] ? (NUM_PORTS'(1) << in_dst_nxt[i]) : ~out_claim_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_claim_r   <= '0;
      out_claim_r  <= '0;
      src_ptr_r    <= '0;
      row_valid_r  <= 1'b0;
      row_src_r    <= '0;
      row_r        <= '0;
      pick_valid_r <= 1'b0;
      pick_src_r   <= '0;
      pick_dst_r   <= '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        frame_r[i]   <= '0;
        in_dst_r[i]  <= '0;
        dst_ptr_r[i] <= '0;
        mask_r[i]    <= '1;
      end
    end else begin
      in_claim_r   <= in_claim_nxt;
      out_claim_r  <= out_claim_nxt;
      row_valid_r  <= pick_valid;
      row_src_r    <= src_index;
      row_r        <= free[src_index];
      pick_valid_r <= row_valid_r;
      pick_src_r   <= row_src_r;
      pick_dst_r   <= dst_index;
      for (int i = 0; i < NUM_PORTS; i++) begin
        frame_r[i]  <= frame_nxt[i];
        in_dst_r[i] <= in_dst_nxt[i];
        mask_r[i]   <= mask_nxt[i];
      end
      if (pick_valid_r) begin
        src_ptr_r             <= next_index(pick_src_r);
        dst_ptr_r[pick_src_r] <= next_index(pick_dst_r);
      end
    end
  end

  assign o_mask = mask_r;

`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0] claimed_outputs;
  always_comb begin
    claimed_outputs = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (in_claim_r[i]) begin
        claimed_outputs = claimed_outputs | (NUM_PORTS'(1) << in_dst_r[i]);
      end
    end
  end

  a_claims_match_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claimed_outputs == out_claim_r);
  a_claims_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(out_claim_r) == $countones(in_claim_r));

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_check
    a_claim_in_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_claim_r[i] |-> frame_r[i][in_dst_r[i]]);
    a_member_aged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (frame_r[i] & ~aged[i]) == '0);
  end
`endif

endmodule
