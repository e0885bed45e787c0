// Reservation request choice
module ins_seq_pick
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS       = MAX_PORTS,
    localparam int SUBS            = NUM_VCS * 4,
    localparam int SUB_W           = $clog2(SUBS),
    localparam int NUM_STREAMS     = NUM_PORTS * SUBS,
    localparam int STREAM_W        = $clog2(NUM_STREAMS),
    localparam int EGRESS_W        = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int COUNT_W         = $clog2(IBUF_TAGS + 1),
    localparam int OUT_W           = 3,
    localparam int MAX_OUTSTANDING = 4,
    localparam int PICKS           = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stream state, from flops
    input logic [    COUNT_W-1:0] i_count   [NUM_STREAMS],
    input logic [    COUNT_W-1:0] i_met_cnt [NUM_STREAMS],
    input logic [      OUT_W-1:0] i_sent    [NUM_STREAMS],
    input logic [      OUT_W-1:0] i_stale   [NUM_STREAMS],
    input logic [NUM_STREAMS-1:0] i_waiting,
    input logic [NUM_STREAMS-1:0] i_single,
    input logic [NUM_STREAMS-1:0] i_rsp_hit,
    input logic [NUM_STREAMS-1:0] i_next_hit,

    // TLPs of this cycle that may be sent at once if their stream is idle
    input logic [NUM_SEGS-1:0] i_arrival,
    input logic [STREAM_W-1:0] i_arrival_stream[NUM_SEGS],
    input logic [NUM_SEGS-1:0] i_fast_ok,

    // Arrivals sent in their enqueue cycle, and the request lane each takes
    output logic [NUM_SEGS-1:0] o_fast,
    output logic [NUM_SEGS-1:0] o_fast_lane,

    // Registered choice, as an index and one-hot
    output logic [      PICKS-1:0] o_choice_valid,
    output logic [   STREAM_W-1:0] o_choice_stream[PICKS],
    output logic [NUM_STREAMS-1:0] o_choice_hot   [PICKS]
);

  logic [NUM_STREAMS-1:0] pending_send;
  logic [NUM_STREAMS-1:0] hot_nxt      [PICKS];
  logic [NUM_STREAMS-1:0] can_request;
  logic [NUM_STREAMS-1:0] idle_ok;
  logic [   NUM_SEGS-1:0] arrival;
  logic [      PICKS-1:0] choice_valid;
  logic [   STREAM_W-1:0] choice_stream [    PICKS];
  logic [      SUB_W-1:0] sub_pick      [NUM_PORTS];
  logic [  NUM_PORTS-1:0] egress_valid;
  logic                   egress_any;
  logic [   EGRESS_W-1:0] egress_first;
  logic [   EGRESS_W-1:0] egress_second;
  logic [   EGRESS_W-1:0] egress_ptr_r;
  logic [      SUB_W-1:0] sub_ptr_r     [NUM_PORTS];
  logic [      SUB_W-1:0] sub_ptr       [NUM_PORTS];
  logic [   EGRESS_W-1:0] egress_ptr;

  function automatic logic [EGRESS_W-1:0] egress_of(input logic [STREAM_W-1:0] stream);
    return EGRESS_W'(stream >> SUB_W);
  endfunction

  // The choice held in the register, one bit per stream
  assign pending_send = o_choice_hot[0] | o_choice_hot[1];

  // Streams that may be chosen now and send next cycle
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic [COUNT_W:0] sent_after;
      logic [  OUT_W:0] outstanding;
      logic             posted;
      logic             common_ok;
      logic             single_wait;
      posted = (s % 4 == int'(CLS_P));
      sent_after = (COUNT_W + 1)'(i_sent[s]) + (COUNT_W + 1)'(pending_send[s]);

      // Count what is outstanding once the send a cycle from now is made
      outstanding = (OUT_W + 1)'(i_sent[s]) + (OUT_W + 1)'(i_stale[s]) +
                    (OUT_W + 1)'(pending_send[s]) - (OUT_W + 1)'(i_rsp_hit[s]) -
                    (OUT_W + 1)'(i_next_hit[s]);

      // Once a retry has been denied, keep one request outstanding until a grant comes back, so
      // that a stream denied again and again does not fill the request slots with stale requests.
      // The next request may be chosen in the cycle before that answer, because it is sent
      // only if the answer is a grant: a deny starts a retry gap, which drops the send.
      common_ok = (s % 4 != 3) && (outstanding < (OUT_W + 1)'(MAX_OUTSTANDING)) &&
                  !i_waiting[s];
      single_wait = i_single[s] && (sent_after != '0);

      // A queued TLP not yet requested
      can_request[s] = common_ok && !(single_wait && !(i_next_hit[s] && i_stale[s] == '0 &&
                                                      sent_after == (COUNT_W + 1)'(1))) &&
                       (sent_after < (COUNT_W + 1)'(i_count[s])) &&
                       (posted || (sent_after < (COUNT_W + 1)'(i_met_cnt[s])));

      // Nothing left to request, so a TLP arriving now can be sent at once
      idle_ok[s] = common_ok && !single_wait && (sent_after == (COUNT_W + 1)'(i_count[s])) &&
                   (posted || (i_met_cnt[s] == i_count[s]));
    end

    for (int l = 0; l < NUM_SEGS; l++) begin
      arrival[l] = i_arrival[l] && idle_ok[i_arrival_stream[l]];
    end
  end

  // Send an arrival at once on a lane and to an egress that the registered choice leaves
  // free. The choice may still be dropped by a deny, which only wastes its lane.
  always_comb begin
    logic [EGRESS_W-1:0] egress       [NUM_SEGS];
    logic [NUM_SEGS-1:0] egress_clear;
    for (int l = 0; l < NUM_SEGS; l++) begin
      egress[l] = egress_of(i_arrival_stream[l]);
      egress_clear[l] = 1'b1;
      for (int k = 0; k < PICKS; k++) begin
        if (o_choice_valid[k] && egress_of(o_choice_stream[k]) == egress[l]) begin
          egress_clear[l] = 1'b0;
        end
      end
    end
    o_fast = '0;
    o_fast_lane = '0;
    if (arrival[0] && i_fast_ok[0] && egress_clear[0] && !o_choice_valid[1]) begin
      o_fast[0] = 1'b1;
      o_fast_lane[0] = o_choice_valid[0];
    end
    if (arrival[1] && i_fast_ok[1] && egress_clear[1]) begin
      if (!o_fast[0]) begin
        o_fast[1] = !o_choice_valid[1];
        o_fast_lane[1] = o_choice_valid[0];
      end else begin
        o_fast[1] = !o_choice_valid[0] && (egress[1] != egress[0]);
        o_fast_lane[1] = 1'b1;
      end
    end
  end

  // Take the round-robin pointers past the choice still in the register
  always_comb begin
    egress_ptr = egress_ptr_r;
    if (o_choice_valid[0]) begin
      egress_ptr = egress_of(o_choice_stream[0]) + 1'b1;
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      sub_ptr[e] = sub_ptr_r[e];
      for (int k = 0; k < PICKS; k++) begin
        if (o_choice_valid[k] && egress_of(o_choice_stream[k]) == EGRESS_W'(e)) begin
          sub_ptr[e] = SUB_W'(o_choice_stream[k]) + 1'b1;
        end
      end
    end
  end

  // Choose a stream per egress
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_egress
    // Only the first pick is used
    /* verilator lint_off UNUSEDSIGNAL */
    logic             sub_two;
    logic [SUB_W-1:0] sub_down;
    /* verilator lint_on UNUSEDSIGNAL */

    ins_seq_rr #(
        .N(SUBS)
    ) u_sub (
        .i_req (can_request[e*SUBS+:SUBS]),
        .i_ptr (sub_ptr[e]),
        .o_any (egress_valid[e]),
        .o_two (sub_two),
        .o_up  (sub_pick[e]),
        .o_down(sub_down)
    );
  end

  // Choose two egresses from opposite ends of a pointer
  /* verilator lint_off UNUSEDSIGNAL */
  logic egress_two;
  /* verilator lint_on UNUSEDSIGNAL */

  ins_seq_rr #(
      .N(NUM_PORTS)
  ) u_egress (
      .i_req (egress_valid),
      .i_ptr (egress_ptr),
      .o_any (egress_any),
      .o_two (egress_two),
      .o_up  (egress_first),
      .o_down(egress_second)
  );

  // Fill the slots with the two picks. An arrival that was not sent at once is queued and
  // is picked from the next cycle on, which keeps the late enqueue off the choice.
  always_comb begin
    logic [NUM_STREAMS-1:0] first_hot;
    logic [NUM_STREAMS-1:0] second_hot;

    // Decode each pick on its own, so that the one-hot choice is ready with the index
    for (int e = 0; e < NUM_PORTS; e++) begin
      for (int j = 0; j < SUBS; j++) begin
        first_hot[e*SUBS+j]  = (egress_first == EGRESS_W'(e)) && (sub_pick[e] == SUB_W'(j));
        second_hot[e*SUBS+j] = (egress_second == EGRESS_W'(e)) && (sub_pick[e] == SUB_W'(j));
      end
    end
    choice_stream[0] = STREAM_W'({egress_first, sub_pick[egress_first]});
    choice_stream[1] = STREAM_W'({egress_second, sub_pick[egress_second]});
    choice_valid[0]  = egress_any;
    choice_valid[1]  = egress_any && (egress_second != egress_first);
    hot_nxt[0]       = choice_valid[0] ? first_hot : '0;
    hot_nxt[1]       = choice_valid[1] ? second_hot : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_choice_valid <= '0;
      o_choice_hot   <= '{default: '0};
      egress_ptr_r   <= '0;
      for (int e = 0; e < NUM_PORTS; e++) begin
        sub_ptr_r[e] <= '0;
      end
    end else begin
      o_choice_valid  <= choice_valid;
      o_choice_stream <= choice_stream;
      o_choice_hot    <= hot_nxt;

      // Keep the pointers past the registered choice
      egress_ptr_r    <= egress_ptr;
      for (int e = 0; e < NUM_PORTS; e++) begin
        sub_ptr_r[e] <= sub_ptr[e];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar k = 0; k < PICKS; k++) begin : g_hot
    a_hot_matches_choice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_choice_valid[k] ? (o_choice_hot[k] == (NUM_STREAMS'(1) << o_choice_stream[k])) :
                           (o_choice_hot[k] == '0)));
  end
  a_picks_distinct_egress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_choice_valid[0] && o_choice_valid[1]) |->
      (egress_of(
      o_choice_stream[0]
  ) != egress_of(
      o_choice_stream[1]
  )));
`endif

endmodule
