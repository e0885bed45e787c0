// Reservation requests in flight and their answers
module ins_seq_flight
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS   = MAX_PORTS,
    localparam int SUBS        = NUM_VCS * 4,
    localparam int SUB_W       = $clog2(SUBS),
    localparam int NUM_STREAMS = NUM_PORTS * SUBS,
    localparam int STREAM_W    = $clog2(NUM_STREAMS),
    localparam int EGRESS_W    = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int OUT_W       = 3,
    localparam int PICKS       = 2
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [PORT_W-1:0] i_port_id,

    // Requests to send, one lane per pick
    input logic     [   PICKS-1:0] i_send,
    input logic     [STREAM_W-1:0] i_send_stream [PICKS],
    input seq_ptr_t                i_send_ptr    [PICKS],
    input logic     [   PICKS-1:0] i_send_par,
    input logic     [NCELLS_W-1:0] i_send_ncells [PICKS],
    input logic     [   SEQ_W-1:0] i_send_seq    [PICKS],
    input logic     [   PICKS-1:0] i_send_retry,
    input logic     [   SEQ_W-1:0] i_send_restamp[PICKS],

    // Reservations with every egress
    output resv_req_t o_resv_req[NUM_PORTS],
    input  resv_rsp_t i_resv_rsp[NUM_PORTS],

    // Answers per stream; stale answers are those due after a deny of the stream
    input  logic [      OUT_W-1:0] i_stale    [NUM_STREAMS],
    output logic [NUM_STREAMS-1:0] o_rsp_hit,
    output logic [NUM_STREAMS-1:0] o_rsp_grant,
    output logic [NUM_STREAMS-1:0] o_rsp_deny,
    output logic [NUM_STREAMS-1:0] o_next_hit,

    // The request answered on each lane and the next request of its stream still in flight,
    // for the go-back after a deny
    output logic     [NUM_PORTS-1:0] o_last_lane,
    output logic     [    PICKS-1:0] o_last_grant,
    output logic     [ STREAM_W-1:0] o_last_stream [PICKS],
    output seq_ptr_t                 o_last_ptr    [PICKS],
    output logic     [ NCELLS_W-1:0] o_last_ncells [PICKS],
    output logic     [    PICKS-1:0] o_last_par,
    output logic     [    PICKS-1:0] o_after_valid,
    output seq_ptr_t                 o_after_ptr   [PICKS],
    output logic     [ NCELLS_W-1:0] o_after_ncells[PICKS],

    // Field reads for binding, a cycle ahead of the answer, and the granted TLPs
    output logic        [PICKS-1:0] o_info_re,
    output seq_ptr_t                o_info_ptr[PICKS],
    output ready_push_t             o_bind    [PICKS]
);

  localparam int STAGES = RESV_LATENCY + 1;
  localparam int LAST = STAGES - 1;

  // Request in flight on one lane
  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
    seq_ptr_t            ptr;
    logic                par;
    logic [NCELLS_W-1:0] ncells;
    logic [SEQ_W-1:0]    restamp;
  } flight_t;

  flight_t               flight_r    [STAGES] [PICKS];
  logic      [SEQ_W-1:0] req_seq_r   [ PICKS];
  logic      [PICKS-1:0] req_retry_r;
  logic      [PICKS-1:0] after_valid_r;
  seq_ptr_t              after_ptr_r   [PICKS];
  logic   [NCELLS_W-1:0] after_ncells_r[PICKS];
  logic      [PICKS-1:0] lane_live;
  logic      [PICKS-1:0] lane_grant;
  resv_rsp_t             lane_rsp    [ PICKS];

  function automatic logic [EGRESS_W-1:0] egress_of(input logic [STREAM_W-1:0] stream);
    return EGRESS_W'(stream >> SUB_W);
  endfunction

  // Register the requests and carry them until answered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < PICKS; k++) begin
        for (int t = 0; t < STAGES; t++) begin
          flight_r[t][k].valid <= 1'b0;
        end
      end
    end else begin
      for (int k = 0; k < PICKS; k++) begin
        flight_r[0][k].valid   <= i_send[k];
        flight_r[0][k].stream  <= i_send_stream[k];
        flight_r[0][k].ptr     <= i_send_ptr[k];
        flight_r[0][k].par     <= i_send_par[k];
        flight_r[0][k].ncells  <= i_send_ncells[k];
        flight_r[0][k].restamp <= i_send_restamp[k];
        req_seq_r[k]           <= i_send_seq[k];
        req_retry_r[k]         <= i_send_retry[k];
        for (int t = 1; t < STAGES; t++) begin
          flight_r[t][k] <= flight_r[t-1][k];
        end
      end
    end
  end

  // Drive each egress from the lane that holds its request
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      o_resv_req[e] = '0;
      for (int k = 0; k < PICKS; k++) begin
        if (flight_r[0][k].valid && egress_of(flight_r[0][k].stream) == EGRESS_W'(e)) begin
          o_resv_req[e].valid  = 1'b1;
          o_resv_req[e].vc     = VC_W'(flight_r[0][k].stream >> 2);
          o_resv_req[e].cls    = tlp_class_e'(flight_r[0][k].stream[1:0]);
          o_resv_req[e].seq    = req_seq_r[k];
          o_resv_req[e].ncells = flight_r[0][k].ncells;
          o_resv_req[e].retry  = req_retry_r[k];
        end
      end
    end
  end

  // Decode the streams due in two cycles and the lanes due next cycle, so that the choice and
  // the matching of an answer take flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_next_hit  <= '0;
      o_rsp_hit   <= '0;
      o_last_lane <= '0;
    end else begin
      o_next_hit <= '0;
      for (int k = 0; k < PICKS; k++) begin
        if (flight_r[LAST-2][k].valid) begin
          o_next_hit[flight_r[LAST-2][k].stream] <= 1'b1;
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        o_rsp_hit[s] <= o_next_hit[s] && (s % 4 != 3);
      end
      for (int e = 0; e < NUM_PORTS; e++) begin
        o_last_lane[e] <= flight_r[LAST-1][1].valid &&
            (egress_of(flight_r[LAST-1][1].stream) == EGRESS_W'(e));
      end
    end
  end

  // Match the answers with the streams. Only one lane can be due at an egress, so each
  // stream takes the grant bit straight from its own egress.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic live;
      live = o_rsp_hit[s] && (i_stale[s] == '0);
      o_rsp_grant[s] = live && i_resv_rsp[s/SUBS].grant;
      o_rsp_deny[s] = live && !i_resv_rsp[s/SUBS].grant;
    end
  end

  // Find the answer of each lane
  always_comb begin
    for (int k = 0; k < PICKS; k++) begin
      logic [STREAM_W-1:0] s;
      s = flight_r[LAST][k].stream;
      lane_rsp[k] = i_resv_rsp[egress_of(s)];
      lane_live[k] = flight_r[LAST][k].valid && (i_stale[s] == '0);
      lane_grant[k] = lane_live[k] && lane_rsp[k].grant;
      o_last_ptr[k] = flight_r[LAST][k].ptr;
      o_last_grant[k] = lane_grant[k];
      o_last_stream[k] = s;
      o_last_ncells[k] = flight_r[LAST][k].ncells;
      o_last_par[k] = flight_r[LAST][k].par;
    end
  end

  // Find the request sent next after each answered one in its stream. Requests of a stream are
  // sent in order, one a cycle at most, so it is the oldest one of the stream still in flight.
  // The search over the older stages is made a cycle ahead, which leaves only the newest
  // stage to compare in the cycle of the answer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_valid_r <= '0;
    end else begin
      for (int k = 0; k < PICKS; k++) begin
        after_valid_r[k] <= 1'b0;
        for (int t = 0; t < LAST - 1; t++) begin
          for (int j = 0; j < PICKS; j++) begin
            if (flight_r[t][j].valid && flight_r[t][j].stream == flight_r[LAST-1][k].stream) begin
              after_valid_r[k] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PICKS; k++) begin
      for (int t = 0; t < LAST - 1; t++) begin
        for (int j = 0; j < PICKS; j++) begin
          if (flight_r[t][j].valid && flight_r[t][j].stream == flight_r[LAST-1][k].stream) begin
            after_ptr_r[k]    <= flight_r[t][j].ptr;
            after_ncells_r[k] <= flight_r[t][j].ncells;
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < PICKS; k++) begin
      o_after_valid[k]  = after_valid_r[k];
      o_after_ptr[k]    = after_ptr_r[k];
      o_after_ncells[k] = after_ncells_r[k];
      if (!after_valid_r[k]) begin
        for (int j = 0; j < PICKS; j++) begin
          if (flight_r[0][j].valid && flight_r[0][j].stream == flight_r[LAST][k].stream) begin
            o_after_valid[k]  = 1'b1;
            o_after_ptr[k]    = flight_r[0][j].ptr;
            o_after_ncells[k] = flight_r[0][j].ncells;
          end
        end
      end
    end
  end

  // Read the fields of every request a cycle before its answer
  always_comb begin
    for (int k = 0; k < PICKS; k++) begin
      o_info_re[k]  = flight_r[LAST-1][k].valid;
      o_info_ptr[k] = flight_r[LAST-1][k].ptr;
    end
  end

  // Hand granted TLPs to binding on their own lane
  always_comb begin
    for (int k = 0; k < PICKS; k++) begin
      logic [STREAM_W-1:0] s;
      s                      = flight_r[LAST][k].stream;
      o_bind[k]              = '0;
      o_bind[k].valid        = lane_grant[k];
      o_bind[k].tag          = flight_r[LAST][k].ptr.tag;
      o_bind[k].meta.src     = i_port_id;
      o_bind[k].meta.dst     = PORT_W'(egress_of(s));
      o_bind[k].meta.vc      = VC_W'(s >> 2);
      o_bind[k].meta.cls     = tlp_class_e'(s[1:0]);
      o_bind[k].meta.seq     = lane_rsp[k].seq;
      o_bind[k].meta.barrier = flight_r[LAST][k].restamp;
      o_bind[k].meta.pool    = lane_rsp[k].pool;
      o_bind[k].meta.ncells  = flight_r[LAST][k].ncells;
    end
  end

`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0] expected;
  logic                 grant_error;

  always_comb begin
    expected    = '0;
    grant_error = 1'b0;
    for (int k = 0; k < PICKS; k++) begin
      if (flight_r[LAST][k].valid) begin
        expected[egress_of(flight_r[LAST][k].stream)] = 1'b1;
        grant_error = grant_error || (!lane_live[k] && lane_rsp[k].grant);
      end
    end
  end

  a_no_grant_while_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !grant_error);
  a_lanes_distinct_egress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flight_r[0][0].valid && flight_r[0][1].valid) |->
      (egress_of(
      flight_r[0][0].stream
  ) != egress_of(
      flight_r[0][1].stream
  )));
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_rsp
    a_answer_when_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resv_rsp[e].valid == expected[e]);
  end
  for (genvar k = 0; k < PICKS; k++) begin : g_lane
    a_answer_names_stream :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flight_r[LAST][k].valid |->
        ((lane_rsp[k].vc == VC_W'(flight_r[LAST][k].stream >> 2)) &&
         (lane_rsp[k].cls == tlp_class_e'(flight_r[LAST][k].stream[1:0]))));
  end
`endif

endmodule
