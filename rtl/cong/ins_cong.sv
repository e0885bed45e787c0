// Congestion detection and notices
module ins_cong
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input logic        i_clk,
    input logic        i_rst_n,
    // Only the congestion, flag, notice and role settings and the bridge IDs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mgmt_cfg_t   i_cfg,
    input bridge_cfg_t i_bridge[NUM_PORTS],
    /* verilator lint_on UNUSEDSIGNAL */

    // Queue depths and samples per egress
    input logic         [DEPTH_W-1:0] i_reseq_depth[NUM_PORTS][NUM_VCS],
    input logic         [DEPTH_W-1:0] i_tx_depth   [NUM_PORTS][NUM_VCS],
    input cong_sample_t               i_sample     [NUM_PORTS],

    // Plane backlog and flags
    input  logic [   WAIT_W-1:0] i_waiting  [NUM_PLANES][NUM_PORTS],
    output logic [NUM_PORTS-1:0] o_congested[NUM_PLANES],

    // Notices out and in
    output local_tlp_t                 o_local_tlp      [NUM_PORTS],
    input  logic       [NUM_PORTS-1:0] i_local_tlp_ready,
    input  notice_t                    i_notice,
    output logic       [NUM_PORTS-1:0] o_notice_event
);

  localparam int SUM_W = DEPTH_W + 1;
  localparam int TARGETS = 8;
  localparam int TARGET_W = $clog2(TARGETS);
  localparam int INTERVAL_W = 16;
  localparam int SRC_IDX_W = $clog2(NUM_PORTS);

  // Notice fields
  localparam logic [7:0] VDM_TYPE1_CODE = 8'h7F;
  localparam logic [3:0] NOTICE_FORMAT = 4'h1;
  localparam logic [3:0] NOTICE_DWORDS = 4'd4;
  localparam logic [2:0] FMT_4DW = 3'b001;
  localparam logic [1:0] TYPE_MSG = 2'b10;
  localparam logic [2:0] ROUTE_ID = 3'b010;
  localparam logic [2:0] ROUTE_LOCAL = 3'b100;
  localparam int LEVEL_W = 7;
  localparam int LEVEL_SHIFT = 3;

  typedef struct packed {
    logic [3:0]            format;
    logic [3:0]            egress;
    logic                  vc;
    logic [LEVEL_W-1:0]    level;
    logic [INTERVAL_W-1:0] hold;
  } notice_payload_t;

  typedef struct packed {
    logic [RID_W-1:0] target;
    notice_payload_t  payload;
  } notice_fields_t;

  logic           [     SUM_W-1:0] depth_r         [ NUM_PORTS] [NUM_VCS];
  logic           [   DEPTH_W-1:0] reseq_depth_r   [ NUM_PORTS] [NUM_VCS];
  logic           [   DEPTH_W-1:0] tx_depth_r      [ NUM_PORTS] [NUM_VCS];
  logic           [   NUM_VCS-1:0] queue_hot_r     [ NUM_PORTS];
  logic           [ NUM_PORTS-1:0] flag_r          [NUM_PLANES];

  // Sampling and rate limits
  logic           [ NUM_PORTS-1:0] sample_own;
  cong_sample_t                    sample_r        [ NUM_PORTS];
  logic           [ NUM_PORTS-1:0] candidate;
  logic           [ SRC_IDX_W-1:0] candidate_idx;
  logic                            candidate_valid;
  // The valid bit of the chosen sample is implied by the arbiter
  /* verilator lint_off UNUSEDSIGNAL */
  cong_sample_t                    chosen_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            chosen_valid_r;
  logic           [    PORT_W-1:0] chosen_egress_r;
  logic           [   LEVEL_W-1:0] sample_level    [ NUM_PORTS];
  logic           [   LEVEL_W-1:0] chosen_level_r;
  logic           [   TARGETS-1:0] target_valid_r;
  logic           [     RID_W-1:0] target_rid_r    [   TARGETS];
  logic           [INTERVAL_W-1:0] target_age_r    [   TARGETS];
  logic           [  TARGET_W-1:0] target_next_r;
  logic           [   TARGETS-1:0] target_hit;
  logic                            target_recent;
  logic           [INTERVAL_W-1:0] global_wait_r;
  logic                            send;

  // Notices waiting at each port
  logic           [ NUM_PORTS-1:0] out_valid_r;
  notice_fields_t                  out_r           [ NUM_PORTS];

  // Peer notices
  logic           [INTERVAL_W-1:0] peer_hold_r     [ NUM_PORTS];
  logic           [ NUM_PORTS-1:0] peer_event_r;
  logic           [ NUM_PORTS-1:0] peer_active_r;
  logic                            peer_ours;
  logic                            peer_routed;
  logic           [    PORT_W-1:0] peer_port;
  logic           [           3:0] peer_format;
  logic           [INTERVAL_W-1:0] peer_hold;

  // Register both depths as they arrive, because the output queue sums its own counters on
  // the way out, then add them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          reseq_depth_r[e][v] <= '0;
          tx_depth_r[e][v]    <= '0;
          depth_r[e][v]       <= '0;
        end
      end
    end else begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          reseq_depth_r[e][v] <= i_reseq_depth[e][v];
          tx_depth_r[e][v]    <= i_tx_depth[e][v];
          depth_r[e][v]       <= SUM_W'(reseq_depth_r[e][v]) + SUM_W'(tx_depth_r[e][v]);
        end
      end
    end
  end

  // Mark a queue hot at its threshold and cool once below threshold less hysteresis
  function automatic logic next_state(input logic state, input logic [SUM_W-1:0] level,
                                      input logic [SUM_W-1:0] threshold,
                                      input logic [SUM_W-1:0] hysteresis);
    if (threshold == '0) begin
      return 1'b0;
    end
    if (!state) begin
      return level >= threshold;
    end
    return !((level == '0) || ((SUM_W + 1)'(level) + (SUM_W + 1)'(hysteresis) <
                               (SUM_W + 1)'(threshold)));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        queue_hot_r[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          queue_hot_r[e][v] <= next_state(
              queue_hot_r[e][v],
              depth_r[e][v],
              SUM_W'(i_cfg.cong_threshold),
              SUM_W'(i_cfg.cong_hysteresis)
          );
        end
      end
    end
  end

  // Flag a plane toward an egress from the inputs waiting for it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        flag_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        for (int e = 0; e < NUM_PORTS; e++) begin
          flag_r[k][e] <= next_state(
              flag_r[k][e],
              SUM_W'(i_waiting[k][e]),
              SUM_W'(i_cfg.flag_threshold),
              SUM_W'(i_cfg.flag_hysteresis)
          );
        end
      end
    end
  end

  assign o_congested = flag_r;

  // Match each sample against the bridge IDs
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      sample_own[e] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_sample[e].rid == i_bridge[p].id) begin
          sample_own[e] = 1'b1;
        end
      end
    end
  end

  // Register the requests arriving at each egress, dropping the switch's own TLPs, because
  // a notice to one of its bridges would come back as a peer notice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        sample_r[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        sample_r[e]       <= i_sample[e];
        sample_r[e].valid <= i_sample[e].valid && !sample_own[e];
      end
    end
  end

  // Take one sample a cycle from a hot queue or a port a peer reported
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      candidate[e] = sample_r[e].valid && (int'(sample_r[e].src) < NUM_PORTS) &&
                     (queue_hot_r[e][sample_r[e].vc] || peer_active_r[e]);
    end
  end

  // The index of the grant is used, the one-hot grant is not
  /* verilator lint_off PINCONNECTEMPTY */
  ins_rr_arb #(
      .N(NUM_PORTS)
  ) u_sample_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (candidate),
      .i_advance  (1'b1),
      .o_grant    (),
      .o_grant_idx(candidate_idx),
      .o_valid    (candidate_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Register the chosen sample before the rate checks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chosen_valid_r <= 1'b0;
    end else begin
      chosen_valid_r <= candidate_valid;
    end
  end

  // Report the depth in steps of eight cells, saturating
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      logic [SUM_W-LEVEL_SHIFT-1:0] steps;
      steps = depth_r[e][sample_r[e].vc][SUM_W-1:LEVEL_SHIFT];
      sample_level[e] = (steps > (SUM_W - LEVEL_SHIFT)'({LEVEL_W{1'b1}})) ?
          {LEVEL_W{1'b1}} : LEVEL_W'(steps);
    end
  end

  always_ff @(posedge i_clk) begin
    chosen_r <= sample_r[candidate_idx];
    chosen_egress_r <= PORT_W'(candidate_idx);
    chosen_level_r <= sample_level[candidate_idx];
  end

  // Skip a requester notified within the interval, and keep the global spacing
  always_comb begin
    for (int t = 0; t < TARGETS; t++) begin
      target_hit[t] = target_valid_r[t] && (target_rid_r[t] == chosen_r.rid) &&
                      (target_age_r[t] != '0);
    end
    target_recent = (target_hit != '0);
    send = chosen_valid_r && !target_recent && (global_wait_r == '0) &&
           !out_valid_r[chosen_r.src[SRC_IDX_W-1:0]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_valid_r <= '0;
      target_next_r  <= '0;
      global_wait_r  <= '0;
      for (int t = 0; t < TARGETS; t++) begin
        target_age_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TARGETS; t++) begin
        if (target_age_r[t] != '0) begin
          target_age_r[t] <= target_age_r[t] - 1'b1;
        end
      end
      if (global_wait_r != '0) begin
        global_wait_r <= global_wait_r - 1'b1;
      end
      if (send) begin
        global_wait_r                 <= i_cfg.notice_global_interval;
        target_valid_r[target_next_r] <= 1'b1;
        target_age_r[target_next_r]   <= i_cfg.notice_interval;
        target_next_r                 <= target_next_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      target_rid_r[target_next_r] <= chosen_r.rid;
    end
  end

  // Hold each notice at the port the request came in on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (send && (chosen_r.src == PORT_W'(unsigned'(p)))) begin
          out_valid_r[p] <= 1'b1;
        end else if (i_local_tlp_ready[p]) begin
          out_valid_r[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      out_r[chosen_r.src[SRC_IDX_W-1:0]] <= '{
          target: chosen_r.rid,
          payload: '{
              format: NOTICE_FORMAT,
              egress: 4'(chosen_egress_r),
              vc: chosen_r.vc,
              level: chosen_level_r,
              hold: i_cfg.notice_interval
          }
      };
    end
  end

  // Build the vendor-defined message
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_local
    always_comb begin
      o_local_tlp[p] = '0;
      o_local_tlp[p].valid = out_valid_r[p];
      o_local_tlp[p].cls = CLS_P;
      o_local_tlp[p].dwords = NOTICE_DWORDS;
      o_local_tlp[p].data[31:0] = {FMT_4DW, TYPE_MSG, ROUTE_ID, 24'd0};
      o_local_tlp[p].data[63:32] = {i_bridge[p].id, 8'h00, VDM_TYPE1_CODE};
      o_local_tlp[p].data[95:64] = {out_r[p].target, i_cfg.notice_vendor_id};
      o_local_tlp[p].data[127:96] = out_r[p].payload;
    end
  end

  // Terminate notices routed by ID to a bridge, or locally on an inter-switch port
  assign peer_port   = i_notice.port;
  assign peer_format = i_notice.data[127:124];
  assign peer_hold   = i_notice.data[111:96];

  always_comb begin
    peer_routed = 1'b0;
    if (i_notice.data[31:29] == FMT_4DW && i_notice.data[28:27] == TYPE_MSG) begin
      if (i_notice.data[26:24] == ROUTE_ID) begin
        peer_routed = 1'b1;
      end else if (i_notice.data[26:24] == ROUTE_LOCAL) begin
        peer_routed = i_cfg.role[peer_port] == ROLE_ISW;
      end
    end
  end

  assign peer_ours = i_notice.valid && (int'(peer_port) < NUM_PORTS) && peer_routed &&
                     (i_notice.data[79:64] == i_cfg.notice_vendor_id) &&
                     (peer_format == NOTICE_FORMAT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peer_event_r  <= '0;
      peer_active_r <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        peer_hold_r[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        peer_event_r[p] <= peer_ours && (peer_port == PORT_W'(unsigned'(p)));
        if (peer_ours && (peer_port == PORT_W'(unsigned'(p)))) begin
          peer_hold_r[p]   <= peer_hold;
          peer_active_r[p] <= (peer_hold != '0);
        end else if (peer_hold_r[p] != '0) begin
          peer_hold_r[p]   <= peer_hold_r[p] - 1'b1;
          peer_active_r[p] <= (peer_hold_r[p] != INTERVAL_W'(1));
        end
      end
    end
  end

  assign o_notice_event = peer_event_r;

`ifndef SYNTHESIS
  a_choice_is_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    candidate_valid |-> candidate[candidate_idx]);
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_checks
    a_notice_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_local_tlp[p].valid && !i_local_tlp_ready[p] |=> o_local_tlp[p].valid);
  end
`endif

endmodule
