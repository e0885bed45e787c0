// Met pointers of NP and CPL streams
module ins_seq_met
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS   = MAX_PORTS,
    localparam int SUBS        = NUM_VCS * 4,
    localparam int NUM_STREAMS = NUM_PORTS * SUBS,
    localparam int STREAM_W    = $clog2(NUM_STREAMS),
    localparam int NUM_DOMAINS = NUM_PORTS * NUM_VCS,
    localparam int COUNT_W     = $clog2(IBUF_TAGS + 1),
    localparam int PICKS       = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Enqueues of this cycle, and whether each is met on arrival
    input logic     [NUM_SEGS-1:0] i_enq_valid,
    input logic     [STREAM_W-1:0] i_enq_stream[NUM_SEGS],
    input seq_ptr_t                i_enq_ptr   [NUM_SEGS],
    input logic     [   SEQ_W-1:0] i_enq_bar   [NUM_SEGS],
    input logic     [NUM_SEGS-1:0] i_enq_free,
    input logic     [NUM_SEGS-1:0] i_enq_met_ok,

    // List lengths, grants and the granted posted count per domain
    input logic [    COUNT_W-1:0] i_count    [NUM_STREAMS],
    input logic [NUM_STREAMS-1:0] i_grant,
    input logic [      SEQ_W-1:0] i_granted_p[NUM_DOMAINS],

    // Link reads, data a cycle after the read
    output logic      [PICKS-1:0] o_link_re,
    output seq_ptr_t              o_link_ptr[PICKS],
    output logic      [STREAM_W-1:0] o_link_stream[PICKS],
    input  seq_link_t             i_link    [PICKS],

    // TLPs of each stream met so far
    output logic [COUNT_W-1:0] o_met_cnt[NUM_STREAMS]
);

  localparam int HALF_SEQ = 1 << (SEQ_W - 1);

  seq_ptr_t                   met_ptr_r      [NUM_STREAMS];
  logic     [      SEQ_W-1:0] met_bar_r      [NUM_STREAMS];
  logic                       met_free_r     [NUM_STREAMS];
  logic     [    COUNT_W-1:0] met_cnt_r      [NUM_STREAMS];
  logic     [NUM_STREAMS-1:0] met_busy_r;
  logic     [            1:0] enq_met_n      [NUM_STREAMS];
  logic     [NUM_STREAMS-1:0] met_chosen;
  logic     [NUM_STREAMS-1:0] met_want;
  logic     [NUM_STREAMS-1:0] met_read;
  logic     [NUM_STREAMS-1:0] met_step;
  logic     [NUM_STREAMS-1:0] met_read_bank  [      PICKS];
  logic     [      PICKS-1:0] read_any;
  logic     [   STREAM_W-1:0] met_pick       [      PICKS];
  logic     [   STREAM_W-1:0] pick_ptr_r     [      PICKS];
  logic     [      PICKS-1:0] choice_valid_r;
  logic     [   STREAM_W-1:0] choice_r       [      PICKS];
  logic     [      PICKS-1:0] rd_valid_r;
  logic     [   STREAM_W-1:0] rd_stream_r    [      PICKS];

  function automatic logic reached(input logic [SEQ_W-1:0] count, input logic [SEQ_W-1:0] barrier);
    logic [SEQ_W-1:0] diff;
    diff = count - barrier;
    return diff < SEQ_W'(HALF_SEQ);
  endfunction

  function automatic logic nonposted(input int s);
    return (s % 4 != int'(CLS_P)) && (s % 4 != 3);
  endfunction

  assign o_met_cnt = met_cnt_r;

  // Meet new TLPs on arrival while the pointer waits at the end of its list
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic lane0;
      logic lane1;
      lane0 = i_enq_valid[0] && i_enq_stream[0] == STREAM_W'(s);
      lane1 = i_enq_valid[1] && i_enq_stream[1] == STREAM_W'(s);
      enq_met_n[s] = 2'd0;
      if (nonposted(s) && met_cnt_r[s] == i_count[s]) begin
        if (lane0 && lane1) begin
          enq_met_n[s] = i_enq_met_ok[0] ? (i_enq_met_ok[1] ? 2'd2 : 2'd1) : 2'd0;
        end else if (lane0) begin
          enq_met_n[s] = 2'(i_enq_met_ok[0]);
        end else if (lane1) begin
          enq_met_n[s] = 2'(i_enq_met_ok[1]);
        end
      end
    end
  end

  // Find pointers that can step, and those that must read the next link. A stream is busy
  // from its choice until its link arrives.
  always_comb begin
    met_chosen = '0;
    for (int j = 0; j < PICKS; j++) begin
      if (choice_valid_r[j]) begin
        met_chosen[choice_r[j]] = 1'b1;
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      met_want[s] = nonposted(s) && (met_cnt_r[s] < i_count[s]) && !met_busy_r[s] &&
          !met_chosen[s] && (met_free_r[s] || reached(i_granted_p[s/4], met_bar_r[s]));
      met_read[s] = met_want[s] && (met_cnt_r[s] + 1'b1 < i_count[s]);
      met_step[s] = met_want[s] && !met_read[s];
    end
  end

  // Choose one read a bank, each round robin among the pointers whose tag is in that bank
  always_comb begin
    for (int j = 0; j < PICKS; j++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        met_read_bank[j][s] = met_read[s] && (met_ptr_r[s].tag[0] == 1'(j));
      end
    end
  end

  for (genvar j = 0; j < PICKS; j++) begin : g_pick
    /* verilator lint_off PINCONNECTEMPTY */
    ins_seq_rr #(
        .N(NUM_STREAMS)
    ) u_pick (
        .i_req (met_read_bank[j]),
        .i_ptr (pick_ptr_r[j]),
        .o_any (read_any[j]),
        .o_two (),
        .o_up  (met_pick[j]),
        .o_down()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Read the links of the chosen pointers
  always_comb begin
    for (int j = 0; j < PICKS; j++) begin
      o_link_re[j]  = choice_valid_r[j];
      o_link_ptr[j] = met_ptr_r[choice_r[j]];
      o_link_stream[j] = choice_r[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      choice_valid_r <= '0;
      rd_valid_r     <= '0;
      for (int j = 0; j < PICKS; j++) begin
        pick_ptr_r[j] <= '0;
      end
    end else begin
      choice_valid_r <= read_any;
      choice_r       <= met_pick;

      // Move the pointers a cycle late, from the registered choice
      for (int j = 0; j < PICKS; j++) begin
        if (choice_valid_r[j]) begin
          pick_ptr_r[j] <= choice_r[j] + 1'b1;
        end
      end
      rd_valid_r  <= choice_valid_r;
      rd_stream_r <= choice_r;
    end
  end

  // Advance every pointer over barriers the granted count has reached
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      met_busy_r <= '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        met_cnt_r[s]  <= '0;
        met_ptr_r[s]  <= '0;
        met_bar_r[s]  <= '0;
        met_free_r[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (nonposted(s)) begin
          logic      [        1:0] enq_n;
          logic                    lane0;
          logic      [COUNT_W-1:0] met_now;
          logic                    hit;
          // The cell count is not used here
          /* verilator lint_off UNUSEDSIGNAL */
          seq_link_t               link;
          /* verilator lint_on UNUSEDSIGNAL */
          lane0 = i_enq_valid[0] && i_enq_stream[0] == STREAM_W'(s);
          enq_n = 2'(lane0) + 2'(i_enq_valid[1] && i_enq_stream[1] == STREAM_W'(s));
          hit   = 1'b0;
          link  = i_link[0];
          for (int j = 0; j < PICKS; j++) begin
            if (rd_valid_r[j] && rd_stream_r[j] == STREAM_W'(s)) begin
              hit  = 1'b1;
              link = i_link[j];
            end
          end

          met_now = met_cnt_r[s] + COUNT_W'(met_step[s] || hit);
          met_cnt_r[s] <= met_now + COUNT_W'(enq_met_n[s]) - COUNT_W'(i_grant[s]);
          if (hit) begin
            met_ptr_r[s]  <= link.ptr;
            met_bar_r[s]  <= link.barrier;
            met_free_r[s] <= link.free;
          end else if (met_now == i_count[s] && enq_n != 2'd0) begin
            // Stop at the first new TLP that was not met on arrival. The load is harmless when
            // all were met, because the pointer then waits at the end of its list. Lane 0's TLP
            // counts as met only if the pointer already waited at the end, not if it reaches
            // the end in this cycle.
            if (!lane0 || (enq_n == 2'd2 && enq_met_n[s] != 2'd0)) begin
              met_ptr_r[s]  <= i_enq_ptr[1];
              met_bar_r[s]  <= i_enq_bar[1];
              met_free_r[s] <= i_enq_free[1];
            end else begin
              met_ptr_r[s]  <= i_enq_ptr[0];
              met_bar_r[s]  <= i_enq_bar[0];
              met_free_r[s] <= i_enq_free[0];
            end
          end
          if (hit) begin
            met_busy_r[s] <= 1'b0;
          end
          if (met_chosen[s]) begin
            met_busy_r[s] <= 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_met_reads_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choice_valid_r[0] && choice_valid_r[1]) |-> (choice_r[0] != choice_r[1]));
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    a_met_within_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) met_cnt_r[s] <= i_count[s]);
  end
`endif

endmodule
