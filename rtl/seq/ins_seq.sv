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
  localparam int EGRESS_STREAMS = NUM_VCS * 4;
  localparam int LOCAL_W = $clog2(EGRESS_STREAMS);
  localparam int EGRESS_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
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
  typedef logic [LOCAL_W-1:0] local_t;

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
  voq_desc_t                     enq_r             [   NUM_SEGS];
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
  logic        [NUM_STREAMS-1:0] can_request_again;
  logic        [  NUM_PORTS-1:0] cand_valid_r;
  local_t                        cand_r            [  NUM_PORTS];
  local_t                        last_r            [  NUM_PORTS];
  logic        [   EGRESS_W-1:0] pick_ptr_r;
  logic        [   EGRESS_W-1:0] pick_ptr_nxt;
  logic        [   EGRESS_W-1:0] pick_first_idx;
  logic        [   EGRESS_W-1:0] pick_second_idx;
  logic                          pick_first_valid;
  logic                          pick_second_valid;
  logic        [  NUM_PORTS-1:0] picked_egress;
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
  logic        [            1:0] met_sel_valid_r;
  stream_t                       met_sel_stream_r  [          2];
  tag_t                          met_sel_tag_r     [          2];
  logic        [NUM_STREAMS-1:0] met_busy;
  logic        [NUM_STREAMS-1:0] np_streams;
  tag_t                          met_next_tag      [          2];
  seq_t                          met_next_bar      [          2];
  logic                          met_next_free     [          2];

  // Register the enqueues, so that the tag store is written from flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        enq_r[l].valid <= 1'b0;
      end
    end else begin
      enq_r <= i_enq;
    end
  end

  // Decode the enqueues of this cycle
  always_comb begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      enq_valid[l]  = enq_r[l].valid;
      enq_stream[l] = stream_of(enq_r[l].egress, enq_r[l].vc, enq_r[l].cls);
      enq_domain[l] = domain_of(enq_stream[l]);
    end
    same_stream = enq_valid[0] && (enq_stream[0] == enq_stream[1]);
    same_domain_p = enq_valid[0] && (enq_r[0].cls == CLS_P) && (enq_domain[0] == enq_domain[1]);

    // Number the TLPs of each stream in arrival order
    enq_seq[0] = next_seq_r[enq_stream[0]];
    enq_seq[1] = next_seq_r[enq_stream[1]] + seq_t'(same_stream);

    // Take the posted count for NP and CPL, the last matching posted TLP for IDO
    for (int l = 0; l < NUM_SEGS; l++) begin
      enq_free[l] = (enq_r[l].cls == CLS_CPL) && enq_r[l].ro;
      if (enq_r[l].cls == CLS_P) begin
        enq_bar[l] = enq_r[l].ido ? id_bar_r[enq_domain[l]][enq_r[l].rid_hash] : '0;
      end else begin
        enq_bar[l] = next_seq_r[stream_of(enq_r[l].egress, enq_r[l].vc, CLS_P)];
      end
    end
    if (same_domain_p && enq_r[1].cls == CLS_P && enq_r[1].ido &&
        enq_r[0].rid_hash == enq_r[1].rid_hash) begin
      enq_bar[1] = enq_seq[0] + 1'b1;
    end
    if (same_domain_p && enq_r[1].cls != CLS_P) begin
      enq_bar[1] = enq_bar[1] + 1'b1;
    end
  end

  // Store the descriptors and chain them
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      if (enq_valid[l]) begin
        info_r[enq_r[l].tag] <= '{
            egress: enq_r[l].egress,
            vc: enq_r[l].vc,
            cls: enq_r[l].cls,
            ro: enq_r[l].ro,
            ido: enq_r[l].ido,
            bucket: enq_r[l].bucket,
            ncells: enq_r[l].ncells,
            dwords: enq_r[l].dwords,
            seq: enq_seq[l],
            barrier: enq_bar[l]
        };
      end
    end
    if (enq_valid[0] && count_r[enq_stream[0]] != '0) begin
      next_r[tail_r[enq_stream[0]]] <= enq_r[0].tag;
    end
    if (enq_valid[1]) begin
      if (same_stream) begin
        next_r[enq_r[0].tag] <= enq_r[1].tag;
      end else if (count_r[enq_stream[1]] != '0) begin
        next_r[tail_r[enq_stream[1]]] <= enq_r[1].tag;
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
        if (enq_valid[l] && enq_r[l].cls == CLS_P) begin
          id_bar_r[enq_domain[l]][enq_r[l].rid_hash] <= enq_seq[l] + 1'b1;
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
      can_request_again[s] = (s % 4 != 3) && (32'(sent_r[s]) + 1 < 32'(count_r[s])) &&
                             (32'(sent_r[s]) + 32'(stale_r[s]) + 1 - 32'(rsp_hit[s]) <
                              unsigned'(MAX_OUTSTANDING)) &&
                             ((s % 4 == int'(CLS_P)) || (32'(sent_r[s]) + 1 < 32'(met_cnt_r[s]))) &&
                             (gap_r[s] == '0);
    end
  end

  // Choose up to two egresses whose candidates can send, round robin. The
  // candidates were checked a cycle ahead, so this choice starts from registers.
  // The egress index wraps by its width, because NUM_PORTS is a power of two.
  always_comb begin
    pick_first_valid  = 1'b0;
    pick_second_valid = 1'b0;
    pick_first_idx    = '0;
    pick_second_idx   = '0;
    for (int k = 0; k < NUM_PORTS; k++) begin
      logic [EGRESS_W-1:0] e;
      e = pick_ptr_r + EGRESS_W'(k);
      if (cand_valid_r[e]) begin
        if (!pick_first_valid) begin
          pick_first_valid = 1'b1;
          pick_first_idx   = e;
        end else if (!pick_second_valid) begin
          pick_second_valid = 1'b1;
          pick_second_idx   = e;
        end
      end
    end
    picked_egress = '0;
    pick_ptr_nxt  = pick_ptr_r;
    if (pick_first_valid) begin
      picked_egress[pick_first_idx] = 1'b1;
      pick_ptr_nxt = pick_first_idx + 1'b1;
    end
    if (pick_second_valid) begin
      picked_egress[pick_second_idx] = 1'b1;
      pick_ptr_nxt = pick_second_idx + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_ptr_r <= '0;
    end else begin
      pick_ptr_r <= pick_ptr_nxt;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      picked[s] = picked_egress[s/EGRESS_STREAMS] &&
                  (cand_r[s/EGRESS_STREAMS] == local_t'(s % EGRESS_STREAMS));
    end
  end

  // Pick the next candidate of each egress round robin after the last one sent.
  // A candidate must still be able to send in the next cycle, whatever happens in
  // this one: a stream sent now needs room for one more request, and a stream
  // denied now waits out its gap. Answers of the next cycle are not counted, so a
  // stream with four requests outstanding skips one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        cand_valid_r[e] <= 1'b0;
        cand_r[e]       <= '0;
        last_r[e]       <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        local_t last;
        logic   found;
        last  = picked_egress[e] ? cand_r[e] : last_r[e];
        found = 1'b0;
        for (int k = 1; k <= EGRESS_STREAMS; k++) begin
          local_t  j;
          stream_t stream;
          logic    ready;
          j      = last + local_t'(k);
          stream = stream_t'(e * EGRESS_STREAMS + int'(j));
          ready  = picked[stream] ? can_request_again[stream] : can_request[stream];
          if (!found && ready && !rsp_deny[stream]) begin
            found = 1'b1;
            cand_r[e] <= j;
          end
        end
        cand_valid_r[e] <= found;
        last_r[e]       <= last;
      end
    end
  end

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
        valid  = picked_egress[e];
        stream = stream_t'(e * EGRESS_STREAMS + int'(cand_r[e]));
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

  // Read one NP list and one CPL list a cycle
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      np_streams[s] = (s % 4 == int'(CLS_NP));
    end
  end

  ins_rr_arb #(
      .N(NUM_STREAMS)
  ) u_met_first (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (met_read & ~met_busy & np_streams),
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
      .i_req      (met_read & ~met_busy & ~np_streams),
      .i_advance  (1'b1),
      .o_grant    (met_pick_second),
      .o_grant_idx(met_second_idx),
      .o_valid    (met_second_valid)
  );

  assign met_pick = met_pick_first | met_pick_second;

  // Register the two chosen lists and read their next TLP a cycle later. A list
  // being read is held out of the choice, so its pointer steps every other cycle
  // at most while it walks TLPs already queued.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      met_sel_valid_r <= '0;
    end else begin
      met_sel_valid_r <= {met_second_valid, met_first_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    met_sel_stream_r[0] <= met_first_idx;
    met_sel_stream_r[1] <= met_second_idx;
    met_sel_tag_r[0]    <= met_tag_r[met_first_idx];
    met_sel_tag_r[1]    <= met_tag_r[met_second_idx];
  end

  always_comb begin
    met_busy = '0;
    for (int p = 0; p < 2; p++) begin
      if (met_sel_valid_r[p]) begin
        met_busy[met_sel_stream_r[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      met_next_tag[p]  = next_r[met_sel_tag_r[p]];
      met_next_bar[p]  = info_r[met_next_tag[p]].barrier;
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
        first_tag = (enq_valid[0] && enq_stream[0] == stream_t'(s)) ? enq_r[0].tag : enq_r[1].tag;
        count_pop = count_r[s] - COUNT_W'(rsp_grant[s]);

        // Append to the list
        if (enq_n != 2'd0) begin
          next_seq_r[s] <= next_seq_r[s] + seq_t'(enq_n);
          tail_r[s] <= (enq_n == 2'd2) ? enq_r[1].tag : first_tag;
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
            req_tag_r[s] <= (sent_r[s] + 1'b1 == count_r[s]) ? first_tag : next_r[req_tag_r[s]];
          end else if (sent_r[s] == count_r[s] && enq_n != 2'd0) begin
            req_tag_r[s] <= first_tag;
          end
        end

        // Advance the met pointer over barriers the granted count has reached
        met_step = (met_want[s] && !met_read[s]) || met_busy[s];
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
          logic second;
          second = met_sel_valid_r[1] && (met_sel_stream_r[1] == stream_t'(s));
          met_tag_r[s]  <= second ? met_next_tag[1] : met_next_tag[0];
          met_bar_r[s]  <= second ? met_next_bar[1] : met_next_bar[0];
          met_free_r[s] <= second ? met_next_free[1] : met_next_free[0];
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
  a_met_picks_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (met_pick & met_busy) == '0);
  a_met_reads_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (met_first_valid && met_second_valid) |-> (met_first_idx != met_second_idx));
  a_no_grant_while_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !grant_error);
  a_two_binds_at_most :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(rsp_grant) <= NUM_SEGS);
  a_picks_distinct_egress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pick_first_valid && pick_second_valid) |-> (pick_first_idx != pick_second_idx));
  a_picks_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_second_valid |-> pick_first_valid);
  a_two_requests_at_most :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(picked) <= NUM_SEGS);
  a_picks_can_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (picked & ~can_request) == '0);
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
    a_met_read_still_due :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) met_busy[s] |-> met_read[s]);
    a_met_within_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) met_cnt_r[s] <= count_r[s]);
  end
`endif

endmodule
