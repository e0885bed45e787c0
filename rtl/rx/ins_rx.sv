// Port receive
module ins_rx
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [PORT_W-1:0] i_port_id,

    // Link receive beat
    input logic                              i_rx_valid,
    input logic [  BEAT_W-1:0]               i_rx_data,
    input logic [NUM_SEGS-1:0]               i_rx_sop,
    input logic [NUM_SEGS-1:0]               i_rx_eop,
    input logic [NUM_SEGS-1:0][DW_IDX_W-1:0] i_rx_eop_dw,
    input logic                              i_link_up,

    // Credits advertised to the link partner
    output logic [ HDR_CRED_W-1:0] o_rx_fc_ph  [NUM_VCS],
    output logic [DATA_CRED_W-1:0] o_rx_fc_pd  [NUM_VCS],
    output logic [ HDR_CRED_W-1:0] o_rx_fc_nph [NUM_VCS],
    output logic [DATA_CRED_W-1:0] o_rx_fc_npd [NUM_VCS],
    output logic [ HDR_CRED_W-1:0] o_rx_fc_cplh[NUM_VCS],
    output logic [DATA_CRED_W-1:0] o_rx_fc_cpld[NUM_VCS],
    output logic                   o_fc_hold,

    // Routing state from ins_cfg and ins_mgmt
    input bridge_cfg_t                 i_bridge  [NUM_PORTS],
    // Only the roles, the upstream port and the TC map are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input mgmt_cfg_t                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [NUM_PORTS-1:0] i_ports_up,

    // Cells and descriptors to ins_ibuf
    output rx_cell_t    o_cell      [CELLS_PER_BEAT],
    output rx_desc_t    o_desc      [      NUM_SEGS],
    input  credit_ret_t i_credit_ret[       NUM_VCS][NUM_CLASSES],

    // Profiler, errors and statistics
    output prof_t   o_prof[NUM_SEGS],
    output rx_err_t o_err [NUM_SEGS],
    output stat_t   o_stat,

    // PME_Turn_Off broadcast from the root complex, for PME_TO_Ack gathering
    output logic                 o_pme_turn_off,
    output logic [NUM_PORTS-1:0] o_pme_turn_off_mask
);

  localparam int NUM_ENDS = NUM_SEGS + 1;
  localparam int QUEUE_DEPTH = 3;
  localparam int INJECT_BEATS = 2;
  localparam logic [31:0] DEASSERT_DW0 = 32'h3400_0000;
  localparam logic [7:0] CODE_DEASSERT_INTA = 8'h24;
  localparam logic [7:0] CODE_PME_TURN_OFF = 8'h19;
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int GROUP = NUM_BUCKETS / NUM_PORTS;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam logic [PORT_W-1:0] PORT_MASK = PORT_W'(NUM_PORTS - 1);
  localparam logic [BUCKET_W-1:0] GROUP_MASK = BUCKET_W'(GROUP - 1);

  // Where the route of an ending TLP comes from
  typedef enum logic [1:0] {
    SRC_OPEN  = 2'd0,
    SRC_LANE0 = 2'd1,
    SRC_LANE1 = 2'd2
  } info_src_e;

  // Framing result of one beat, carried beside its data
  typedef struct packed {
    logic                              beat;
    logic                              inject;
    logic                              close;
    logic                              hold;
    logic [NUM_SEGS-1:0]               start;
    logic [NUM_SEGS-1:0]               overflow;
    logic [CELLS_PER_BEAT-1:0]         cell_wr;
    logic [CELLS_PER_BEAT-1:0]         cell_first;
    logic [CELLS_PER_BEAT-1:0]         cell_last;
    logic [NUM_ENDS-1:0]               end_valid;
    logic [NUM_ENDS-1:0]               end_bad;
    logic [NUM_ENDS-1:0][1:0]          end_src;
    logic [NUM_ENDS-1:0][TLP_DW_W-1:0] end_dwords;
    logic [1:0]                        open_src;
  } beat_ctl_t;

  // Ends of one beat, kept for the route stage
  typedef struct packed {
    logic                              beat;
    logic                              inject;
    logic [NUM_SEGS-1:0]               overflow;
    logic [NUM_ENDS-1:0]               end_valid;
    logic [NUM_ENDS-1:0]               end_bad;
    logic [NUM_ENDS-1:0][1:0]          end_src;
    logic [NUM_ENDS-1:0][TLP_DW_W-1:0] end_dwords;
    logic [1:0]                        open_src;
  } end_ctl_t;

  // Route and header of one TLP. Fields that the header holds are read from it where they
  // are needed, so no copy of them is kept.
  typedef struct packed {
    route_action_e     action;
    err_kind_e         route_err;
    logic [PORT_W-1:0] egress;
    logic              hdr_bad;
    logic              overflow;
    logic [HDR_W-1:0]  hdr;
  } tlp_info_t;

  // Descriptor queue entry
  typedef struct packed {
    route_action_e       action;
    logic [PORT_W-1:0]   egress;
    logic [TLP_DW_W-1:0] dwords;
    logic [GROUP_W-1:0]  bucket;
    logic                inject;
    err_kind_e           err;
    logic [HDR_W-1:0]    hdr;
  } queue_entry_t;


  // Copy the settings every cycle. They change rarely, and the copy takes the routing
  // inputs off the first pipeline stage. They are not reset, so a TLP in the first cycle
  // after reset already sees the real settings.
  logic [   PORT_W-1:0] own_port_r;
  logic [   PORT_W-1:0] up_port_r;
  logic                 is_up_port_r;
  logic                 own_is_isw_r;
  logic [          2:0] mps_r;
  logic [  NUM_TCS-1:0] tc_vc_r;
  logic [NUM_PORTS-1:0] mem_en_r;
  logic [NUM_PORTS-1:0] bus_master_en_r;
  logic [NUM_PORTS-1:0] ports_up_r;
  logic [NUM_PORTS-1:0] ports_up_prev_r;

  always_ff @(posedge i_clk) begin
    own_port_r   <= i_port_id;
    up_port_r    <= i_cfg.upstream_port;
    is_up_port_r <= (i_port_id == i_cfg.upstream_port);
    own_is_isw_r <= (i_cfg.role[i_port_id] == ROLE_ISW);
    mps_r        <= i_bridge[i_port_id[IDX_W-1:0]].mps;
    tc_vc_r      <= i_cfg.tc_vc;
    for (int p = 0; p < NUM_PORTS; p++) begin
      mem_en_r[p]        <= i_bridge[p].mem_en;
      bus_master_en_r[p] <= i_bridge[p].bus_master_en;
    end
  end

  // Input register
  logic                              s0_valid_r;
  logic                              s0_inject_r;
  logic                              s0_link_r;
  logic [  BEAT_W-1:0]               s0_data_r;
  logic [NUM_SEGS-1:0]               s0_sop_r;
  logic [NUM_SEGS-1:0]               s0_eop_r;
  logic [NUM_SEGS-1:0][DW_IDX_W-1:0] s0_eop_dw_r;

  // Deassert every INTx pin behind the last TLP of a downstream link that went down. Two
  // beats of two messages follow the cycle that closes an open TLP, so they can't be cut,
  // and they take no credit, because the credit unit charged them at the fall.
  logic [         1:0]               inject_left_r;
  logic                              link_fall;
  logic                              inject_beat;
  logic [  BEAT_W-1:0]               inject_data;

  assign link_fall   = s0_link_r && !i_link_up;
  assign inject_beat = (inject_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_left_r <= '0;
    end else if (link_fall && !is_up_port_r) begin
      inject_left_r <= 2'(INJECT_BEATS);
    end else if (inject_beat) begin
      inject_left_r <= inject_left_r - 1'b1;
    end
  end

  // Build the headers in the first cell of each segment
  always_comb begin
    inject_data = i_rx_data;
    for (int s = 0; s < NUM_SEGS; s++) begin
      logic [7:0] code;
      code = CODE_DEASSERT_INTA + 8'((INJECT_BEATS - int'(inject_left_r)) * NUM_SEGS + s);
      inject_data[SEG_W*s+:CELL_W] = {
        192'h0, i_bridge[i_port_id[IDX_W-1:0]].id, 8'h00, code, DEASSERT_DW0
      };
    end
  end

  // Take a beat, or a Deassert_INTx beat while the link is down
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r  <= 1'b0;
      s0_inject_r <= 1'b0;
      s0_link_r   <= 1'b0;
    end else begin
      s0_valid_r  <= (i_rx_valid && i_link_up) || inject_beat;
      s0_inject_r <= inject_beat;
      s0_link_r   <= i_link_up;
    end
  end

  always_ff @(posedge i_clk) begin
    if (inject_beat) begin
      s0_data_r   <= inject_data;
      s0_sop_r    <= '1;
      s0_eop_r    <= '1;
      s0_eop_dw_r <= {NUM_SEGS{DW_IDX_W'(3)}};
    end else begin
      s0_data_r   <= i_rx_data;
      s0_sop_r    <= i_rx_sop;
      s0_eop_r    <= i_rx_eop;
      s0_eop_dw_r <= i_rx_eop_dw;
    end
  end

  // Header lanes
  tlp_class_e                lane_cls         [NUM_SEGS];
  logic       [    VC_W-1:0] lane_vc          [NUM_SEGS];
  logic       [         8:0] lane_data_credits[NUM_SEGS];
  logic       [NCELLS_W-1:0] lane_allowance   [NUM_SEGS];
  tlp_info_t                 lane_info        [NUM_SEGS];
  logic       [NUM_SEGS-1:0] lane_rewrite;

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_lane
    ins_rx_lane #(
        .NUM_PORTS(NUM_PORTS)
    ) u_lane (
        .i_clk          (i_clk),
        .i_port_id      (own_port_r),
        .i_hdr          (s0_data_r[SEG_W*s+:HDR_W]),
        .i_bridge       (i_bridge),
        .i_up_port      (up_port_r),
        .i_is_up_port   (is_up_port_r),
        .i_own_is_isw   (own_is_isw_r),
        .i_mps          (mps_r),
        .i_tc_vc        (tc_vc_r),
        .i_up_pri_bus   (i_bridge[i_cfg.upstream_port[IDX_W-1:0]].pri_bus),
        .i_mem_en       (mem_en_r),
        .i_bus_master_en(bus_master_en_r),
        .i_ports_up     (ports_up_r),
        .o_cls          (lane_cls[s]),
        .o_vc           (lane_vc[s]),
        .o_data_credits (lane_data_credits[s]),
        .o_allowance    (lane_allowance[s]),
        .o_rewrite      (lane_rewrite[s]),
        .o_action       (lane_info[s].action),
        .o_route_err    (lane_info[s].route_err),
        .o_egress       (lane_info[s].egress),
        .o_hdr_bad_q    (lane_info[s].hdr_bad),
        .o_hdr_q        (lane_info[s].hdr)
    );
  end

  // Credits
  logic       [ HDR_CRED_W-1:0] free_hdr     [ NUM_VCS] [NUM_CLASSES];
  logic       [DATA_CRED_W-1:0] free_data    [ NUM_VCS] [NUM_CLASSES];
  logic       [   NUM_SEGS-1:0] charge_valid;
  logic       [   NUM_SEGS-1:0] overflow;
  logic       [   NUM_SEGS-1:0] drop_valid;
  logic       [       VC_W-1:0] drop_vc      [NUM_SEGS];
  tlp_class_e                   drop_cls     [NUM_SEGS];
  logic       [            8:0] drop_data    [NUM_SEGS];

  ins_rx_credit u_credit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_up     (i_link_up),
      .i_mps         (mps_r),
      .i_inject      (link_fall && !is_up_port_r),
      .i_inject_vc   (tc_vc_r[0]),
      .i_inject_busy (inject_beat || s0_inject_r),
      .i_charge_valid(charge_valid),
      .i_charge_vc   (lane_vc),
      .i_charge_cls  (lane_cls),
      .i_charge_data (lane_data_credits),
      .i_drop_valid  (drop_valid),
      .i_drop_vc     (drop_vc),
      .i_drop_cls    (drop_cls),
      .i_drop_data   (drop_data),
      .i_credit_ret  (i_credit_ret),
      .o_free_hdr    (free_hdr),
      .o_free_data   (free_data),
      .o_rx_fc_ph    (o_rx_fc_ph),
      .o_rx_fc_pd    (o_rx_fc_pd),
      .o_rx_fc_nph   (o_rx_fc_nph),
      .o_rx_fc_npd   (o_rx_fc_npd),
      .o_rx_fc_cplh  (o_rx_fc_cplh),
      .o_rx_fc_cpld  (o_rx_fc_cpld),
      .o_fc_hold     (o_fc_hold)
  );

  function automatic logic [1:0] class_index(input tlp_class_e cls);
    return (cls == CLS_CPL) ? 2'd2 : ((cls == CLS_NP) ? 2'd1 : 2'd0);
  endfunction

  // Check both starts against the credits free, the second after the first
  assign charge_valid = (s0_valid_r && !s0_inject_r) ? s0_sop_r : '0;

  always_comb begin
    logic signed [ HDR_CRED_W:0] left_hdr;
    logic signed [DATA_CRED_W:0] left_data;
    for (int s = 0; s < NUM_SEGS; s++) begin
      left_hdr  = (HDR_CRED_W + 1)'($signed(free_hdr[lane_vc[s]][class_index(lane_cls[s])]));
      left_data = (DATA_CRED_W + 1)'($signed(free_data[lane_vc[s]][class_index(lane_cls[s])]));
      for (int e = 0; e < s; e++) begin
        if (charge_valid[e] && lane_vc[e] == lane_vc[s] && lane_cls[e] == lane_cls[s]) begin
          left_hdr  = left_hdr - 9'sd1;
          left_data = left_data - $signed({4'b0, lane_data_credits[e]});
        end
      end
      overflow[s] = !s0_inject_r &&
          ((left_hdr < 1) || (left_data < $signed({4'b0, lane_data_credits[s]})));
    end
  end

  // Framing state
  logic                     open_r;
  logic                     discard_r;
  logic      [NCELLS_W-1:0] cells_r;
  logic      [NCELLS_W-1:0] allow_r;
  logic                     open_nxt;
  logic                     discard_nxt;
  logic      [NCELLS_W-1:0] cells_nxt;
  logic      [TLP_DW_W-1:0] dwords_nxt;
  logic      [NCELLS_W-1:0] allow_nxt;
  beat_ctl_t                ctl_nxt;

  // Frame both segments in order
  always_comb begin
    info_src_e                src;
    logic      [         1:0] seg_cells;
    logic      [         4:0] seg_dwords;
    logic      [NCELLS_W-1:0] room;

    seg_cells   = '0;
    seg_dwords  = '0;
    room        = '0;
    open_nxt    = open_r;
    discard_nxt = discard_r;
    cells_nxt   = cells_r;
    dwords_nxt  = '0;
    allow_nxt   = allow_r;
    ctl_nxt     = '0;
    src         = SRC_OPEN;

    if (s0_valid_r) begin
      ctl_nxt.beat     = 1'b1;
      ctl_nxt.inject   = s0_inject_r;
      ctl_nxt.overflow = overflow;
      for (int s = 0; s < NUM_SEGS; s++) begin
        seg_cells  = (!s0_eop_r[s] || s0_eop_dw_r[s][3]) ? 2'd2 : 2'd1;
        seg_dwords = s0_eop_r[s] ? 5'(s0_eop_dw_r[s]) + 5'd1 : 5'd16;

        // Start a TLP, closing one that lost its end
        if (s0_sop_r[s]) begin
          if (open_nxt && !discard_nxt) begin
            if (s == 0) begin
              ctl_nxt.close = 1'b1;
            end else begin
              ctl_nxt.cell_last[1] = 1'b1;
            end
            ctl_nxt.end_valid[s]  = 1'b1;
            ctl_nxt.end_bad[s]    = 1'b1;
            ctl_nxt.end_src[s]    = src;
            ctl_nxt.end_dwords[s] = {cells_nxt, 3'b000};
          end
          src              = (s == 0) ? SRC_LANE0 : SRC_LANE1;
          ctl_nxt.start[s] = 1'b1;
          open_nxt         = 1'b1;
          discard_nxt      = 1'b0;
          cells_nxt        = '0;
          allow_nxt        = overflow[s] ? NCELLS_W'(1) : lane_allowance[s];
        end

        // Write or discard the segment's cells
        if (open_nxt) begin
          room = allow_nxt - cells_nxt;
          if (discard_nxt) begin
            if (s0_eop_r[s]) begin
              open_nxt    = 1'b0;
              discard_nxt = 1'b0;
            end
          end else if (NCELLS_W'(seg_cells) > room) begin
            ctl_nxt.cell_wr[2*s]    = 1'b1;
            ctl_nxt.cell_first[2*s] = (cells_nxt == '0);
            ctl_nxt.cell_last[2*s]  = 1'b1;
            cells_nxt               = cells_nxt + 1'b1;
            ctl_nxt.end_valid[s+1]  = 1'b1;
            ctl_nxt.end_bad[s+1]    = 1'b1;
            ctl_nxt.end_src[s+1]    = src;
            ctl_nxt.end_dwords[s+1] = {cells_nxt, 3'b000};
            open_nxt                = !s0_eop_r[s];
            discard_nxt             = !s0_eop_r[s];
          end else begin
            ctl_nxt.cell_wr[2*s]    = 1'b1;
            ctl_nxt.cell_wr[2*s+1]  = (seg_cells == 2'd2);
            ctl_nxt.cell_first[2*s] = (cells_nxt == '0);
            // Every earlier segment of an open TLP was full, so its dwords follow from its cells
            dwords_nxt              = {cells_nxt, 3'b000} + TLP_DW_W'(seg_dwords);
            cells_nxt               = cells_nxt + NCELLS_W'(seg_cells);
            if (s0_eop_r[s]) begin
              ctl_nxt.cell_last[2*s+int'(seg_cells)-1] = 1'b1;
              ctl_nxt.end_valid[s+1]                   = 1'b1;
              ctl_nxt.end_bad[s+1]                     = 1'b0;
              ctl_nxt.end_src[s+1]                     = src;
              ctl_nxt.end_dwords[s+1]                  = dwords_nxt;
              open_nxt                                 = 1'b0;
            end else if (cells_nxt == allow_nxt) begin
              // Cut at the allowance, since a legal TLP would have ended here
              ctl_nxt.cell_last[2*s+1] = 1'b1;
              ctl_nxt.end_valid[s+1]   = 1'b1;
              ctl_nxt.end_bad[s+1]     = 1'b1;
              ctl_nxt.end_src[s+1]     = src;
              ctl_nxt.end_dwords[s+1]  = {cells_nxt, 3'b000};
              discard_nxt              = 1'b1;
            end
          end
        end
      end
      ctl_nxt.hold     = open_nxt && !discard_nxt;
      ctl_nxt.open_src = ctl_nxt.start[1] ? SRC_LANE1 : (ctl_nxt.start[0] ? SRC_LANE0 : SRC_OPEN);
    end else if (!s0_link_r) begin
      // Close a TLP cut off by the link going down
      if (open_r && !discard_r) begin
        ctl_nxt.close         = 1'b1;
        ctl_nxt.end_valid[0]  = 1'b1;
        ctl_nxt.end_bad[0]    = 1'b1;
        ctl_nxt.end_src[0]    = SRC_OPEN;
        ctl_nxt.end_dwords[0] = {cells_r, 3'b000};
      end
      open_nxt    = 1'b0;
      discard_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= 1'b0;
      discard_r <= 1'b0;
      cells_r   <= '0;
      allow_r   <= '0;
    end else begin
      open_r    <= open_nxt;
      discard_r <= discard_nxt;
      cells_r   <= cells_nxt;
      allow_r   <= allow_nxt;
    end
  end

  // Beat pipeline alongside the routing stages
  beat_ctl_t              s1_ctl_r;
  end_ctl_t               s2_ctl_r;
  logic      [BEAT_W-1:0] s1_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_ctl_r <= '0;
      s2_ctl_r <= '0;
    end else begin
      s1_ctl_r <= ctl_nxt;
      s2_ctl_r <= '{
          beat: s1_ctl_r.beat,
          inject: s1_ctl_r.inject,
          overflow: s1_ctl_r.overflow,
          end_valid: s1_ctl_r.end_valid,
          end_bad: s1_ctl_r.end_bad,
          end_src: s1_ctl_r.end_src,
          end_dwords: s1_ctl_r.end_dwords,
          open_src: s1_ctl_r.open_src
      };
    end
  end

  always_ff @(posedge i_clk) begin
    s1_data_r <= s0_data_r;
  end

  // Bucket of a TLP
  function automatic logic [BUCKET_W-1:0] bucket_of(input logic [PORT_W-1:0] egress,
                                                    input logic [PORT_W-1:0] ingress,
                                                    input logic ido, input logic [RID_W-1:0] rid);
    logic [  PORT_W-1:0] distance;
    logic [BUCKET_W-1:0] base;
    logic [BUCKET_W-1:0] offset;
    distance = egress - ingress - 1'b1;
    base     = BUCKET_W'(distance & PORT_MASK);
    offset   = ido ? ((base + BUCKET_W'(rid_hash(rid))) & GROUP_MASK) : base;
    return (BUCKET_W'(ingress) << $clog2(GROUP)) + offset;
  endfunction

  // Expected dwords of a TLP: header, payload and digest
  function automatic logic [10:0] dwords_of(input logic four_dw, input logic has_data,
                                            input logic digest, input logic [9:0] length);
    logic [10:0] length_dw;
    length_dw = (length == '0) ? 11'd1024 : {1'b0, length};
    return (four_dw ? 11'd4 : 11'd3) + (has_data ? length_dw : 11'd0) + 11'(digest);
  endfunction

  // Class of a TLP from Fmt bit 1 and Type
  function automatic tlp_class_e class_of(input logic has_data, input logic [4:0] tlp_type);
    if (tlp_type[4:1] == 4'b0101) begin
      return CLS_CPL;
    end else if ((tlp_type[4:3] == 2'b10) || ((tlp_type == '0) && has_data)) begin
      return CLS_P;
    end
    return CLS_NP;
  endfunction

  // Data credits charged for a TLP, from Fmt bit 1 and Length
  function automatic logic [8:0] data_credits_of(input logic has_data, input logic [9:0] length);
    logic [10:0] length_dw;
    length_dw = (length == '0) ? 11'd1024 : {1'b0, length};
    return has_data ? 9'((length_dw + 11'd3) >> 2) : 9'd0;
  endfunction

  // Final stage: resolve each ending TLP
  tlp_info_t                    open_info_r;
  tlp_info_t                    end_info     [NUM_ENDS];
  queue_entry_t                 end_entry    [NUM_ENDS];
  logic         [MAX_PORTS-1:0] bcast_mask;
  logic         [MAX_PORTS-1:0] bcast_mask_prev;

  assign lane_info[0].overflow = s2_ctl_r.overflow[0];
  assign lane_info[1].overflow = s2_ctl_r.overflow[1];

  // Broadcast to the downstream ports whose link is up, or drop when none is
  always_comb begin
    bcast_mask = '0;
    bcast_mask[NUM_PORTS-1:0] = ports_up_r & ~(NUM_PORTS'(1) << up_port_r[IDX_W-1:0]);
    bcast_mask_prev = '0;
    bcast_mask_prev[NUM_PORTS-1:0] = ports_up_prev_r & ~(NUM_PORTS'(1) << up_port_r[IDX_W-1:0]);
  end

  // Copy the link states every cycle, and keep last cycle's copy. A broadcast that waited a
  // cycle in the third place takes its mask from the older copy, the one that decided it.
  always_ff @(posedge i_clk) begin
    ports_up_r      <= i_ports_up;
    ports_up_prev_r <= ports_up_r;
  end

  always_comb begin
    for (int k = 0; k < NUM_ENDS; k++) begin
      route_action_e               action;
      err_kind_e                   err;
      logic          [       10:0] expected_dwords;
      logic          [GROUP_W-1:0] fwd_bucket;
      logic          [GROUP_W-1:0] own_bucket;
      case (info_src_e'(s2_ctl_r.end_src[k]))
        SRC_OPEN:  end_info[k] = open_info_r;
        SRC_LANE0: end_info[k] = lane_info[0];
        SRC_LANE1: end_info[k] = lane_info[1];
        default:   end_info[k] = open_info_r;
      endcase
      expected_dwords = dwords_of(end_info[k].hdr[29], end_info[k].hdr[30], end_info[k].hdr[15],
                                  end_info[k].hdr[9:0]);

      if (s2_ctl_r.inject) begin
        // Drop a Deassert_INTx without an error when the upstream link is down
        action = (end_info[k].action == ACT_FWD) ? ACT_FWD : ACT_DROP;
        err    = ERR_NONE;
      end else if (end_info[k].hdr_bad) begin
        action = ACT_DROP;
        err    = ERR_MALFORMED;
      end else if (end_info[k].overflow) begin
        action = ACT_DROP;
        err    = ERR_OVERFLOW;
      end else if (s2_ctl_r.end_bad[k] || ({4'b0, s2_ctl_r.end_dwords[k]} != expected_dwords)) begin
        action = ACT_DROP;
        err    = ERR_MALFORMED;
      end else if (end_info[k].action == ACT_BCAST && bcast_mask == '0) begin
        action = ACT_DROP;
        err    = end_info[k].route_err;
      end else begin
        action = end_info[k].action;
        err    = end_info[k].route_err;
      end

      end_entry[k].action = action;
      end_entry[k].egress = (action == ACT_FWD) ? end_info[k].egress : i_port_id;
      end_entry[k].dwords = s2_ctl_r.end_dwords[k];

      // Form both buckets ahead of the action, which settles late
      fwd_bucket = GROUP_W
          '(bucket_of(end_info[k].egress, i_port_id, end_info[k].hdr[18], end_info[k].hdr[63:48]));
      own_bucket =
          GROUP_W'(bucket_of(i_port_id, i_port_id, end_info[k].hdr[18], end_info[k].hdr[63:48]));
      end_entry[k].bucket = (action == ACT_FWD) ? fwd_bucket : own_bucket;
      end_entry[k].inject = s2_ctl_r.inject;
      end_entry[k].err = err;
      end_entry[k].hdr = end_info[k].hdr;
    end
  end

  // Keep the route of a TLP that is still open
  always_ff @(posedge i_clk) begin
    if (s2_ctl_r.beat) begin
      case (info_src_e'(s2_ctl_r.open_src))
        SRC_OPEN:  open_info_r <= open_info_r;
        SRC_LANE0: open_info_r <= lane_info[0];
        SRC_LANE1: open_info_r <= lane_info[1];
        default:   open_info_r <= open_info_r;
      endcase
    end
  end

  // Pack cells, at most four and two ends a cycle. Cells leave a cycle ahead of the route,
  // because only the Type 1 to Type 0 rewrite changes them.
  ins_rx_pack u_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat      (s1_ctl_r.beat),
      .i_close     (s1_ctl_r.close),
      .i_hold      (s1_ctl_r.hold),
      .i_start     (s1_ctl_r.start),
      .i_rewrite   (lane_rewrite),
      .i_cell_wr   (s1_ctl_r.cell_wr),
      .i_cell_first(s1_ctl_r.cell_first),
      .i_cell_last (s1_ctl_r.cell_last),
      .i_data      (s1_data_r),
      .o_cell      (o_cell)
  );

  // Descriptor queue, up to three in and two out a cycle. Every entry in the first two
  // places is presented and leaves in the same cycle, and any window of k cycles ends at
  // most 2k + 1 TLPs, so three places are enough.
  queue_entry_t                   queue_r   [QUEUE_DEPTH];
  queue_entry_t                   queue_nxt [QUEUE_DEPTH];
  logic         [QUEUE_CNT_W-1:0] count_r;
  logic         [QUEUE_CNT_W-1:0] count_nxt;
  logic         [            1:0] pop_count;
  logic         [QUEUE_CNT_W-1:0] kept;
  logic         [  QUEUE_CNT_W:0] fill;

  always_comb begin
    pop_count = (count_r >= QUEUE_CNT_W'(2)) ? 2'd2 : 2'(count_r);
    kept      = count_r - QUEUE_CNT_W'(pop_count);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      case (pop_count)
        2'd1:    queue_nxt[i] = queue_r[(i+1 < QUEUE_DEPTH) ? i + 1 : i];
        2'd2:    queue_nxt[i] = queue_r[(i+2 < QUEUE_DEPTH) ? i + 2 : i];
        default: queue_nxt[i] = queue_r[i];
      endcase
    end
    fill = {1'b0, kept};
    for (int k = 0; k < NUM_ENDS; k++) begin
      if (s2_ctl_r.end_valid[k]) begin
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          if ((QUEUE_CNT_W + 1)'(unsigned'(i)) == fill) begin
            queue_nxt[i] = end_entry[k];
          end
        end
        fill = fill + 1'b1;
      end
    end
    count_nxt = QUEUE_CNT_W'(fill);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_r[i] <= queue_nxt[i];
    end
  end

  // Output registers of the first two places. They are loaded from the next queue state,
  // so the descriptors, errors, samples and statistics leave from flops without a cycle of
  // their own, and the header decode stays ahead of them.
  logic       [   NUM_SEGS-1:0] present_r;
  logic       [   NUM_SEGS-1:0] err_valid_r;
  logic       [   NUM_SEGS-1:0] prof_valid_r;
  logic       [  MAX_PORTS-1:0] dest_mask_r   [NUM_SEGS];
  tlp_class_e                   cls_r         [NUM_SEGS];
  logic       [       VC_W-1:0] vc_r          [NUM_SEGS];
  logic       [   NCELLS_W-1:0] ncells_r      [NUM_SEGS];
  logic       [TLP_DCRED_W-1:0] data_credits_r[NUM_SEGS];
  stat_t                        stat_nxt;
  stat_t                        stat_r;

  // Count the TLPs that will be presented, leaving out the Deassert_INTx messages
  always_comb begin
    stat_nxt = '0;
    for (int l = 0; l < NUM_SEGS; l++) begin
      if ((count_nxt > QUEUE_CNT_W'(l)) && !queue_nxt[l].inject) begin
        stat_nxt.tlps   = stat_nxt.tlps + 1'b1;
        stat_nxt.dwords = stat_nxt.dwords + 8'(queue_nxt[l].dwords);
        stat_nxt.drops  = stat_nxt.drops + 2'(queue_nxt[l].action == ACT_DROP);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r    <= '0;
      err_valid_r  <= '0;
      prof_valid_r <= '0;
      stat_r       <= '0;
    end else begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        present_r[l]    <= (count_nxt > QUEUE_CNT_W'(l));
        err_valid_r[l]  <= (count_nxt > QUEUE_CNT_W'(l)) && (queue_nxt[l].err != ERR_NONE);
        prof_valid_r[l] <= (count_nxt > QUEUE_CNT_W'(l)) && (queue_nxt[l].action == ACT_FWD);
      end
      stat_r <= stat_nxt;
    end
  end

  // Decode the header fields of the next two descriptors. A broadcast that ends this cycle
  // takes the mask of this cycle's link states, one kept from the last cycle the older mask.
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_SEGS; l++) begin
      if (queue_nxt[l].action != ACT_BCAST) begin
        dest_mask_r[l] <= '0;
      end else if (QUEUE_CNT_W'(unsigned'(l)) < kept) begin
        dest_mask_r[l] <= bcast_mask_prev;
      end else begin
        dest_mask_r[l] <= bcast_mask;
      end
      cls_r[l] <= class_of(queue_nxt[l].hdr[30], queue_nxt[l].hdr[28:24]);
      vc_r[l] <= tc_vc_r[queue_nxt[l].hdr[22:20]];
      ncells_r[l] <= NCELLS_W'((queue_nxt[l].dwords + TLP_DW_W'(7)) >> 3);
      data_credits_r[l] <= TLP_DCRED_W'(data_credits_of(
          queue_nxt[l].hdr[30], queue_nxt[l].hdr[9:0]
      ));
    end
  end

  // Report a PME_Turn_Off broadcast in the cycle its descriptor is presented, with the mask
  // that its copies take. Two in one cycle give one pulse with the union of their masks.
  logic                 pme_turn_off_nxt;
  logic [NUM_PORTS-1:0] pme_turn_off_mask_nxt;
  logic                 pme_turn_off_r;
  logic [NUM_PORTS-1:0] pme_turn_off_mask_r;

  always_comb begin
    pme_turn_off_nxt      = 1'b0;
    pme_turn_off_mask_nxt = '0;
    for (int l = 0; l < NUM_SEGS; l++) begin
      if ((count_nxt > QUEUE_CNT_W'(l)) && (queue_nxt[l].action == ACT_BCAST) &&
          (queue_nxt[l].hdr[39:32] == CODE_PME_TURN_OFF)) begin
        pme_turn_off_nxt = 1'b1;
        if (QUEUE_CNT_W'(unsigned'(l)) < kept) begin
          pme_turn_off_mask_nxt = pme_turn_off_mask_nxt | bcast_mask_prev[NUM_PORTS-1:0];
        end else begin
          pme_turn_off_mask_nxt = pme_turn_off_mask_nxt | bcast_mask[NUM_PORTS-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pme_turn_off_r <= 1'b0;
    end else begin
      pme_turn_off_r <= pme_turn_off_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pme_turn_off_mask_r <= pme_turn_off_mask_nxt;
  end

  assign o_pme_turn_off      = pme_turn_off_r;
  assign o_pme_turn_off_mask = pme_turn_off_mask_r;

  // Present the first two entries with their errors, samples and drop returns
  for (genvar l = 0; l < NUM_SEGS; l++) begin : g_out
    always_comb begin
      o_desc[l].valid        = present_r[l];
      o_desc[l].action       = queue_r[l].action;
      o_desc[l].egress       = queue_r[l].egress;
      o_desc[l].dest_mask    = dest_mask_r[l];
      o_desc[l].vc           = vc_r[l];
      o_desc[l].cls          = cls_r[l];
      o_desc[l].ro           = queue_r[l].hdr[13];
      o_desc[l].ido          = queue_r[l].hdr[18];
      o_desc[l].rid          = queue_r[l].hdr[63:48];
      o_desc[l].bucket       = (BUCKET_W'(i_port_id) << GROUP_W) | BUCKET_W'(queue_r[l].bucket);
      o_desc[l].ncells       = ncells_r[l];
      o_desc[l].dwords       = queue_r[l].dwords;
      o_desc[l].data_credits = data_credits_r[l];
      o_err[l].valid         = err_valid_r[l];
      o_err[l].kind          = queue_r[l].err;
      o_err[l].hdr           = queue_r[l].hdr;
      o_prof[l].valid        = prof_valid_r[l];
      o_prof[l].bucket       = o_desc[l].bucket;
      o_prof[l].bytes        = {queue_r[l].dwords, 2'b00};
    end

    // Return the credits of a dropped TLP. The data credits are read from the header again,
    // because the descriptor field keeps only five bits.
    assign drop_valid[l] = present_r[l] && (queue_r[l].action == ACT_DROP);
    assign drop_vc[l]    = vc_r[l];
    assign drop_cls[l]   = cls_r[l];
    assign drop_data[l]  = data_credits_of(queue_r[l].hdr[30], queue_r[l].hdr[9:0]);
  end

  assign o_stat = stat_r;

`ifndef SYNTHESIS
  // The descriptor queue never overflows
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill <= (QUEUE_CNT_W + 1)'(QUEUE_DEPTH));

  // The link stays down while the Deassert_INTx beats are made
  a_inject_link_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inject_beat |-> !i_link_up);

  // No TLP is written past the largest TLP
  a_cells_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cells_r <= 4'd9);

  // The output valid bits follow the queue count
  a_present_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      present_r == {(count_r > QUEUE_CNT_W'(1)), (count_r > QUEUE_CNT_W'(0))});

  // A PME_Turn_Off is reported with the broadcast that carries it
  a_pme_turn_off_bcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pme_turn_off |-> (o_desc[0].valid && (o_desc[0].action == ACT_BCAST)) ||
                         (o_desc[1].valid && (o_desc[1].action == ACT_BCAST)));

  // Descriptors are packed from lane 0
  a_desc_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc[1].valid |-> o_desc[0].valid);
`endif

endmodule
