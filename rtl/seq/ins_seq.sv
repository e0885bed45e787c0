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
  localparam int NUM_DOMAINS = NUM_PORTS * NUM_VCS;
  localparam int NUM_STREAMS = NUM_PORTS * SUBS;
  localparam int STREAM_W = $clog2(NUM_STREAMS);
  localparam int DOMAIN_W = $clog2(NUM_DOMAINS);
  localparam int COUNT_W = $clog2(IBUF_TAGS + 1);
  localparam int MAX_OUTSTANDING = 4;
  localparam int OUT_W = 3;
  localparam int GAP_TICK = 4;
  localparam int TICK_W = $clog2(GAP_TICK);
  localparam int MAX_BACKOFF = 3;
  localparam int BACKOFF_W = 2;
  localparam int GAP_W = MAX_BACKOFF + 1;
  localparam int PICKS = 2;
  localparam int ORDER_W = DESC_TAG_W + SEQ_W + 1;
  localparam int SKIP_W = DESC_TAG_W + NCELLS_W;
  localparam int ORDER_SLOTS = NUM_DOMAINS * 2;
  localparam int SKIP_SLOTS = NUM_DOMAINS * 3 * 2;
  localparam int ORDER_SLOT_W = $clog2(ORDER_SLOTS);
  localparam int SKIP_SLOT_W = $clog2(SKIP_SLOTS);

  // Store links 47 bits wide, which the RAM wrapper tiles onto three 64-word macros a bank
  // instead of six 32-word ones
  localparam int LINK_RAM_W = 47;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [DOMAIN_W-1:0] domain_t;

  function automatic stream_t stream_of(input logic [PORT_W-1:0] egress, input logic [VC_W-1:0] vc,
                                        input tlp_class_e cls);
    return stream_t'({egress, vc, 2'(cls)});
  endfunction

  function automatic domain_t domain_of(input stream_t stream);
    return domain_t'(stream >> 2);
  endfunction

  // Slots of held link writes: one for each NP and CPL stream in order, one for each list of
  // every stream two ahead
  function automatic logic [ORDER_SLOT_W-1:0] order_slot(input stream_t stream);
    return ORDER_SLOT_W'({domain_of(stream), stream[1]});
  endfunction

  function automatic logic [SKIP_SLOT_W-1:0] skip_slot(input stream_t stream, input logic list);
    return SKIP_SLOT_W'((32'(domain_of(stream)) * 3 + 32'(stream[1:0])) * 2 + 32'(list));
  endfunction

  // Per-stream state. Tails and request pointers are kept per list, a list per parity of the
  // sequence number.
  logic        [ DESC_TAG_W-1:0] tail_r         [NUM_STREAMS] [2];
  logic        [    COUNT_W-1:0] count_r        [NUM_STREAMS];
  logic        [      OUT_W-1:0] sent_r         [NUM_STREAMS];
  logic        [      OUT_W-1:0] stale_r        [NUM_STREAMS];
  logic                          retry_r        [NUM_STREAMS];
  logic        [NUM_STREAMS-1:0] probe_r;
  logic        [NUM_STREAMS-1:0] single;
  logic        [  BACKOFF_W-1:0] backoff_r      [NUM_STREAMS];
  logic        [      GAP_W-1:0] gap_r          [NUM_STREAMS];
  logic        [NUM_STREAMS-1:0] waiting;
  logic        [     TICK_W-1:0] tick_r;
  seq_t                          next_seq_r     [NUM_STREAMS];
  logic        [ DESC_TAG_W-1:0] req_ptr_r      [NUM_STREAMS] [2];
  logic        [   NCELLS_W-1:0] req_ncells_r   [NUM_STREAMS] [2];
  logic        [NUM_STREAMS-1:0] req_par_r;
  logic        [    COUNT_W-1:0] met_cnt        [NUM_STREAMS];

  // Per-domain state
  seq_t                          granted_p_r    [NUM_DOMAINS];
  seq_t                          id_bar_r       [NUM_DOMAINS] [1 << RID_HASH_W];

  // Enqueue decode
  voq_desc_t                     enq_r          [   NUM_SEGS];
  logic        [   NUM_SEGS-1:0] enq_valid;
  stream_t                       enq_stream     [   NUM_SEGS];
  domain_t                       enq_domain     [   NUM_SEGS];
  seq_ptr_t                      enq_ptr        [   NUM_SEGS];
  seq_t                          enq_seq        [   NUM_SEGS];
  seq_t                          enq_bar        [   NUM_SEGS];
  logic        [   NUM_SEGS-1:0] enq_free;
  logic                          same_stream;
  logic                          same_domain_p;
  logic        [   NUM_SEGS-1:0] enq_par;
  logic        [   NUM_SEGS-1:0] order_we;
  logic        [ DESC_TAG_W-1:0] order_waddr    [   NUM_SEGS];
  logic        [   NUM_SEGS-1:0] skip_we;
  logic        [ DESC_TAG_W-1:0] skip_waddr     [   NUM_SEGS];
  logic        [    ORDER_W-1:0] order_wdata    [   NUM_SEGS];
  logic        [     SKIP_W-1:0] skip_wdata     [   NUM_SEGS];
  logic        [   NUM_SEGS-1:0] order_turn;
  logic        [ORDER_SLOT_W-1:0] order_wslot   [   NUM_SEGS];
  logic        [   NUM_SEGS-1:0] skip_turn;
  logic        [ SKIP_SLOT_W-1:0] skip_wslot    [   NUM_SEGS];
  logic        [   NUM_SEGS-1:0] link_bank;
  seq_info_t                     enq_info       [   NUM_SEGS];
  logic        [ DESC_TAG_W-1:0] enq_tag        [   NUM_SEGS];
  logic        [NUM_DOMAINS-1:0] posted_clear;
  logic        [   NUM_SEGS-1:0] enq_met_ok;
  logic        [   NUM_SEGS-1:0] arrival;

  // Link reads: the in-order links for met pointers, the links two ahead for requests
  logic        [      PICKS-1:0] met_re;
  seq_ptr_t                      met_rptr       [      PICKS];
  logic        [ DESC_TAG_W-1:0] met_raddr      [      PICKS];
  stream_t                       met_rstream    [      PICKS];
  logic        [ORDER_SLOT_W-1:0] met_rslot     [      PICKS];
  logic        [ SKIP_SLOT_W-1:0] skip_rslot    [      PICKS];
  logic        [    ORDER_W-1:0] met_rdata      [      PICKS];
  seq_link_t                     met_link       [      PICKS];
  logic        [      PICKS-1:0] skip_re;
  logic        [ DESC_TAG_W-1:0] skip_raddr     [      PICKS];
  logic        [     SKIP_W-1:0] skip_rdata     [      PICKS];
  seq_link_t                     link_rd        [      PICKS];
  logic        [      PICKS-1:0] req_rd_valid_r;
  stream_t                       req_rd_stream_r[      PICKS];
  logic        [      PICKS-1:0] req_rd_par_r;

  // Choice, send and answers
  logic        [      PICKS-1:0] choice_valid_r;
  stream_t                       choice_stream_r[      PICKS];
  logic        [NUM_STREAMS-1:0] choice_hot_r   [      PICKS];
  seq_ptr_t                      turn_ptr       [NUM_STREAMS];
  logic        [   NCELLS_W-1:0] turn_ncells    [NUM_STREAMS];
  logic        [NUM_STREAMS-1:0] turn_skip;
  logic        [      PICKS-1:0] send;
  logic        [      PICKS-1:0] send_skip;
  logic        [      PICKS-1:0] send_par;
  seq_ptr_t                      send_ptr       [      PICKS];
  logic        [   NCELLS_W-1:0] send_ncells    [      PICKS];
  seq_t                          send_seq       [      PICKS];
  logic        [      PICKS-1:0] send_retry;
  seq_t                          send_restamp   [      PICKS];
  logic        [NUM_STREAMS-1:0] picked;
  logic        [   NUM_SEGS-1:0] fast_ok;
  logic        [   NUM_SEGS-1:0] fast;
  logic        [   NUM_SEGS-1:0] fast_lane;
  logic        [NUM_STREAMS-1:0] fast_pick;
  logic        [      PICKS-1:0] lane_send;
  stream_t                       lane_stream    [      PICKS];
  seq_ptr_t                      lane_ptr       [      PICKS];
  logic        [   NCELLS_W-1:0] lane_ncells    [      PICKS];
  seq_t                          lane_seq       [      PICKS];
  logic        [      PICKS-1:0] lane_retry;
  logic        [      PICKS-1:0] lane_par;
  seq_t                          lane_restamp   [      PICKS];
  logic        [NUM_STREAMS-1:0] rsp_hit;
  logic        [NUM_STREAMS-1:0] rsp_grant;
  logic        [NUM_STREAMS-1:0] rsp_deny;
  logic        [NUM_STREAMS-1:0] next_hit;
  logic        [  NUM_PORTS-1:0] last_lane;
  logic        [      PICKS-1:0] last_grant;
  stream_t                       last_stream    [      PICKS];
  logic        [      PICKS-1:0] drop_r;
  stream_t                       drop_stream_r  [      PICKS];
  logic        [ DESC_TAG_W-1:0] drop_tag_r     [      PICKS];
  logic        [      PICKS-1:0] drop_par_r;
  logic        [      PICKS-1:0] order_drop;
  logic        [ORDER_SLOT_W-1:0] order_drop_slot[     PICKS];
  logic        [ SKIP_SLOT_W-1:0] skip_drop_slot [     PICKS];
  seq_ptr_t                      last_ptr       [      PICKS];
  logic        [   NCELLS_W-1:0] last_ncells    [      PICKS];
  logic        [      PICKS-1:0] last_par;
  logic        [      PICKS-1:0] after_valid;
  seq_ptr_t                      after_ptr      [      PICKS];
  logic        [   NCELLS_W-1:0] after_ncells   [      PICKS];
  logic        [      PICKS-1:0] info_re;
  seq_ptr_t                      info_ptr       [      PICKS];
  ready_push_t                   bind_tlp       [      PICKS];

  // Register the enqueues, which keeps the ingress buffer's late outputs off the stream state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        enq_r[l].valid <= 1'b0;
      end
    end else begin
      enq_r <= i_enq;
    end
  end

  // Decode the registered enqueues
  always_comb begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      enq_valid[l]  = enq_r[l].valid && (2'(enq_r[l].cls) != 2'd3);
      enq_stream[l] = stream_of(enq_r[l].egress, enq_r[l].vc, enq_r[l].cls);
      enq_domain[l] = domain_of(enq_stream[l]);
      enq_ptr[l]    = '{lane: 1'b0, tag: enq_r[l].tag};
      enq_tag[l]    = enq_r[l].tag;
    end
    same_stream = enq_valid[0] && enq_valid[1] && (enq_stream[0] == enq_stream[1]);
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

    // Link each TLP behind the TLP before it and behind the TLP two before it, the tail of
    // its own parity list, while that TLP is still queued
    enq_par[0]     = next_seq_r[enq_stream[0]][0];
    enq_par[1]     = next_seq_r[enq_stream[1]][0] ^ same_stream;
    order_we[0]    = enq_valid[0] && (enq_r[0].cls != CLS_P) && (count_r[enq_stream[0]] != '0);
    order_waddr[0] = tail_r[enq_stream[0]][!enq_par[0]];
    order_we[1]    = enq_valid[1] && (enq_r[1].cls != CLS_P) &&
                     (same_stream || (count_r[enq_stream[1]] != '0));
    order_waddr[1] = same_stream ? enq_r[0].tag : tail_r[enq_stream[1]][!enq_par[1]];
    skip_we[0]     = enq_valid[0] && (count_r[enq_stream[0]] > COUNT_W'(1));
    skip_waddr[0]  = tail_r[enq_stream[0]][enq_par[0]];
    skip_we[1]     = enq_valid[1] && (same_stream ? (count_r[enq_stream[1]] != '0) :
                                                    (count_r[enq_stream[1]] > COUNT_W'(1)));
    skip_waddr[1]  = tail_r[enq_stream[1]][enq_par[1]];
    for (int l = 0; l < NUM_SEGS; l++) begin
      order_wdata[l] = {enq_r[l].tag, enq_bar[l], enq_free[l]};
      skip_wdata[l]  = {enq_r[l].tag, enq_r[l].ncells};
      order_turn[l]  = enq_valid[l] && (enq_r[l].cls != CLS_P);
      order_wslot[l] = order_slot(enq_stream[l]);
      skip_turn[l]   = enq_valid[l];
      skip_wslot[l]  = skip_slot(enq_stream[l], enq_par[l]);
      link_bank[l]   = enq_r[l].tag[0];
      enq_info[l] = '{
          bucket: enq_r[l].bucket,
          ro: enq_r[l].ro,
          ido: enq_r[l].ido,
          dwords: enq_r[l].dwords,
          barrier: enq_bar[l]
      };
    end
  end

  // Meet a new NP or CPL TLP on arrival when every earlier posted TLP of its domain is
  // granted, and let a TLP be chosen in its enqueue cycle if it needs no wait
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      posted_clear[d] = granted_p_r[d] == next_seq_r[d*4+int'(CLS_P)];
    end
    for (int l = 0; l < NUM_SEGS; l++) begin
      enq_met_ok[l] = enq_free[l] || (posted_clear[enq_domain[l]] && !(l == 1 && same_domain_p));
      arrival[l] = enq_valid[l] && ((enq_r[l].cls == CLS_P) || enq_met_ok[l]) &&
                   !(l == 1 && same_stream);
    end
  end

  // Links in two banks by tag parity. The met pointers read the links in order, one bank
  // each, and the requests read the links two ahead on a copy per request lane, so that a
  // stream chosen in two cycles running never reads a link whose address is the data of the
  // read before. Posted streams have no met pointer, so they write no link in order.
  //
  // A link is written at the tag of an earlier TLP, which can lie in either bank. Each enqueue
  // therefore writes only on the bank of its own tag, which the other enqueue of the cycle
  // never uses, and a link that lies in the other bank waits in the slot of its stream (and
  // list) until an enqueue of the stream whose tag lies in the link's bank. A waiting link
  // and the stream's next link always lie in different banks, so one slot a stream suffices.
  ins_seq_table #(
      .WIDTH     (ORDER_W),
      .RAM_W     (LINK_RAM_W),
      .TAGS      (IBUF_TAGS),
      .TAG_W     (DESC_TAG_W),
      .COPIES    (1),
      .SLOTS     (ORDER_SLOTS)
  ) u_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_we       (order_we),
      .i_waddr    (order_waddr),
      .i_wdata    (order_wdata),
      .i_wturn    (order_turn),
      .i_wslot    (order_wslot),
      .i_wbank    (link_bank),
      .i_drop     (order_drop),
      .i_drop_slot(order_drop_slot),
      .i_drop_addr(drop_tag_r),
      .i_re       (met_re),
      .i_raddr    (met_raddr),
      .i_rslot    (met_rslot),
      .o_rdata    (met_rdata)
  );

  ins_seq_table #(
      .WIDTH     (SKIP_W),
      .RAM_W     (LINK_RAM_W),
      .TAGS      (IBUF_TAGS),
      .TAG_W     (DESC_TAG_W),
      .COPIES    (PICKS),
      .SLOTS     (SKIP_SLOTS)
  ) u_skip (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_we       (skip_we),
      .i_waddr    (skip_waddr),
      .i_wdata    (skip_wdata),
      .i_wturn    (skip_turn),
      .i_wslot    (skip_wslot),
      .i_wbank    (link_bank),
      .i_drop     (drop_r),
      .i_drop_slot(skip_drop_slot),
      .i_drop_addr(drop_tag_r),
      .i_re       (skip_re),
      .i_raddr    (skip_raddr),
      .i_rslot    (skip_rslot),
      .o_rdata    (skip_rdata)
  );

  // Drop a waiting link once the TLP at its address is granted, because neither reader needs
  // it after that, and its tag can then be reused by another stream. The drop is a cycle after
  // the grant, when no new link can be written at that tag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
    end else begin
      drop_r <= last_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PICKS; k++) begin
      drop_stream_r[k] <= last_stream[k];
      drop_tag_r[k]    <= last_ptr[k].tag;
      drop_par_r[k]    <= last_par[k];
    end
  end

  always_comb begin
    for (int k = 0; k < PICKS; k++) begin
      order_drop[k]      = drop_r[k] && (drop_stream_r[k][1:0] != 2'(CLS_P));
      order_drop_slot[k] = order_slot(drop_stream_r[k]);
      skip_drop_slot[k]  = skip_slot(drop_stream_r[k], drop_par_r[k]);
    end
  end

  // Unpack the links read. The banked tables keep no lane, and each keeps only what its
  // reader uses.
  always_comb begin
    for (int j = 0; j < PICKS; j++) begin
      skip_re[j]           = send[j] && send_skip[j];
      skip_raddr[j]        = send_ptr[j].tag;
      skip_rslot[j]        = skip_slot(choice_stream_r[j], send_par[j]);
      met_rslot[j]         = order_slot(met_rstream[j]);
      link_rd[j].ptr.lane  = 1'b0;
      link_rd[j].ptr.tag   = skip_rdata[j][SKIP_W-1-:DESC_TAG_W];
      link_rd[j].ncells    = skip_rdata[j][NCELLS_W-1:0];
      link_rd[j].barrier   = '0;
      link_rd[j].free      = 1'b0;
      met_raddr[j]         = met_rptr[j].tag;
      met_link[j].ptr.lane = 1'b0;
      met_link[j].ptr.tag  = met_rdata[j][ORDER_W-1-:DESC_TAG_W];
      met_link[j].ncells   = '0;
      met_link[j].barrier  = met_rdata[j][SEQ_W:1];
      met_link[j].free     = met_rdata[j][0];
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

  // Met pointers
  ins_seq_met #(
      .NUM_PORTS(NUM_PORTS)
  ) u_met (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enq_valid (enq_valid),
      .i_enq_stream(enq_stream),
      .i_enq_ptr   (enq_ptr),
      .i_enq_bar   (enq_bar),
      .i_enq_free  (enq_free),
      .i_enq_met_ok(enq_met_ok),
      .i_count     (count_r),
      .i_grant     (rsp_grant),
      .i_granted_p (granted_p_r),
      .o_link_re   (met_re),
      .o_link_ptr  (met_rptr),
      .o_link_stream(met_rstream),
      .i_link      (met_link),
      .o_met_cnt   (met_cnt)
  );

  // Request choice, registered, except that a lone TLP arriving at an idle stream is sent
  // at once. A stream with two arrivals is left to the choice, which keeps the request
  // pointer update off the late arrival path.
  assign fast_ok = {1'b1, !same_stream};

  // Keep one request outstanding only once a retry has been denied as well, so that the
  // requests sent right behind a first retry cost request slots only when space is short
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      waiting[s] = gap_r[s] != '0;
      single[s]  = probe_r[s] && (backoff_r[s] != '0);
    end
  end

  ins_seq_pick #(
      .NUM_PORTS(NUM_PORTS)
  ) u_pick (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_count         (count_r),
      .i_met_cnt       (met_cnt),
      .i_sent          (sent_r),
      .i_stale         (stale_r),
      .i_waiting       (waiting),
      .i_single        (single),
      .i_rsp_hit       (rsp_hit),
      .i_next_hit      (next_hit),
      .i_arrival       (arrival),
      .i_arrival_stream(enq_stream),
      .i_fast_ok       (fast_ok),
      .o_fast          (fast),
      .o_fast_lane     (fast_lane),
      .o_choice_valid  (choice_valid_r),
      .o_choice_stream (choice_stream_r),
      .o_choice_hot    (choice_hot_r)
  );

  // Send the chosen requests from the request pointer of the list whose turn it is, and read
  // the link two ahead if the stream holds that TLP. The pointer is taken through the one-hot
  // choice, because it drives the read address of every link macro.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      turn_ptr[s]    = '{lane: 1'b0, tag: req_ptr_r[s][req_par_r[s]]};
      turn_ncells[s] = req_ncells_r[s][req_par_r[s]];
      turn_skip[s]   = (COUNT_W'(sent_r[s]) + COUNT_W'(2)) < count_r[s];
    end
  end

  always_comb begin
    for (int k = 0; k < PICKS; k++) begin
      stream_t s;
      s = choice_stream_r[k];
      send[k] = choice_valid_r[k] && !waiting[s] && !rsp_deny[s];
      send_par[k] = req_par_r[s];
      send_ptr[k] = '0;
      send_ncells[k] = '0;
      send_skip[k] = 1'b0;
      for (int t = 0; t < NUM_STREAMS; t++) begin
        send_ptr[k]    = send_ptr[k] | (turn_ptr[t] & {$bits(seq_ptr_t){choice_hot_r[k][t]}});
        send_ncells[k] = send_ncells[k] | (turn_ncells[t] & {NCELLS_W{choice_hot_r[k][t]}});
        send_skip[k]   = send_skip[k] | (turn_skip[t] && choice_hot_r[k][t]);
      end
      send_seq[k]     = next_seq_r[s] - seq_t'(count_r[s]) + seq_t'(sent_r[s]);
      send_retry[k]   = retry_r[s] && (sent_r[s] == '0);
      send_restamp[k] = granted_p_r[domain_of(s)];
    end

    // Decode the sends per stream from the one-hot choice, not from the muxed send bits
    for (int s = 0; s < NUM_STREAMS; s++) begin
      picked[s] = (choice_hot_r[0][s] || choice_hot_r[1][s]) && !waiting[s] && !rsp_deny[s];
    end
  end

  // Put arrivals sent at once on the lanes that the choice leaves free
  always_comb begin
    fast_pick = '0;
    for (int k = 0; k < PICKS; k++) begin
      lane_send[k]    = send[k];
      lane_stream[k]  = choice_stream_r[k];
      lane_ptr[k]     = send_ptr[k];
      lane_ncells[k]  = send_ncells[k];
      lane_seq[k]     = send_seq[k];
      lane_retry[k]   = send_retry[k];
      lane_par[k]     = send_par[k];
      lane_restamp[k] = send_restamp[k];
    end
    for (int l = 0; l < NUM_SEGS; l++) begin
      if (fast[l]) begin
        fast_pick[enq_stream[l]]   = 1'b1;
        lane_send[fast_lane[l]]    = 1'b1;
        lane_stream[fast_lane[l]]  = enq_stream[l];
        lane_ptr[fast_lane[l]]     = enq_ptr[l];
        lane_par[fast_lane[l]]     = enq_par[l];
        lane_ncells[fast_lane[l]]  = enq_r[l].ncells;
        lane_seq[fast_lane[l]]     = enq_seq[l];
        lane_retry[fast_lane[l]]   = 1'b0;
        lane_restamp[fast_lane[l]] = granted_p_r[enq_domain[l]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_rd_valid_r <= '0;
    end else begin
      for (int k = 0; k < PICKS; k++) begin
        req_rd_valid_r[k]  <= skip_re[k];
        req_rd_stream_r[k] <= choice_stream_r[k];
        req_rd_par_r[k]    <= send_par[k];
      end
    end
  end

  // Requests in flight and their answers
  ins_seq_flight #(
      .NUM_PORTS(NUM_PORTS)
  ) u_flight (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_id     (i_port_id),
      .i_send        (lane_send),
      .i_send_stream (lane_stream),
      .i_send_ptr    (lane_ptr),
      .i_send_par    (lane_par),
      .i_send_ncells (lane_ncells),
      .i_send_seq    (lane_seq),
      .i_send_retry  (lane_retry),
      .i_send_restamp(lane_restamp),
      .o_resv_req    (o_resv_req),
      .i_resv_rsp    (i_resv_rsp),
      .i_stale       (stale_r),
      .o_rsp_hit     (rsp_hit),
      .o_rsp_grant   (rsp_grant),
      .o_rsp_deny    (rsp_deny),
      .o_next_hit    (next_hit),
      .o_last_lane   (last_lane),
      .o_last_grant  (last_grant),
      .o_last_stream (last_stream),
      .o_last_ptr    (last_ptr),
      .o_last_ncells (last_ncells),
      .o_last_par    (last_par),
      .o_after_valid (after_valid),
      .o_after_ptr   (after_ptr),
      .o_after_ncells(after_ncells),
      .o_info_re     (info_re),
      .o_info_ptr    (info_ptr),
      .o_bind        (bind_tlp)
  );

  // Count retry gaps in ticks of GAP_TICK cycles, each stream on its own phase of the tick so
  // that the retries of one port do not all fall in one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= '0;
    end else begin
      tick_r <= tick_r + 1'b1;
    end
  end


  // Update every stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_r   <= '0;
      req_par_r <= '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        count_r[s]    <= '0;
        sent_r[s]     <= '0;
        stale_r[s]    <= '0;
        retry_r[s]    <= 1'b0;
        backoff_r[s]  <= '0;
        gap_r[s]      <= '0;
        next_seq_r[s] <= '0;
        if (s % 4 == 3) begin
          for (int q = 0; q < 2; q++) begin
            tail_r[s][q]       <= '0;
            req_ptr_r[s][q]    <= '0;
            req_ncells_r[s][q] <= '0;
          end
        end
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        // Class 3 is never queued, so its entries stay constant and need no flops
        if (s % 4 != 3) begin
          logic     [          1:0] enq_n;
          logic                     lane0;
          logic                     lane1;
          logic                     par;
          logic     [          1:0] arrival_par;
          logic     [  COUNT_W-1:0] unrequested;
          logic                     ahead_none;
          logic                     ahead_few;
          logic     [          1:0] load;
          logic     [  COUNT_W-1:0] count_less;
          logic     [  COUNT_W-1:0] count_more;
          logic     [  COUNT_W-1:0] count_more2;
          logic     [          1:0] req_hit;
          seq_ptr_t                 req_hit_ptr    [2];
          logic     [ NCELLS_W-1:0] req_hit_ncells [2];
          logic                     back_lane;
          logic                     back_par;
          logic     [BACKOFF_W-1:0] backoff;

          lane0 = enq_valid[0] && enq_stream[0] == stream_t'(s);
          lane1 = enq_valid[1] && enq_stream[1] == stream_t'(s);
          enq_n = 2'(lane0) + 2'(lane1);
          par = next_seq_r[s][0];
          arrival_par[0] = par;
          arrival_par[1] = par ^ lane0;
          count_less = count_r[s] - 1'b1;
          count_more = count_r[s] + 1'b1;
          count_more2 = count_r[s] + COUNT_W'(2);

          // Find arrivals that become the first unrequested TLP of their list. Sends of this
          // cycle are counted, except after a deny, which makes every queued TLP unrequested.
          // An arrival sent at once is loaded as well, which keeps the late send decision off
          // the pointers. Its list is then empty, and the next TLP of that list replaces it
          // when it arrives, before the pointer is used again.
          unrequested = count_r[s] - COUNT_W'(sent_r[s]);
          if (rsp_deny[s]) begin
            ahead_none = 1'b0;
            ahead_few  = count_r[s] == COUNT_W'(1);
          end else if (picked[s]) begin
            ahead_none = unrequested == COUNT_W'(1);
            ahead_few  = unrequested < COUNT_W'(3);
          end else begin
            ahead_none = unrequested == '0;
            ahead_few  = unrequested < COUNT_W'(2);
          end
          load[0] = lane0 && ahead_few;
          load[1] = lane1 && (lane0 ? ahead_none : ahead_few);

          // Take the links read a cycle ago
          req_hit = '0;
          for (int q = 0; q < 2; q++) begin
            req_hit_ptr[q]    = link_rd[0].ptr;
            req_hit_ncells[q] = link_rd[0].ncells;
            for (int j = 0; j < PICKS; j++) begin
              if (req_rd_valid_r[j] && req_rd_stream_r[j] == stream_t'(s) &&
                  req_rd_par_r[j] == 1'(q)) begin
                req_hit[q]        = 1'b1;
                req_hit_ptr[q]    = link_rd[j].ptr;
                req_hit_ncells[q] = link_rd[j].ncells;
              end
            end
          end

          // Append to the lists
          if (enq_n != 2'd0) begin
            next_seq_r[s] <= next_seq_r[s] + seq_t'(enq_n);
          end
          if (lane0) begin
            tail_r[s][arrival_par[0]] <= enq_r[0].tag;
          end
          if (lane1) begin
            tail_r[s][arrival_par[1]] <= enq_r[1].tag;
          end

          // Select the new count from sums of flops, because the grant comes late
          case ({
            enq_n, rsp_grant[s]
          })
            3'b000:  count_r[s] <= count_r[s];
            3'b001:  count_r[s] <= count_less;
            3'b010:  count_r[s] <= count_more;
            3'b011:  count_r[s] <= count_r[s];
            3'b100:  count_r[s] <= count_more2;
            default: count_r[s] <= count_more;
          endcase

          // Retry at once after a first deny. Hold a stream denied again before its next grant
          // back for 2 ticks, twice as long after each further deny up to 8 ticks (5 to 32
          // cycles), so that retries of streams without space do not take the request slots of
          // streams that have it.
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
            gap_r[s] <= (backoff == '0) ? '0 : GAP_W'(1) << backoff;
          end else if (tick_r == TICK_W'(s) && gap_r[s] != '0) begin
            gap_r[s] <= gap_r[s] - 1'b1;
          end

          // Go back to the denied TLP and the TLP after it, or advance the request pointers
          back_lane = last_lane[s/SUBS];
          back_par  = last_par[back_lane];
          if (rsp_deny[s]) begin
            stale_r[s] <= sent_r[s] - 1'b1 + OUT_W'(fast_pick[s]);
            sent_r[s] <= '0;
            retry_r[s] <= 1'b1;
            req_par_r[s] <= back_par;
            req_ptr_r[s][back_par] <= last_ptr[back_lane].tag;
            req_ncells_r[s][back_par] <= last_ncells[back_lane];
            if (after_valid[back_lane]) begin
              req_ptr_r[s][!back_par]    <= after_ptr[back_lane].tag;
              req_ncells_r[s][!back_par] <= after_ncells[back_lane];
            end else if (load[0]) begin
              req_ptr_r[s][!back_par]    <= enq_ptr[0].tag;
              req_ncells_r[s][!back_par] <= enq_r[0].ncells;
            end else if (load[1]) begin
              req_ptr_r[s][!back_par]    <= enq_ptr[1].tag;
              req_ncells_r[s][!back_par] <= enq_r[1].ncells;
            end
          end else begin
            sent_r[s] <= sent_r[s] + OUT_W'(picked[s]) + OUT_W'(fast_pick[s]) -
                OUT_W'(rsp_grant[s]);
            if (rsp_hit[s] && stale_r[s] != '0) begin
              stale_r[s] <= stale_r[s] - 1'b1;
            end
            if (picked[s] || fast_pick[s]) begin
              retry_r[s]   <= 1'b0;
              req_par_r[s] <= !req_par_r[s];
            end
            for (int q = 0; q < 2; q++) begin
              if (req_hit[q]) begin
                req_ptr_r[s][q]    <= req_hit_ptr[q].tag;
                req_ncells_r[s][q] <= req_hit_ncells[q];
              end else if (load[0] && arrival_par[0] == 1'(q)) begin
                req_ptr_r[s][q]    <= enq_ptr[0].tag;
                req_ncells_r[s][q] <= enq_r[0].ncells;
              end else if (load[1] && arrival_par[1] == 1'(q)) begin
                req_ptr_r[s][q]    <= enq_ptr[1].tag;
                req_ncells_r[s][q] <= enq_r[1].ncells;
              end
            end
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
      .i_info_re     (info_re),
      .i_info_ptr    (info_ptr),
      .i_tlp         (bind_tlp),
      .o_bal_req     (o_bal_req),
      .i_bal_rsp     (i_bal_rsp),
      .o_ready       (o_ready),
      .o_bind_pending(o_bind_pending)
  );

`ifndef SYNTHESIS
  a_enqueue_class_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(enq_r[0].valid && 2'(enq_r[0].cls) == 2'd3) && !(enq_r[1].valid && 2'(enq_r[1].cls) == 2'd3));
  a_two_binds_at_most :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(rsp_grant) <= NUM_SEGS);
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    a_sent_within_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_W'(sent_r[s]) <= count_r[s]);
    a_outstanding_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(sent_r[s]) + 32'(stale_r[s]) <= unsigned'(MAX_OUTSTANDING));
    a_grant_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_grant[s] |-> (i_resv_rsp[s / SUBS].seq == next_seq_r[s] - seq_t'(count_r[s])));
  end
`endif

endmodule
