// Ingress sequencing and reservation
module ins_seq
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [PORT_W-1:0] i_port_id,

    // Enqueue from ins_ibuf
    input voq_desc_t i_enq[NUM_SEGS],

    // Reservations with every egress
    output resv_req_t o_resv_req[NUM_PORTS],
    input  resv_rsp_t i_resv_rsp[NUM_PORTS],

    // Plane lookup
    output bal_req_t o_bal_req[NUM_SEGS],
    input  bal_rsp_t i_bal_rsp[NUM_SEGS],

    // Bound TLPs to the ready FIFOs
    output ready_push_t                  o_ready       [NUM_SEGS],
    output logic        [NUM_PLANES-1:0] o_bind_pending
);

  // Streams are {egress, vc, class}, and class 3 is never used
  localparam int SUBS = NUM_VCS * 4;
  localparam int SUB_W = $clog2(SUBS);
  localparam int NUM_DOMAINS = NUM_PORTS * NUM_VCS;
  localparam int NUM_STREAMS = NUM_PORTS * SUBS;
  localparam int STREAM_W = $clog2(NUM_STREAMS);
  localparam int DOMAIN_W = $clog2(NUM_DOMAINS);
  localparam int EGRESS_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int NUM_TAGS = 1 << DESC_TAG_W;
  localparam int COUNT_W = DESC_TAG_W + 1;
  localparam int MAX_OUTSTANDING = 4;
  localparam int OUT_W = 3;
  localparam int HALF_SEQ = 1 << (SEQ_W - 1);
  localparam int REQ_STAGES = RESV_LATENCY + 1;
  localparam int LAST = REQ_STAGES - 1;
  localparam int GAP_TICK = 8;
  localparam int TICK_W = $clog2(GAP_TICK);
  localparam int MAX_BACKOFF = 2;
  localparam int BACKOFF_W = 2;
  localparam int GAP_W = MAX_BACKOFF + 2;
  localparam int PICKS = 2;

  typedef logic [DESC_TAG_W-1:0] tag_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [DOMAIN_W-1:0] domain_t;

  // A list entry is named by its tag and the enqueue lane whose table copy holds it
  typedef struct packed {
    logic lane;
    tag_t tag;
  } ptr_t;

  // Link to the next TLP of a stream, with what requests and met pointers need of it
  typedef struct packed {
    ptr_t                ptr;
    logic [NCELLS_W-1:0] ncells;
    seq_t                barrier;
    logic                free;
  } link_t;

  localparam int LINK_W = $bits(link_t);
  localparam int LINK_READS = 2 * PICKS;

  // Request in flight toward an egress
  typedef struct packed {
    logic                valid;
    logic [SUB_W-1:0]    sub;
    ptr_t                ptr;
    logic [NCELLS_W-1:0] ncells;
    seq_t                restamp;
  } flight_t;

  function automatic stream_t stream_of(input logic [PORT_W-1:0] egress, input logic [VC_W-1:0] vc,
                                        input tlp_class_e cls);
    return stream_t'({egress, vc, 2'(cls)});
  endfunction

  function automatic domain_t domain_of(input stream_t stream);
    return domain_t'(stream >> 2);
  endfunction

  function automatic logic [EGRESS_W-1:0] egress_of(input stream_t stream);
    return EGRESS_W'(stream >> SUB_W);
  endfunction

  function automatic logic reached(input seq_t count, input seq_t barrier);
    seq_t diff;
    diff = count - barrier;
    return diff < seq_t'(HALF_SEQ);
  endfunction

  // Lowest set bit at or above the pointer, else the lowest
  function automatic logic [STREAM_W-1:0] first_up(input logic [NUM_STREAMS-1:0] req,
                                                   input logic [STREAM_W-1:0] ptr);
    logic [NUM_STREAMS-1:0] upper;
    logic [STREAM_W-1:0] idx;
    for (int i = 0; i < NUM_STREAMS; i++) begin
      upper[i] = req[i] && (STREAM_W'(i) >= ptr);
    end
    if (upper == '0) upper = req;
    idx = '0;
    for (int i = NUM_STREAMS - 1; i >= 0; i--) begin
      if (upper[i]) idx = STREAM_W'(i);
    end
    return idx;
  endfunction

  // Highest set bit below the pointer, else the highest
  function automatic logic [STREAM_W-1:0] first_down(input logic [NUM_STREAMS-1:0] req,
                                                     input logic [STREAM_W-1:0] ptr);
    logic [NUM_STREAMS-1:0] lower;
    logic [STREAM_W-1:0] idx;
    for (int i = 0; i < NUM_STREAMS; i++) begin
      lower[i] = req[i] && (STREAM_W'(i) < ptr);
    end
    if (lower == '0) lower = req;
    idx = '0;
    for (int i = 0; i < NUM_STREAMS; i++) begin
      if (lower[i]) idx = STREAM_W'(i);
    end
    return idx;
  endfunction

  // The same two picks over egresses
  function automatic logic [EGRESS_W-1:0] egress_up(input logic [NUM_PORTS-1:0] req,
                                                    input logic [EGRESS_W-1:0] ptr);
    logic [NUM_PORTS-1:0] upper;
    logic [ EGRESS_W-1:0] idx;
    for (int i = 0; i < NUM_PORTS; i++) begin
      upper[i] = req[i] && (EGRESS_W'(i) >= ptr);
    end
    if (upper == '0) upper = req;
    idx = '0;
    for (int i = NUM_PORTS - 1; i >= 0; i--) begin
      if (upper[i]) idx = EGRESS_W'(i);
    end
    return idx;
  endfunction

  function automatic logic [EGRESS_W-1:0] egress_down(input logic [NUM_PORTS-1:0] req,
                                                      input logic [EGRESS_W-1:0] ptr);
    logic [NUM_PORTS-1:0] lower;
    logic [ EGRESS_W-1:0] idx;
    for (int i = 0; i < NUM_PORTS; i++) begin
      lower[i] = req[i] && (EGRESS_W'(i) < ptr);
    end
    if (lower == '0) lower = req;
    idx = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (lower[i]) idx = EGRESS_W'(i);
    end
    return idx;
  endfunction

  // Round robin among the streams of one egress
  function automatic logic [SUB_W-1:0] sub_up(input logic [SUBS-1:0] req,
                                              input logic [SUB_W-1:0] ptr);
    logic [ SUBS-1:0] upper;
    logic [SUB_W-1:0] idx;
    for (int i = 0; i < SUBS; i++) begin
      upper[i] = req[i] && (SUB_W'(i) >= ptr);
    end
    if (upper == '0) upper = req;
    idx = '0;
    for (int i = SUBS - 1; i >= 0; i--) begin
      if (upper[i]) idx = SUB_W'(i);
    end
    return idx;
  endfunction

  // More than one bit set, by a tree, so that it does not wait for the picks
  function automatic logic two_or_more(input logic [NUM_STREAMS-1:0] req);
    logic [NUM_STREAMS-1:0] any;
    logic [NUM_STREAMS-1:0] two;
    any = req;
    two = '0;
    for (int width = NUM_STREAMS / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) begin
        two[n] = two[2*n] || two[2*n+1] || (any[2*n] && any[2*n+1]);
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    return two[0];
  endfunction

  // Per-stream state
  ptr_t                          tail_r             [NUM_STREAMS];
  logic        [    COUNT_W-1:0] count_r            [NUM_STREAMS];
  logic        [      OUT_W-1:0] sent_r             [NUM_STREAMS];
  logic        [      OUT_W-1:0] stale_r            [NUM_STREAMS];
  logic                          retry_r            [NUM_STREAMS];
  logic                          probe_r            [NUM_STREAMS];
  logic        [  BACKOFF_W-1:0] backoff_r          [NUM_STREAMS];
  logic        [     TICK_W-1:0] tick_r;
  logic                          gap_tick;
  logic        [      GAP_W-1:0] gap_r              [NUM_STREAMS];
  seq_t                          next_seq_r         [NUM_STREAMS];
  ptr_t                          req_ptr_r          [NUM_STREAMS];
  logic        [   NCELLS_W-1:0] req_ncells_r       [NUM_STREAMS];
  ptr_t                          met_ptr_r          [NUM_STREAMS];
  seq_t                          met_bar_r          [NUM_STREAMS];
  logic                          met_free_r         [NUM_STREAMS];
  logic        [    COUNT_W-1:0] met_cnt_r          [NUM_STREAMS];
  logic        [NUM_STREAMS-1:0] met_busy_r;

  // Per-domain state
  seq_t                          granted_p_r        [NUM_DOMAINS];
  seq_t                          id_bar_r           [NUM_DOMAINS] [1 << RID_HASH_W];

  // Copy of the link table that holds each tag's link
  logic        [   NUM_TAGS-1:0] link_copy_r;

  // Enqueue decode
  logic        [   NUM_SEGS-1:0] enq_valid;
  stream_t                       enq_stream         [   NUM_SEGS];
  domain_t                       enq_domain         [   NUM_SEGS];
  ptr_t                          enq_ptr            [   NUM_SEGS];
  seq_t                          enq_seq            [   NUM_SEGS];
  seq_t                          enq_bar            [   NUM_SEGS];
  logic                          enq_free           [   NUM_SEGS];
  logic                          same_stream;
  logic                          same_domain_p;
  logic        [   NUM_SEGS-1:0] link_we;
  tag_t                          link_waddr         [   NUM_SEGS];
  logic        [     LINK_W-1:0] link_wdata         [   NUM_SEGS];
  seq_info_t                     enq_info           [   NUM_SEGS];
  tag_t                          enq_tag            [   NUM_SEGS];

  // Link reads: ports 0 and 1 advance request pointers, 2 and 3 met pointers
  logic        [ LINK_READS-1:0] link_re;
  logic        [ LINK_READS-1:0] link_rcopy;
  tag_t                          link_raddr         [ LINK_READS];
  logic        [     LINK_W-1:0] link_rdata         [ LINK_READS];
  link_t                         link_rd            [ LINK_READS];
  logic        [      PICKS-1:0] req_re;
  logic        [      PICKS-1:0] req_rcopy;
  tag_t                          req_raddr          [      PICKS];
  logic        [      PICKS-1:0] req_rd_valid_r;
  stream_t                       req_rd_stream_r    [      PICKS];
  logic        [      PICKS-1:0] met_re;
  logic        [      PICKS-1:0] met_rcopy;
  tag_t                          met_raddr          [      PICKS];
  logic        [      PICKS-1:0] met_rd_valid_r;
  stream_t                       met_rd_stream_r    [      PICKS];

  // Responses
  flight_t                       flight_r           [ REQ_STAGES] [      NUM_PORTS];
  logic        [NUM_STREAMS-1:0] rsp_hit;
  logic        [NUM_STREAMS-1:0] rsp_grant;
  logic        [NUM_STREAMS-1:0] rsp_deny;
  logic        [NUM_STREAMS-1:0] rsp_stale;
  logic                          grant_error;
  logic        [  NUM_PORTS-1:0] flight_live;
  logic        [   NUM_SEGS-1:0] bind_push;
  logic        [   NUM_SEGS-1:0] bind_copy;
  ready_push_t                   bind_tlp           [   NUM_SEGS];

  // Request choice, registered, then the send
  logic        [NUM_STREAMS-1:0] pending_send;
  logic        [NUM_STREAMS-1:0] can_request;
  logic        [NUM_STREAMS-1:0] idle_ok;
  logic        [   NUM_SEGS-1:0] arrival;
  logic        [      PICKS-1:0] choice_valid;
  stream_t                       choice_stream      [      PICKS];
  logic        [      SUB_W-1:0] sub_pick           [  NUM_PORTS];
  logic        [  NUM_PORTS-1:0] egress_valid;
  logic        [   EGRESS_W-1:0] egress_first;
  logic        [   EGRESS_W-1:0] egress_second;
  logic        [   EGRESS_W-1:0] egress_ptr_r;
  logic        [      SUB_W-1:0] sub_ptr_r          [  NUM_PORTS];
  logic        [      SUB_W-1:0] sub_ptr            [  NUM_PORTS];
  logic        [   EGRESS_W-1:0] egress_ptr;
  logic        [      PICKS-1:0] choice_valid_r;
  stream_t                       choice_stream_r    [      PICKS];
  logic        [      PICKS-1:0] send;
  logic        [      PICKS-1:0] send_next;
  ptr_t                          send_ptr           [      PICKS];
  logic        [   NCELLS_W-1:0] send_ncells        [      PICKS];
  logic        [NUM_STREAMS-1:0] picked;

  // Met pointer reads, chosen a cycle ahead
  logic        [NUM_DOMAINS-1:0] posted_clear;
  logic        [   NUM_SEGS-1:0] enq_met_ok;
  logic        [            1:0] enq_met_n          [NUM_STREAMS];
  logic        [NUM_STREAMS-1:0] met_want;
  logic        [NUM_STREAMS-1:0] met_read;
  logic        [NUM_STREAMS-1:0] met_step;
  logic        [   STREAM_W-1:0] met_first;
  logic        [   STREAM_W-1:0] met_second;
  logic        [   STREAM_W-1:0] met_ptr_pick_r;
  logic        [      PICKS-1:0] met_choice_valid_r;
  stream_t                       met_choice_r       [      PICKS];

  // Decode the enqueues of this cycle
  always_comb begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      enq_valid[l]  = i_enq[l].valid && (2'(i_enq[l].cls) != 2'd3);
      enq_stream[l] = stream_of(i_enq[l].egress, i_enq[l].vc, i_enq[l].cls);
      enq_domain[l] = domain_of(enq_stream[l]);
      enq_ptr[l]    = '{lane: 1'(l), tag: i_enq[l].tag};
      enq_tag[l]    = i_enq[l].tag;
    end
    same_stream = enq_valid[0] && (enq_stream[0] == enq_stream[1]);
    same_domain_p = enq_valid[0] && (i_enq[0].cls == CLS_P) && (enq_domain[0] == enq_domain[1]);

    // Number the TLPs of each stream in arrival order
    enq_seq[0] = next_seq_r[enq_stream[0]];
    enq_seq[1] = next_seq_r[enq_stream[1]] + seq_t'(same_stream);

    // Take the posted count for NP and CPL, the last matching posted TLP for IDO
    for (int l = 0; l < NUM_SEGS; l++) begin
      enq_free[l] = (i_enq[l].cls == CLS_CPL) && i_enq[l].ro;
      if (i_enq[l].cls == CLS_P) begin
        enq_bar[l] = i_enq[l].ido ? id_bar_r[enq_domain[l]][i_enq[l].rid_hash] : '0;
      end else begin
        enq_bar[l] = next_seq_r[stream_of(i_enq[l].egress, i_enq[l].vc, CLS_P)];
      end
    end
    if (same_domain_p && i_enq[1].cls == CLS_P && i_enq[1].ido &&
        i_enq[0].rid_hash == i_enq[1].rid_hash) begin
      enq_bar[1] = enq_seq[0] + 1'b1;
    end
    if (same_domain_p && i_enq[1].cls != CLS_P) begin
      enq_bar[1] = enq_bar[1] + 1'b1;
    end

    // Link each TLP behind the tail of its stream while that tail is queued
    link_we[0]    = enq_valid[0] && (count_r[enq_stream[0]] != '0);
    link_waddr[0] = tail_r[enq_stream[0]].tag;
    link_we[1]    = enq_valid[1] && (same_stream || (count_r[enq_stream[1]] != '0));
    link_waddr[1] = same_stream ? i_enq[0].tag : tail_r[enq_stream[1]].tag;
    for (int l = 0; l < NUM_SEGS; l++) begin
      link_wdata[l] = link_t'{
          ptr: enq_ptr[l],
          ncells: i_enq[l].ncells,
          barrier: enq_bar[l],
          free: enq_free[l]
      };
      enq_info[l] = '{
          bucket: i_enq[l].bucket,
          ro: i_enq[l].ro,
          ido: i_enq[l].ido,
          dwords: i_enq[l].dwords,
          barrier: enq_bar[l]
      };
    end
  end

  // Record which copy holds each link
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      if (link_we[l]) begin
        link_copy_r[link_waddr[l]] <= 1'(l);
      end
    end
  end

  // Links, a copy per enqueue lane, replicated per read port
  ins_seq_table #(
      .WIDTH    (LINK_W),
      .NUM_READS(LINK_READS),
      .TAG_W    (DESC_TAG_W)
  ) u_link (
      .i_clk  (i_clk),
      .i_we   (link_we),
      .i_waddr(link_waddr),
      .i_wdata(link_wdata),
      .i_re   (link_re),
      .i_rcopy(link_rcopy),
      .i_raddr(link_raddr),
      .o_rdata(link_rdata)
  );

  always_comb begin
    for (int j = 0; j < PICKS; j++) begin
      link_re[j]          = req_re[j];
      link_rcopy[j]       = req_rcopy[j];
      link_raddr[j]       = req_raddr[j];
      link_re[PICKS+j]    = met_re[j];
      link_rcopy[PICKS+j] = met_rcopy[j];
      link_raddr[PICKS+j] = met_raddr[j];
    end
    for (int r = 0; r < LINK_READS; r++) begin
      link_rd[r] = link_t'(link_rdata[r]);
    end
  end

  // Record the ID barriers of posted TLPs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        for (int h = 0; h < (1 << RID_HASH_W); h++) begin
          id_bar_r[d][h] <= '0;
        end
      end
    end else begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        if (enq_valid[l] && i_enq[l].cls == CLS_P) begin
          id_bar_r[enq_domain[l]][i_enq[l].rid_hash] <= enq_seq[l] + 1'b1;
        end
      end
    end
  end

  // Match answers with the requests in flight, each stream at its own egress
  always_comb begin
    grant_error = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic grant;
      grant = i_resv_rsp[egress_of(stream_t'(s))].grant;
      rsp_hit[s] = (s % 4 != 3) && flight_r[LAST][egress_of(stream_t'(s))].valid &&
          (flight_r[LAST][egress_of(stream_t'(s))].sub == SUB_W'(s));
      rsp_stale[s] = rsp_hit[s] && (stale_r[s] != '0);
      rsp_grant[s] = rsp_hit[s] && (stale_r[s] == '0) && grant;
      rsp_deny[s] = rsp_hit[s] && (stale_r[s] == '0) && !grant;
      grant_error = grant_error || (rsp_stale[s] && grant);
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      flight_live[e] = flight_r[LAST][e].valid && (flight_r[LAST][e].sub[1:0] != 2'd3) &&
                       (stale_r[e*SUBS+int'(flight_r[LAST][e].sub)] == '0);
    end
  end

  // Hand granted TLPs to binding, the lowest and the highest granting egress. At most
  // two grants arrive a cycle, and only the grant bit comes late in the cycle.
  always_comb begin
    logic [NUM_PORTS-1:0] granting;
    logic [ EGRESS_W-1:0] low;
    logic [ EGRESS_W-1:0] high;
    for (int e = 0; e < NUM_PORTS; e++) begin
      granting[e] = flight_live[e] && i_resv_rsp[e].grant;
    end
    low  = '0;
    high = '0;
    for (int e = NUM_PORTS - 1; e >= 0; e--) begin
      if (granting[e]) low = EGRESS_W'(e);
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      if (granting[e]) high = EGRESS_W'(e);
    end
    bind_push[0] = granting != '0;
    bind_push[1] = (granting != '0) && (high != low);
    for (int l = 0; l < NUM_SEGS; l++) begin
      logic [EGRESS_W-1:0] e;
      e                        = (l == 0) ? low : high;
      bind_copy[l]             = flight_r[LAST][e].ptr.lane;
      bind_tlp[l]              = '0;
      bind_tlp[l].valid        = bind_push[l];
      bind_tlp[l].tag          = flight_r[LAST][e].ptr.tag;
      bind_tlp[l].meta.src     = i_port_id;
      bind_tlp[l].meta.dst     = PORT_W'(e);
      bind_tlp[l].meta.vc      = VC_W'(flight_r[LAST][e].sub >> 2);
      bind_tlp[l].meta.cls     = tlp_class_e'(flight_r[LAST][e].sub[1:0]);
      bind_tlp[l].meta.seq     = i_resv_rsp[e].seq;
      bind_tlp[l].meta.barrier = flight_r[LAST][e].restamp;
      bind_tlp[l].meta.pool    = i_resv_rsp[e].pool;
      bind_tlp[l].meta.ncells  = flight_r[LAST][e].ncells;
    end
  end

  // Streams that may be chosen now and send next cycle, from flops only
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic [COUNT_W:0] sent_after;
      logic [OUT_W:0] outstanding;
      logic next_hit;
      logic posted;
      logic common_ok;
      posted = (s % 4 == int'(CLS_P));
      pending_send[s] = 1'b0;
      for (int k = 0; k < PICKS; k++) begin
        pending_send[s] = pending_send[s] ||
                          (choice_valid_r[k] && choice_stream_r[k] == stream_t'(s));
      end
      sent_after = (COUNT_W + 1)'(sent_r[s]) + (COUNT_W + 1)'(pending_send[s]);

      // Count what is outstanding once the send a cycle from now is made
      next_hit = flight_r[LAST-1][egress_of(stream_t'(s))].valid &&
          (flight_r[LAST-1][egress_of(stream_t'(s))].sub == SUB_W'(s));
      outstanding = (OUT_W + 1)'(sent_r[s]) + (OUT_W + 1)'(stale_r[s]) +
                    (OUT_W + 1)'(pending_send[s]) - (OUT_W + 1)'(rsp_hit[s]) -
                    (OUT_W + 1)'(next_hit);

      // After a deny, keep one request outstanding until a grant comes back, so that a
      // stream denied again and again does not fill the request slots with stale requests
      common_ok = (s % 4 != 3) && (outstanding < (OUT_W + 1)'(MAX_OUTSTANDING)) &&
                  (gap_r[s] == '0) && !(probe_r[s] && sent_after != '0);

      // A queued TLP not yet requested
      can_request[s] = common_ok && (sent_after < (COUNT_W + 1)'(count_r[s])) &&
                       (posted || (sent_after < (COUNT_W + 1)'(met_cnt_r[s])));

      // Nothing left to request, so a TLP arriving now can be chosen at once
      idle_ok[s] = common_ok && (sent_after == (COUNT_W + 1)'(count_r[s])) &&
                   (posted || (met_cnt_r[s] == count_r[s]));
    end

    // The first TLP of each lane's stream that arrives at an idle stream
    for (int l = 0; l < NUM_SEGS; l++) begin
      arrival[l] = enq_valid[l] && idle_ok[enq_stream[l]] &&
                   ((i_enq[l].cls == CLS_P) || enq_met_ok[l]) && !(l == 1 && same_stream);
    end
  end

  // Take the round-robin pointers past the choice still in the register
  always_comb begin
    egress_ptr = egress_ptr_r;
    if (choice_valid_r[0]) begin
      egress_ptr = egress_of(choice_stream_r[0]) + 1'b1;
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      sub_ptr[e] = sub_ptr_r[e];
      for (int k = 0; k < PICKS; k++) begin
        if (choice_valid_r[k] && egress_of(choice_stream_r[k]) == EGRESS_W'(e)) begin
          sub_ptr[e] = SUB_W'(choice_stream_r[k]) + 1'b1;
        end
      end
    end
  end

  // Choose a stream per egress, then two egresses from opposite ends of a pointer
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      egress_valid[e] = can_request[e*SUBS+:SUBS] != '0;
      sub_pick[e]     = sub_up(can_request[e*SUBS+:SUBS], sub_ptr[e]);
    end
    egress_first  = egress_up(egress_valid, egress_ptr);
    egress_second = egress_down(egress_valid, egress_ptr);
  end

  // Fill the slots with the two picks, then with TLPs arriving at idle streams of other
  // egresses, which come late in the cycle
  always_comb begin
    stream_t picks[PICKS];
    logic [EGRESS_W-1:0] arrival_egress[NUM_SEGS];
    logic [NUM_SEGS-1:0] arrival_free;
    picks[0] = stream_t'({egress_first, sub_pick[egress_first]});
    picks[1] = stream_t'({egress_second, sub_pick[egress_second]});
    for (int l = 0; l < NUM_SEGS; l++) begin
      arrival_egress[l] = egress_of(enq_stream[l]);
      arrival_free[l]   = arrival[l] && !egress_valid[arrival_egress[l]];
    end
    choice_valid  = '0;
    choice_stream = picks;
    if (egress_valid != '0) begin
      choice_valid[0] = 1'b1;
      if (egress_second != egress_first) begin
        choice_valid[1] = 1'b1;
      end else if (arrival_free[0]) begin
        choice_valid[1]  = 1'b1;
        choice_stream[1] = enq_stream[0];
      end else if (arrival_free[1]) begin
        choice_valid[1]  = 1'b1;
        choice_stream[1] = enq_stream[1];
      end
    end else if (arrival[0]) begin
      choice_valid[0]  = 1'b1;
      choice_stream[0] = enq_stream[0];
      if (arrival[1] && arrival_egress[1] != arrival_egress[0]) begin
        choice_valid[1]  = 1'b1;
        choice_stream[1] = enq_stream[1];
      end
    end else if (arrival[1]) begin
      choice_valid[0]  = 1'b1;
      choice_stream[0] = enq_stream[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      choice_valid_r <= '0;
      egress_ptr_r   <= '0;
      for (int e = 0; e < NUM_PORTS; e++) begin
        sub_ptr_r[e] <= '0;
      end
    end else begin
      choice_valid_r <= choice_valid;
      choice_stream_r <= choice_stream;

      // Keep the pointers past the registered choice
      egress_ptr_r <= egress_ptr;
      for (int e = 0; e < NUM_PORTS; e++) begin
        sub_ptr_r[e] <= sub_ptr[e];
      end
    end
  end

  // Send the chosen requests, taking a pointer that arrives this cycle from the link table
  always_comb begin
    picked = '0;
    for (int k = 0; k < PICKS; k++) begin
      stream_t s;
      s = choice_stream_r[k];
      send[k] = choice_valid_r[k] && (gap_r[s] == '0) && !rsp_deny[s];
      send_ptr[k] = req_ptr_r[s];
      send_ncells[k] = req_ncells_r[s];
      for (int j = 0; j < PICKS; j++) begin
        if (req_rd_valid_r[j] && req_rd_stream_r[j] == s) begin
          send_ptr[k]    = link_rd[j].ptr;
          send_ncells[k] = link_rd[j].ncells;
        end
      end
      send_next[k] = (COUNT_W'(sent_r[s]) + 1'b1) < count_r[s];
      req_re[k]    = send[k] && send_next[k];
      req_raddr[k] = send_ptr[k].tag;
      req_rcopy[k] = link_copy_r[send_ptr[k].tag];
      if (send[k]) begin
        picked[s] = 1'b1;
      end
    end
  end

  // Register the requests and track them until answered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        o_resv_req[e] <= '0;
        for (int k = 0; k < REQ_STAGES; k++) begin
          flight_r[k][e].valid <= 1'b0;
        end
      end
      req_rd_valid_r <= '0;
    end else begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        o_resv_req[e] <= '0;
        flight_r[0][e].valid <= 1'b0;
        for (int k = 1; k < REQ_STAGES; k++) begin
          flight_r[k][e] <= flight_r[k-1][e];
        end
      end
      for (int k = 0; k < PICKS; k++) begin
        stream_t s;
        logic [EGRESS_W-1:0] e;
        s = choice_stream_r[k];
        e = egress_of(s);
        req_rd_valid_r[k]  <= req_re[k];
        req_rd_stream_r[k] <= s;
        if (send[k]) begin
          o_resv_req[e].valid    <= 1'b1;
          o_resv_req[e].vc       <= VC_W'(s >> 2);
          o_resv_req[e].cls      <= tlp_class_e'(s[1:0]);
          o_resv_req[e].seq      <= next_seq_r[s] - seq_t'(count_r[s]) + seq_t'(sent_r[s]);
          o_resv_req[e].ncells   <= send_ncells[k];
          o_resv_req[e].retry    <= retry_r[s] && (sent_r[s] == '0);
          flight_r[0][e].valid   <= 1'b1;
          flight_r[0][e].sub     <= SUB_W'(s);
          flight_r[0][e].ptr     <= send_ptr[k];
          flight_r[0][e].ncells  <= send_ncells[k];
          flight_r[0][e].restamp <= granted_p_r[domain_of(s)];
        end
      end
    end
  end

  // Count granted posted TLPs per domain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        granted_p_r[d] <= '0;
      end
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (rsp_grant[d*4+int'(CLS_P)]) begin
          granted_p_r[d] <= granted_p_r[d] + 1'b1;
        end
      end
    end
  end

  // Meet a new NP or CPL TLP on arrival when every earlier posted TLP of its domain is
  // granted and its stream has no TLP waiting under the met pointer
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      posted_clear[d] = granted_p_r[d] == next_seq_r[d*4+int'(CLS_P)];
    end
    for (int l = 0; l < NUM_SEGS; l++) begin
      enq_met_ok[l] = enq_free[l] || (posted_clear[enq_domain[l]] && !(l == 1 && same_domain_p));
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic lane0;
      logic lane1;
      lane0 = enq_valid[0] && enq_stream[0] == stream_t'(s);
      lane1 = enq_valid[1] && enq_stream[1] == stream_t'(s);
      enq_met_n[s] = 2'd0;
      if (s % 4 != int'(CLS_P) && s % 4 != 3 && met_cnt_r[s] == count_r[s]) begin
        if (lane0 && lane1) begin
          enq_met_n[s] = enq_met_ok[0] ? (enq_met_ok[1] ? 2'd2 : 2'd1) : 2'd0;
        end else if (lane0) begin
          enq_met_n[s] = 2'(enq_met_ok[0]);
        end else if (lane1) begin
          enq_met_n[s] = 2'(enq_met_ok[1]);
        end
      end
    end
  end

  // Find met pointers that can step, and those that must read the next link
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic met_chosen;
      // A stream is busy from its choice until its link arrives
      met_chosen = 1'b0;
      for (int j = 0; j < PICKS; j++) begin
        met_chosen = met_chosen || (met_choice_valid_r[j] && met_choice_r[j] == stream_t'(s));
      end
      met_want[s] = (s % 4 != int'(CLS_P)) && (s % 4 != 3) && (met_cnt_r[s] < count_r[s]) &&
                    !met_busy_r[s] && !met_chosen &&
                    (met_free_r[s] || reached(granted_p_r[s/4], met_bar_r[s]));
      met_read[s] = met_want[s] && (met_cnt_r[s] + 1'b1 < count_r[s]);
      met_step[s] = met_want[s] && !met_read[s];
    end
    met_first  = first_up(met_read, met_ptr_pick_r);
    met_second = first_down(met_read, met_ptr_pick_r);
  end

  // Read the links of the chosen met pointers
  always_comb begin
    for (int j = 0; j < PICKS; j++) begin
      met_re[j]    = met_choice_valid_r[j];
      met_raddr[j] = met_ptr_r[met_choice_r[j]].tag;
      met_rcopy[j] = link_copy_r[met_ptr_r[met_choice_r[j]].tag];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      met_choice_valid_r <= '0;
      met_ptr_pick_r <= '0;
      met_rd_valid_r <= '0;
    end else begin
      met_choice_valid_r[0] <= met_read != '0;
      met_choice_valid_r[1] <= two_or_more(met_read);
      met_choice_r[0] <= met_first;
      met_choice_r[1] <= met_second;
      // Move the pointer a cycle late, from the registered choice
      if (met_choice_valid_r[0]) begin
        met_ptr_pick_r <= met_choice_r[0] + 1'b1;
      end
      for (int j = 0; j < PICKS; j++) begin
        met_rd_valid_r[j]  <= met_choice_valid_r[j];
        met_rd_stream_r[j] <= met_choice_r[j];
      end
    end
  end

  // Count retry gaps in ticks of GAP_TICK cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= '0;
    end else begin
      tick_r <= tick_r + 1'b1;
    end
  end

  assign gap_tick = (tick_r == '1);

  // Update every stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      met_busy_r <= '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        count_r[s]    <= '0;
        sent_r[s]     <= '0;
        met_cnt_r[s]  <= '0;
        stale_r[s]    <= '0;
        retry_r[s]    <= 1'b0;
        probe_r[s]    <= 1'b0;
        backoff_r[s]  <= '0;
        gap_r[s]      <= '0;
        next_seq_r[s] <= '0;
        // Class 3 is never queued and posted streams have no met pointer, so these
        // entries are constants and need no flops
        if (s % 4 == 3) begin
          tail_r[s]       <= '0;
          req_ptr_r[s]    <= '0;
          req_ncells_r[s] <= '0;
        end
        if (s % 4 == 3 || s % 4 == int'(CLS_P)) begin
          met_ptr_r[s]  <= '0;
          met_bar_r[s]  <= '0;
          met_free_r[s] <= 1'b0;
        end
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        logic [          1:0] enq_n;
        ptr_t                 first_ptr;
        logic [ NCELLS_W-1:0] first_ncells;
        seq_t                 first_bar;
        logic                 first_free;
        logic [  COUNT_W-1:0] count_pop;
        logic [  COUNT_W-1:0] met_now;
        logic                 send_next_s;
        logic                 req_hit;
        ptr_t                 req_hit_ptr;
        logic [ NCELLS_W-1:0] req_hit_ncells;
        logic                 met_hit;
        ptr_t                 met_hit_ptr;
        seq_t                 met_hit_bar;
        logic                 met_hit_free;
        logic [BACKOFF_W-1:0] backoff;

        enq_n = 2'(enq_valid[0] && enq_stream[0] == stream_t'(s)) +
                2'(enq_valid[1] && enq_stream[1] == stream_t'(s));
        first_ptr = (enq_valid[0] && enq_stream[0] == stream_t'(s)) ? enq_ptr[0] : enq_ptr[1];
        first_ncells = (enq_valid[0] && enq_stream[0] == stream_t'(s)) ? i_enq[0].ncells :
            i_enq[1].ncells;
        first_bar = (enq_valid[0] && enq_stream[0] == stream_t'(s)) ? enq_bar[0] : enq_bar[1];
        first_free = (enq_valid[0] && enq_stream[0] == stream_t'(s)) ? enq_free[0] : enq_free[1];
        count_pop = count_r[s] - COUNT_W'(rsp_grant[s]);
        send_next_s = (COUNT_W'(sent_r[s]) + 1'b1) < count_r[s];

        req_hit = 1'b0;
        req_hit_ptr = link_rd[0].ptr;
        req_hit_ncells = link_rd[0].ncells;
        for (int j = 0; j < PICKS; j++) begin
          if (s % 4 != 3 && req_rd_valid_r[j] && req_rd_stream_r[j] == stream_t'(s)) begin
            req_hit        = 1'b1;
            req_hit_ptr    = link_rd[j].ptr;
            req_hit_ncells = link_rd[j].ncells;
          end
        end
        met_hit      = 1'b0;
        met_hit_ptr  = link_rd[PICKS].ptr;
        met_hit_bar  = link_rd[PICKS].barrier;
        met_hit_free = link_rd[PICKS].free;
        for (int j = 0; j < PICKS; j++) begin
          if (met_rd_valid_r[j] && met_rd_stream_r[j] == stream_t'(s)) begin
            met_hit      = 1'b1;
            met_hit_ptr  = link_rd[PICKS+j].ptr;
            met_hit_bar  = link_rd[PICKS+j].barrier;
            met_hit_free = link_rd[PICKS+j].free;
          end
        end

        // Append to the list
        if (enq_n != 2'd0) begin
          next_seq_r[s] <= next_seq_r[s] + seq_t'(enq_n);
          tail_r[s] <= (enq_n == 2'd2) ? enq_ptr[1] : first_ptr;
        end
        count_r[s] <= count_pop + COUNT_W'(enq_n);

        // Hold a denied stream back, twice as long after each deny in a row up to 8 ticks,
        // so that retries of streams without space do not take the request slots of
        // streams that have it
        backoff = '0;
        if (probe_r[s]) begin
          backoff = (backoff_r[s] == BACKOFF_W'(MAX_BACKOFF)) ? backoff_r[s] : backoff_r[s] + 1'b1;
        end
        if (rsp_deny[s]) begin
          probe_r[s]   <= 1'b1;
          backoff_r[s] <= backoff;
        end else if (rsp_grant[s]) begin
          probe_r[s] <= 1'b0;
        end
        if (rsp_deny[s]) begin
          gap_r[s] <= GAP_W'(2) << backoff;
        end else if (gap_tick && gap_r[s] != '0) begin
          gap_r[s] <= gap_r[s] - 1'b1;
        end

        // Go back to the denied TLP, or advance the request pointer
        if (rsp_deny[s]) begin
          stale_r[s]      <= sent_r[s] - 1'b1;
          sent_r[s]       <= '0;
          retry_r[s]      <= 1'b1;
          req_ptr_r[s]    <= flight_r[LAST][egress_of(stream_t'(s))].ptr;
          req_ncells_r[s] <= flight_r[LAST][egress_of(stream_t'(s))].ncells;
        end else begin
          sent_r[s] <= sent_r[s] + OUT_W'(picked[s]) - OUT_W'(rsp_grant[s]);
          if (rsp_stale[s]) begin
            stale_r[s] <= stale_r[s] - 1'b1;
          end
          if (picked[s]) begin
            retry_r[s] <= 1'b0;
          end
          if (picked[s] && !send_next_s) begin
            if (enq_n != 2'd0) begin
              req_ptr_r[s]    <= first_ptr;
              req_ncells_r[s] <= first_ncells;
            end
          end else if (req_hit) begin
            req_ptr_r[s]    <= req_hit_ptr;
            req_ncells_r[s] <= req_hit_ncells;
          end else if (!picked[s] && COUNT_W'(sent_r[s]) == count_r[s] && enq_n != 2'd0) begin
            req_ptr_r[s]    <= first_ptr;
            req_ncells_r[s] <= first_ncells;
          end
        end

        // Advance the met pointer over barriers the granted count has reached
        if (s % 4 != int'(CLS_P) && s % 4 != 3) begin
          met_now = met_cnt_r[s] + COUNT_W'(met_step[s] || met_hit);
          met_cnt_r[s] <= met_now + COUNT_W'(enq_met_n[s]) - COUNT_W'(rsp_grant[s]);
          if (met_hit) begin
            met_ptr_r[s]  <= met_hit_ptr;
            met_bar_r[s]  <= met_hit_bar;
            met_free_r[s] <= met_hit_free;
          end else if (met_now == count_r[s] && enq_n > enq_met_n[s]) begin
            // Stop at the first new TLP that was not met on arrival
            if (enq_met_n[s] != 2'd0) begin
              met_ptr_r[s]  <= enq_ptr[1];
              met_bar_r[s]  <= enq_bar[1];
              met_free_r[s] <= enq_free[1];
            end else begin
              met_ptr_r[s]  <= first_ptr;
              met_bar_r[s]  <= first_bar;
              met_free_r[s] <= first_free;
            end
          end
        end
        if (met_hit) begin
          met_busy_r[s] <= 1'b0;
        end
        for (int j = 0; j < PICKS; j++) begin
          if (met_choice_valid_r[j] && met_choice_r[j] == stream_t'(s)) begin
            met_busy_r[s] <= 1'b1;
          end
        end
      end
    end
  end

  // Bind granted TLPs to planes
  ins_seq_bind #(
      .NUM_PLANES(NUM_PLANES)
  ) u_bind (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_info_we     (enq_valid),
      .i_info_tag    (enq_tag),
      .i_info        (enq_info),
      .i_push        (bind_push),
      .i_copy        (bind_copy),
      .i_tlp         (bind_tlp),
      .o_bal_req     (o_bal_req),
      .i_bal_rsp     (i_bal_rsp),
      .o_ready       (o_ready),
      .o_bind_pending(o_bind_pending)
  );

`ifndef SYNTHESIS
  a_enqueue_class_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_enq[0].valid && 2'(i_enq[0].cls) == 2'd3) && !(i_enq[1].valid && 2'(i_enq[1].cls) == 2'd3));
  a_no_grant_while_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !grant_error);
  a_two_binds_at_most :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(rsp_grant) <= NUM_SEGS);
  a_picks_distinct_egress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choice_valid_r[0] && choice_valid_r[1]) |->
      (egress_of(
      choice_stream_r[0]
  ) != egress_of(
      choice_stream_r[1]
  )));
  a_met_reads_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (met_choice_valid_r[0] && met_choice_valid_r[1]) |-> (met_choice_r[0] != met_choice_r[1]));
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_rsp
    a_answer_when_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resv_rsp[e].valid == flight_r[LAST][e].valid);
    a_answer_names_stream :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flight_r[LAST][e].valid |->
        ((i_resv_rsp[e].vc == VC_W'(flight_r[LAST][e].sub >> 2)) &&
         (i_resv_rsp[e].cls == tlp_class_e'(flight_r[LAST][e].sub[1:0]))));
  end
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    a_sent_within_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_W'(sent_r[s]) <= count_r[s]);
    a_outstanding_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(sent_r[s]) + 32'(stale_r[s]) <= unsigned'(MAX_OUTSTANDING));
    a_met_within_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) met_cnt_r[s] <= count_r[s]);
    a_grant_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_grant[s] |-> (i_resv_rsp[egress_of(
        stream_t'(s)
    )].seq == next_seq_r[s] - seq_t'(count_r[s])));
  end
`endif

endmodule
