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
  localparam int NUM_DOMAINS = NUM_PORTS * NUM_VCS;
  localparam int NUM_STREAMS = NUM_DOMAINS * 4;
  localparam int STREAM_W = $clog2(NUM_STREAMS);
  localparam int DOMAIN_W = $clog2(NUM_DOMAINS);
  localparam int NUM_TAGS = 1 << DESC_TAG_W;
  localparam int COUNT_W = DESC_TAG_W + 1;
  localparam int MAX_OUTSTANDING = 4;
  localparam int OUT_W = 3;
  localparam int HALF_SEQ = 1 << (SEQ_W - 1);
  localparam int REQ_STAGES = RESV_LATENCY + 1;
  localparam int RETRY_GAP = 8;
  localparam int GAP_W = $clog2(RETRY_GAP + 1);

  typedef logic [DESC_TAG_W-1:0] tag_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [DOMAIN_W-1:0] domain_t;

  // Descriptor fields kept per tag
  typedef struct packed {
    logic [PORT_W-1:0]   egress;
    logic [VC_W-1:0]     vc;
    tlp_class_e          cls;
    logic                ro;
    logic                ido;
    logic [BUCKET_W-1:0] bucket;
    logic [NCELLS_W-1:0] ncells;
    logic [TLP_DW_W-1:0] dwords;
    seq_t                seq;
    seq_t                barrier;
  } tag_info_t;

  // Request in flight toward an egress
  typedef struct packed {
    logic    valid;
    stream_t stream;
    tag_t    tag;
    seq_t    barrier;
  } flight_t;

  function automatic stream_t stream_of(input logic [PORT_W-1:0] egress, input logic [VC_W-1:0] vc,
                                        input tlp_class_e cls);
    return stream_t'({egress, vc, 2'(cls)});
  endfunction

  function automatic domain_t domain_of(input stream_t stream);
    return domain_t'(stream >> 2);
  endfunction

  function automatic logic reached(input seq_t count, input seq_t barrier);
    seq_t diff;
    diff = count - barrier;
    return diff < seq_t'(HALF_SEQ);
  endfunction

  // Per-tag storage
  tag_info_t                     info_r            [   NUM_TAGS];
  tag_t                          next_r            [   NUM_TAGS];

  // Per-stream state
  tag_t                          head_r            [NUM_STREAMS];
  tag_t                          tail_r            [NUM_STREAMS];
  tag_t                          req_tag_r         [NUM_STREAMS];
  tag_t                          met_tag_r         [NUM_STREAMS];
  seq_t                          met_bar_r         [NUM_STREAMS];
  logic                          met_free_r        [NUM_STREAMS];
  logic        [    COUNT_W-1:0] count_r           [NUM_STREAMS];
  logic        [    COUNT_W-1:0] sent_r            [NUM_STREAMS];
  logic        [    COUNT_W-1:0] met_cnt_r         [NUM_STREAMS];
  logic        [      OUT_W-1:0] stale_r           [NUM_STREAMS];
  logic                          retry_r           [NUM_STREAMS];
  logic        [      GAP_W-1:0] gap_r             [NUM_STREAMS];
  seq_t                          next_seq_r        [NUM_STREAMS];

  // Per-domain state
  seq_t                          granted_p_r       [NUM_DOMAINS];
  seq_t                          id_bar_r          [NUM_DOMAINS] [1 << RID_HASH_W];

  // Enqueue decode
  logic        [   NUM_SEGS-1:0] enq_valid;
  stream_t                       enq_stream        [   NUM_SEGS];
  domain_t                       enq_domain        [   NUM_SEGS];
  seq_t                          enq_seq           [   NUM_SEGS];
  seq_t                          enq_bar           [   NUM_SEGS];
  logic                          enq_free          [   NUM_SEGS];
  logic                          same_stream;
  logic                          same_domain_p;

  // Responses
  flight_t                       flight_r          [ REQ_STAGES] [      NUM_PORTS];
  logic        [NUM_STREAMS-1:0] rsp_hit;
  logic        [NUM_STREAMS-1:0] rsp_grant;
  logic        [NUM_STREAMS-1:0] rsp_deny;
  logic        [NUM_STREAMS-1:0] rsp_stale;
  logic        [   NUM_SEGS-1:0] bind_push;
  ready_push_t                   bind_tlp          [   NUM_SEGS];
  logic        [   BUCKET_W-1:0] bind_bucket       [   NUM_SEGS];
  logic                          grant_error;

  // Request choice
  logic        [NUM_STREAMS-1:0] can_request;
  logic        [NUM_STREAMS-1:0] second_mask;
  logic        [NUM_STREAMS-1:0] pick_first;
  logic        [NUM_STREAMS-1:0] pick_second;
  logic        [   STREAM_W-1:0] pick_first_idx;
  logic        [   STREAM_W-1:0] pick_second_idx;
  logic                          pick_first_valid;
  logic                          pick_second_valid;
  logic        [NUM_STREAMS-1:0] picked;

  // Met pointer reads, two a cycle
  logic        [NUM_STREAMS-1:0] met_want;
  logic        [NUM_STREAMS-1:0] met_read;
  logic        [NUM_STREAMS-1:0] met_pick;
  logic        [NUM_STREAMS-1:0] met_pick_first;
  logic        [NUM_STREAMS-1:0] met_pick_second;
  logic        [   STREAM_W-1:0] met_first_idx;
  logic        [   STREAM_W-1:0] met_second_idx;
  logic                          met_first_valid;
  logic                          met_second_valid;
  tag_t                          met_next_tag      [          2];
  seq_t                          met_next_bar      [          2];
  logic                          met_next_free     [          2];

  // Decode the enqueues of this cycle
  always_comb begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      enq_valid[l]  = i_enq[l].valid;
      enq_stream[l] = stream_of(i_enq[l].egress, i_enq[l].vc, i_enq[l].cls);
      enq_domain[l] = domain_of(enq_stream[l]);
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
  end

  // Store the descriptors and chain them
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      if (enq_valid[l]) begin
        info_r[i_enq[l].tag] <= '{
            egress: i_enq[l].egress,
            vc: i_enq[l].vc,
            cls: i_enq[l].cls,
            ro: i_enq[l].ro,
            ido: i_enq[l].ido,
            bucket: i_enq[l].bucket,
            ncells: i_enq[l].ncells,
            dwords: i_enq[l].dwords,
            seq: enq_seq[l],
            barrier: enq_bar[l]
        };
      end
    end
    if (enq_valid[0] && count_r[enq_stream[0]] != '0) begin
      next_r[tail_r[enq_stream[0]]] <= i_enq[0].tag;
    end
    if (enq_valid[1]) begin
      if (same_stream) begin
        next_r[i_enq[0].tag] <= i_enq[1].tag;
      end else if (count_r[enq_stream[1]] != '0) begin
        next_r[tail_r[enq_stream[1]]] <= i_enq[1].tag;
      end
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

  // Match answers with the requests in flight
  always_comb begin
    rsp_hit     = '0;
    rsp_grant   = '0;
    rsp_deny    = '0;
    rsp_stale   = '0;
    grant_error = 1'b0;
    for (int e = 0; e < NUM_PORTS; e++) begin
      if (flight_r[REQ_STAGES-1][e].valid) begin
        rsp_hit[flight_r[REQ_STAGES-1][e].stream] = 1'b1;
        if (stale_r[flight_r[REQ_STAGES-1][e].stream] != '0) begin
          rsp_stale[flight_r[REQ_STAGES-1][e].stream] = 1'b1;
          grant_error = grant_error || i_resv_rsp[e].grant;
        end else if (i_resv_rsp[e].grant) begin
          rsp_grant[flight_r[REQ_STAGES-1][e].stream] = 1'b1;
        end else begin
          rsp_deny[flight_r[REQ_STAGES-1][e].stream] = 1'b1;
        end
      end
    end
  end

  // Hand granted TLPs to binding, lowest egress first
  always_comb begin
    int lane;
    lane = 0;
    bind_push = '0;
    for (int l = 0; l < NUM_SEGS; l++) begin
      bind_tlp[l]    = '0;
      bind_bucket[l] = '0;
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      if (flight_r[REQ_STAGES-1][e].valid && rsp_grant[flight_r[REQ_STAGES-1][e].stream] &&
          lane < NUM_SEGS) begin
        bind_push[lane]             = 1'b1;
        bind_tlp[lane].valid        = 1'b1;
        bind_tlp[lane].tag          = flight_r[REQ_STAGES-1][e].tag;
        bind_tlp[lane].meta.src     = i_port_id;
        bind_tlp[lane].meta.dst     = info_r[flight_r[REQ_STAGES-1][e].tag].egress;
        bind_tlp[lane].meta.vc      = info_r[flight_r[REQ_STAGES-1][e].tag].vc;
        bind_tlp[lane].meta.cls     = info_r[flight_r[REQ_STAGES-1][e].tag].cls;
        bind_tlp[lane].meta.seq     = info_r[flight_r[REQ_STAGES-1][e].tag].seq;
        bind_tlp[lane].meta.barrier = flight_r[REQ_STAGES-1][e].barrier;
        bind_tlp[lane].meta.ro      = info_r[flight_r[REQ_STAGES-1][e].tag].ro;
        bind_tlp[lane].meta.ido     = info_r[flight_r[REQ_STAGES-1][e].tag].ido;
        bind_tlp[lane].meta.pool    = i_resv_rsp[e].pool;
        bind_tlp[lane].meta.ncells  = info_r[flight_r[REQ_STAGES-1][e].tag].ncells;
        bind_tlp[lane].meta.dwords  = info_r[flight_r[REQ_STAGES-1][e].tag].dwords;
        bind_bucket[lane]           = info_r[flight_r[REQ_STAGES-1][e].tag].bucket;
        lane                        = lane + 1;
      end
    end
  end

  // Streams that may send their next request
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      can_request[s] = (s % 4 != 3) && (sent_r[s] < count_r[s]) &&
                       (32'(sent_r[s]) + 32'(stale_r[s]) - 32'(rsp_hit[s]) < unsigned'(MAX_OUTSTANDING)) &&
                       ((s % 4 == int'(CLS_P)) || (sent_r[s] < met_cnt_r[s])) && (gap_r[s] == '0);
    end
  end

  // Choose up to two streams of different egresses
  ins_rr_arb #(
      .N(NUM_STREAMS)
  ) u_arb_first (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (can_request),
      .i_advance  (1'b1),
      .o_grant    (pick_first),
      .o_grant_idx(pick_first_idx),
      .o_valid    (pick_first_valid)
  );

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      second_mask[s] = pick_first_valid && (stream_t'(unsigned'(s) >> 3) == (pick_first_idx >> 3));
    end
  end

  ins_rr_arb #(
      .N(NUM_STREAMS)
  ) u_arb_second (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (can_request & ~second_mask),
      .i_advance  (1'b1),
      .o_grant    (pick_second),
      .o_grant_idx(pick_second_idx),
      .o_valid    (pick_second_valid)
  );

  assign picked = pick_first | pick_second;

  // Send the chosen requests and track them until answered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        o_resv_req[e] <= '0;
        for (int k = 0; k < REQ_STAGES; k++) begin
          flight_r[k][e].valid <= 1'b0;
        end
      end
    end else begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        o_resv_req[e] <= '0;
        flight_r[0][e].valid <= 1'b0;
        for (int k = 1; k < REQ_STAGES; k++) begin
          flight_r[k][e] <= flight_r[k-1][e];
        end
      end
      for (int e = 0; e < NUM_PORTS; e++) begin
        logic    valid;
        stream_t stream;
        valid  = 1'b0;
        stream = pick_first_idx;
        if (pick_first_valid && (pick_first_idx >> 3) == stream_t'(e)) begin
          valid = 1'b1;
        end else if (pick_second_valid && (pick_second_idx >> 3) == stream_t'(e)) begin
          valid  = 1'b1;
          stream = pick_second_idx;
        end
        if (valid) begin
          o_resv_req[e].valid <= 1'b1;
          o_resv_req[e].vc <= info_r[req_tag_r[stream]].vc;
          o_resv_req[e].cls <= info_r[req_tag_r[stream]].cls;
          o_resv_req[e].seq <= info_r[req_tag_r[stream]].seq;
          o_resv_req[e].ncells <= info_r[req_tag_r[stream]].ncells;
          o_resv_req[e].retry <= retry_r[stream] && (sent_r[stream] == '0);
          flight_r[0][e].valid <= 1'b1;
          flight_r[0][e].stream <= stream;
          flight_r[0][e].tag <= req_tag_r[stream];
          flight_r[0][e].barrier <=
            (stream[1:0] == 2'(CLS_P) || (info_r[req_tag_r[stream]].cls == CLS_CPL &&
             info_r[req_tag_r[stream]].ro)) ? info_r[req_tag_r[stream]].barrier :
                                             granted_p_r[domain_of(
              stream
          )];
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

  // Find met pointers that can step, and those that must read the next TLP
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      met_want[s] = (s % 4 != int'(CLS_P)) && (s % 4 != 3) && (met_cnt_r[s] < count_r[s]) &&
                    (met_free_r[s] || reached(granted_p_r[s/4], met_bar_r[s]));
      met_read[s] = met_want[s] && (met_cnt_r[s] + 1'b1 < count_r[s]);
    end
  end

  ins_rr_arb #(
      .N(NUM_STREAMS)
  ) u_met_first (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (met_read),
      .i_advance  (1'b1),
      .o_grant    (met_pick_first),
      .o_grant_idx(met_first_idx),
      .o_valid    (met_first_valid)
  );

  ins_rr_arb #(
      .N(NUM_STREAMS)
  ) u_met_second (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (met_read & ~met_pick_first),
      .i_advance  (1'b1),
      .o_grant    (met_pick_second),
      .o_grant_idx(met_second_idx),
      .o_valid    (met_second_valid)
  );

  assign met_pick = met_pick_first | met_pick_second;

  // Read the next TLP of the two chosen lists
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      stream_t stream;
      stream = (p == 0) ? met_first_idx : met_second_idx;
      met_next_tag[p] = next_r[met_tag_r[stream]];
      met_next_bar[p] = info_r[met_next_tag[p]].barrier;
      met_next_free[p] = (info_r[met_next_tag[p]].cls == CLS_CPL) && info_r[met_next_tag[p]].ro;
    end
  end

  // Update every stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        count_r[s]    <= '0;
        sent_r[s]     <= '0;
        met_cnt_r[s]  <= '0;
        stale_r[s]    <= '0;
        retry_r[s]    <= 1'b0;
        gap_r[s]      <= '0;
        next_seq_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        logic [        1:0] enq_n;
        tag_t               first_tag;
        logic [COUNT_W-1:0] count_pop;
        logic [COUNT_W-1:0] sent_now;
        logic [COUNT_W-1:0] met_now;
        logic               met_step;

        enq_n = 2'(enq_valid[0] && enq_stream[0] == stream_t'(s)) +
                2'(enq_valid[1] && enq_stream[1] == stream_t'(s));
        first_tag = (enq_valid[0] && enq_stream[0] == stream_t'(s)) ? i_enq[0].tag : i_enq[1].tag;
        count_pop = count_r[s] - COUNT_W'(rsp_grant[s]);

        // Append to the list
        if (enq_n != 2'd0) begin
          next_seq_r[s] <= next_seq_r[s] + seq_t'(enq_n);
          tail_r[s] <= (enq_n == 2'd2) ? i_enq[1].tag : first_tag;
        end
        count_r[s] <= count_pop + COUNT_W'(enq_n);

        // Pop the granted head
        if (rsp_grant[s]) begin
          head_r[s] <= (count_pop == '0) ? first_tag : next_r[head_r[s]];
        end else if (count_r[s] == '0 && enq_n != 2'd0) begin
          head_r[s] <= first_tag;
        end

        // Advance the request pointer, or go back on a deny
        sent_now = sent_r[s] + COUNT_W'(picked[s]);
        // Hold a denied stream back for a few cycles so that retries of streams
        // without space do not take the request slots of streams that have it
        if (rsp_deny[s]) begin
          gap_r[s] <= GAP_W'(RETRY_GAP);
        end else if (gap_r[s] != '0) begin
          gap_r[s] <= gap_r[s] - 1'b1;
        end

        if (rsp_deny[s]) begin
          // A request sent in the same cycle is dropped with the others
          stale_r[s]   <= OUT_W'(sent_now - 1'b1);
          sent_r[s]    <= '0;
          retry_r[s]   <= 1'b1;
          req_tag_r[s] <= head_r[s];
        end else begin
          sent_r[s] <= sent_now - COUNT_W'(rsp_grant[s]);
          if (rsp_stale[s]) begin
            stale_r[s] <= stale_r[s] - 1'b1;
          end
          if (picked[s]) begin
            retry_r[s]   <= 1'b0;
            req_tag_r[s] <= (sent_now == count_r[s]) ? first_tag : next_r[req_tag_r[s]];
          end else if (sent_r[s] == count_r[s] && enq_n != 2'd0) begin
            req_tag_r[s] <= first_tag;
          end
        end

        // Advance the met pointer over barriers the granted count has reached
        met_step = met_want[s] && (!met_read[s] || met_pick[s]);
        met_now  = met_cnt_r[s] + COUNT_W'(met_step);
        if (s % 4 != int'(CLS_P)) begin
          met_cnt_r[s] <= met_now - COUNT_W'(rsp_grant[s]);
        end
        if (met_now == count_r[s]) begin
          if (enq_n != 2'd0) begin
            met_tag_r[s] <= first_tag;
            met_bar_r[s] <= (enq_valid[0] && enq_stream[0] == stream_t'(s)) ? enq_bar[0] :
                enq_bar[1];
            met_free_r[s] <= (enq_valid[0] && enq_stream[0] == stream_t'(s)) ? enq_free[0] :
                enq_free[1];
          end
        end else if (met_step) begin
          met_tag_r[s]  <= (met_pick_first[s]) ? met_next_tag[0] : met_next_tag[1];
          met_bar_r[s]  <= (met_pick_first[s]) ? met_next_bar[0] : met_next_bar[1];
          met_free_r[s] <= (met_pick_first[s]) ? met_next_free[0] : met_next_free[1];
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
      .i_push        (bind_push),
      .i_tlp         (bind_tlp),
      .i_bucket      (bind_bucket),
      .o_bal_req     (o_bal_req),
      .i_bal_rsp     (i_bal_rsp),
      .o_ready       (o_ready),
      .o_bind_pending(o_bind_pending)
  );

`ifndef SYNTHESIS
  a_met_reads_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (met_first_valid && met_second_valid) |-> (met_first_idx != met_second_idx));
  a_no_grant_while_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !grant_error);
  a_two_binds_at_most :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(rsp_grant) <= NUM_SEGS);
  a_picks_distinct_egress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pick_first_valid && pick_second_valid) |-> ((pick_first_idx >> 3) != (pick_second_idx >> 3)));
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_rsp
    a_answer_when_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resv_rsp[e].valid == flight_r[REQ_STAGES-1][e].valid);
    a_answer_names_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flight_r[REQ_STAGES-1][e].valid |->
        (i_resv_rsp[e].seq == info_r[flight_r[REQ_STAGES-1][e].tag].seq));
    a_grant_is_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (flight_r[REQ_STAGES-1][e].valid && rsp_grant[flight_r[REQ_STAGES-1][e].stream]) |->
        (flight_r[REQ_STAGES-1][e].tag == head_r[flight_r[REQ_STAGES-1][e].stream]));
  end
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    a_sent_within_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_r[s] <= count_r[s]);
    a_outstanding_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(sent_r[s]) + 32'(stale_r[s]) <= unsigned'(MAX_OUTSTANDING));
    a_met_within_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) met_cnt_r[s] <= count_r[s]);
  end
`endif

endmodule
