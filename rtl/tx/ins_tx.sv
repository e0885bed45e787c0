// Port transmit
module ins_tx
  import ins_pkg::*;
  import ins_tx_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic      [PORT_W-1:0] i_port_id,
    // Only the upstream port, the TC0 mapping and the VC weights are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mgmt_cfg_t              i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Cells from ins_reseq
    input  cell_t               i_cell[CELLS_PER_BEAT],
    output logic                o_cell_ready,
    output logic  [DEPTH_W-1:0] o_room[       NUM_VCS][NUM_CLASSES],

    // Switch-generated TLPs
    input  local_tlp_t i_local_cfg,
    output logic       o_local_cfg_ready,
    input  local_tlp_t i_local_cong,
    output logic       o_local_cong_ready,

    // Link transmit beat
    output logic                              o_tx_valid,
    output logic [  BEAT_W-1:0]               o_tx_data,
    output logic [NUM_SEGS-1:0]               o_tx_sop,
    output logic [NUM_SEGS-1:0]               o_tx_eop,
    output logic [NUM_SEGS-1:0][DW_IDX_W-1:0] o_tx_eop_dw,
    input  logic                              i_tx_ready,
    input  logic                              i_link_up,

    // Link partner credit limits
    input logic [ HDR_CRED_W-1:0] i_fc_ph_limit  [NUM_VCS],
    input logic [DATA_CRED_W-1:0] i_fc_pd_limit  [NUM_VCS],
    input logic [ HDR_CRED_W-1:0] i_fc_nph_limit [NUM_VCS],
    input logic [DATA_CRED_W-1:0] i_fc_npd_limit [NUM_VCS],
    input logic [ HDR_CRED_W-1:0] i_fc_cplh_limit[NUM_VCS],
    input logic [DATA_CRED_W-1:0] i_fc_cpld_limit[NUM_VCS],
    input logic [    NUM_VCS-1:0] i_fc_ph_inf,
    input logic [    NUM_VCS-1:0] i_fc_pd_inf,
    input logic [    NUM_VCS-1:0] i_fc_nph_inf,
    input logic [    NUM_VCS-1:0] i_fc_npd_inf,
    input logic [    NUM_VCS-1:0] i_fc_cplh_inf,
    input logic [    NUM_VCS-1:0] i_fc_cpld_inf,

    // Discarded requests for UR completion
    output tx_ur_t o_ur,
    input  logic   i_ur_ready,

    // Congestion and statistics
    output logic  [DEPTH_W-1:0] o_depth[NUM_VCS],
    output stat_t               o_stat
);

  localparam int LANES = CELLS_PER_BEAT;

  // Every class queue owns a fixed share of the cells the placement margin leaves. A
  // shared pool is not used because the reorder buffer counts cells in flight per queue
  // only, so two queues could both be promised the same shared cells.
  localparam int PLACE_MARGIN = (LANES - 1) * TXQ_BANK_DEPTH + TXQ_BANKS - LANES + 2;
  localparam int USABLE = TXQ_CELLS - PLACE_MARGIN;
  localparam int SHARE_P = 80;
  localparam int SHARE_NP = 24;
  localparam int SHARE_CPL = 52;
  localparam int RING_P = 128;
  localparam int RING_NP = 32;
  localparam int RING_CPL = 64;
  localparam int DESC_DEPTH = 32;
  localparam int DESC_CNT_W = $clog2(DESC_DEPTH + 1);

  if (NUM_VCS * (SHARE_P + SHARE_NP + SHARE_CPL) > USABLE) begin : g_share_check
    $error("output queue shares exceed the cells left by the placement margin");
  end

  localparam int INTX_PINS = 4;
  localparam int SOURCE_W = $clog2(NUM_PORTS);

  function automatic int share_of(input int cls);
    return (cls == POSTED) ? SHARE_P : (cls == NON_POSTED) ? SHARE_NP : SHARE_CPL;
  endfunction

  function automatic int ring_of(input int cls);
    return (cls == POSTED) ? RING_P : (cls == NON_POSTED) ? RING_NP : RING_CPL;
  endfunction

  // Link state
  logic                                        link_up_r;
  logic                                        link_fall;
  logic                                        link_rise;

  // Arriving cells
  logic         [              LANES-1:0]      wr_valid;
  logic         [             CELL_W-1:0]      wr_data          [     LANES];
  logic         [         TXQ_ADDR_W-1:0]      wr_addr          [     LANES];
  logic         [            QUEUE_W-1:0]      lane_queue       [     LANES];
  logic         [            QUEUE_W-1:0]      in_queue         [     LANES];
  cell_t                                       cell_r           [     LANES];
  tx_hdr_info_t                                cell_info_r      [     LANES];
  tx_hdr_info_t                                lane_info        [     LANES];
  tx_hdr_info_t                                carry_info_r;
  tx_desc_t                                    lane_desc        [     LANES];
  logic         [              LANES-1:0]      lane_posted_end;

  // Posted TLPs queued and left, per VC
  logic         [         POST_TAG_W-1:0]      posted_queued_r  [   NUM_VCS];
  logic         [         POST_TAG_W-1:0]      posted_queued_nxt[   NUM_VCS];
  logic         [         POST_TAG_W-1:0]      posted_left_r    [   NUM_VCS];
  logic         [         POST_TAG_W-1:0]      posted_left_nxt  [   NUM_VCS];

  // Queues, indexed vc * NUM_CLASSES + class
  logic         [              LANES-1:0]      q_addr_push      [NUM_QUEUES];
  logic         [              LANES-1:0]      q_desc_push      [NUM_QUEUES];
  logic         [         NUM_QUEUES-1:0]      q_head_valid;
  tx_desc_t                                    q_head           [NUM_QUEUES];
  logic         [         NUM_QUEUES-1:0]      q_head_met;
  logic         [         NUM_QUEUES-1:0]      q_head_stale;
  logic         [         NUM_QUEUES-1:0]      q_second_valid;
  tx_desc_t                                    q_second         [NUM_QUEUES];
  logic         [         NUM_QUEUES-1:0]      q_second_met;
  logic         [                    1:0]      q_desc_pops      [NUM_QUEUES];
  logic         [         TXQ_ADDR_W-1:0]      q_head_addr      [NUM_QUEUES] [LANES];
  logic         [                    2:0]      q_addr_pop       [NUM_QUEUES];
  logic         [         DESC_CNT_W-1:0]      q_desc_count     [NUM_QUEUES];

  // Cells held per queue
  logic         [        TXQ_COUNT_W-1:0]      used_r           [NUM_QUEUES];
  logic         [        TXQ_COUNT_W-1:0]      used_nxt         [NUM_QUEUES];

  // Credits consumed, per VC
  logic         [         HDR_CRED_W-1:0]      cc_ph_r          [   NUM_VCS];
  logic         [        DATA_CRED_W-1:0]      cc_pd_r          [   NUM_VCS];
  logic         [         HDR_CRED_W-1:0]      cc_nph_r         [   NUM_VCS];
  logic         [        DATA_CRED_W-1:0]      cc_npd_r         [   NUM_VCS];
  logic         [         HDR_CRED_W-1:0]      cc_cplh_r        [   NUM_VCS];
  logic         [        DATA_CRED_W-1:0]      cc_cpld_r        [   NUM_VCS];

  // Scheduling
  logic         [         NUM_QUEUES-1:0]      q_credit_ok;
  logic         [         NUM_QUEUES-1:0]      q_pair_ok;
  logic                                        pick_pair;
  // The tag and RO bit of a picked TLP are not needed past the pick
  /* verilator lint_off UNUSEDSIGNAL */
  tx_desc_t                                    pick_head;
  tx_desc_t                                    pick_second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        pick_pair_ok;
  logic                                        pick_intx_drop;
  logic                                        pick_intx_change;
  logic         [                    7:0]      intx_code;
  logic         [         NUM_QUEUES-1:0]      q_ready;
  logic         [         NUM_QUEUES-1:0]      q_stale_ready;
  logic         [         NUM_QUEUES-1:0]      q_intx_drop;
  logic         [         NUM_QUEUES-1:0]      q_intx_change;
  logic         [        NUM_CLASSES-1:0]      vc_class_ready   [   NUM_VCS];
  logic         [$clog2(NUM_CLASSES)-1:0]      vc_class_idx     [   NUM_VCS];
  logic         [            NUM_VCS-1:0]      vc_ready;
  logic         [            NUM_VCS-1:0]      vc_advance;
  logic         [               VC_W-1:0]      vc_cur_r;
  logic         [                    4:0]      vc_served_r;
  logic         [               VC_W-1:0]      pick_vc;
  logic         [                    4:0]      vc_turn;
  logic         [                    4:0]      vc_left;
  logic                                        pick_valid;
  logic                                        pick_local;
  logic                                        pick_local_cong;
  logic         [            QUEUE_W-1:0]      pick_queue;
  logic         [               VC_W-1:0]      pick_queue_vc;
  tlp_class_e                                  pick_queue_cls;
  logic                                        pick_discard;
  logic                                        pick_charge;
  logic                                        local_turn_r;
  logic                                        local_vc;
  logic                                        cfg_fits;
  logic                                        cong_fits;
  // The INTx fields of a local TLP are not used
  /* verilator lint_off UNUSEDSIGNAL */
  tx_hdr_info_t                                cfg_info;
  tx_hdr_info_t                                cong_info;
  local_tlp_t                                  local_cfg_r;
  local_tlp_t                                  local_cong_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output stage
  logic                                        job_ready;
  tx_job_t                                     job;
  logic         [             CELL_W-1:0]      job_data;
  logic         [            QUEUE_W-1:0]      fetch_queue;
  logic         [                    2:0]      fetch_count;
  logic         [         TXQ_ADDR_W-1:0]      fetch_addr       [     LANES];
  logic         [              LANES-1:0]      rd_valid;
  logic         [         TXQ_ADDR_W-1:0]      rd_addr          [     LANES];
  logic         [              LANES-1:0]      rd_grant;
  logic         [              LANES-1:0]      rd_data_valid;
  logic         [             CELL_W-1:0]      rd_data          [     LANES];
  logic         [              LANES-1:0]      free_valid;
  logic         [         TXQ_ADDR_W-1:0]      free_addr        [     LANES];
  logic         [            QUEUE_W-1:0]      free_queue       [     LANES];
  logic         [                    1:0]      sent_tlps;
  logic         [                    7:0]      sent_dwords;
  logic         [                    2:0]      out_dropped;
  logic         [                    2:0]      local_dropped;
  logic         [                    3:0]      drops_owed_r;

  // INTx virtual wires per source port and pin
  logic         [NUM_PORTS*INTX_PINS-1:0]      wire_r;
  logic         [          INTX_PINS-1:0]      wire_collapsed;
  logic         [                    1:0]      intx_out_pin     [   NUM_VCS];
  logic                                        upstream;
  logic         [            NUM_VCS-1:0][3:0] vc_weight_r;

  // Follow the link
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= 1'b0;
    end else begin
      link_up_r <= i_link_up;
    end
  end

  assign link_fall = link_up_r && !i_link_up;
  assign link_rise = !link_up_r && i_link_up;
  // Register the settings used here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upstream    <= 1'b0;
      local_vc    <= '0;
      vc_weight_r <= '0;
    end else begin
      upstream    <= (i_cfg.upstream_port == i_port_id);
      local_vc    <= i_cfg.tc_vc[0];
      vc_weight_r <= i_cfg.vc_weight;
    end
  end

  // Register arriving cells. They count against room from the cycle they arrive.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        cell_r[l].valid <= 1'b0;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        cell_r[l].valid <= i_cell[l].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      cell_r[l].first <= i_cell[l].first;
      cell_r[l].last  <= i_cell[l].last;
      cell_r[l].meta  <= i_cell[l].meta;
      cell_r[l].data  <= i_cell[l].data;
      cell_info_r[l]  <= decode_header(i_cell[l].data);
    end
  end

  // Store every arriving cell
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign wr_valid[l]   = cell_r[l].valid;
    assign wr_data[l]    = cell_r[l].data;
    assign lane_queue[l] = QUEUE_W'(cell_r[l].meta.vc * NUM_CLASSES + cell_r[l].meta.cls);
    assign in_queue[l]   = QUEUE_W'(i_cell[l].meta.vc * NUM_CLASSES + i_cell[l].meta.cls);
  end

  // The free count is checked against the margin inside the cell buffer
  /* verilator lint_off PINCONNECTEMPTY */
  ins_cellbuf #(
      .BANKS     (TXQ_BANKS),
      .BANK_DEPTH(TXQ_BANK_DEPTH),
      .WRITES    (LANES),
      .READS     (LANES),
      .FREES     (LANES),
      .DATA_W    (CELL_W)
  ) u_cellbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (wr_valid),
      .i_wr_data      (wr_data),
      .o_wr_addr      (wr_addr),
      .i_rd_valid     (rd_valid),
      .i_rd_addr      (rd_addr),
      .o_rd_grant     (rd_grant),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data      (rd_data),
      .i_free_valid   (free_valid),
      .i_free_addr    (free_addr),
      .o_free_cells   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Carry header facts from each first cell to the TLP's last cell
  always_comb begin
    tx_hdr_info_t info;
    info = carry_info_r;
    for (int l = 0; l < LANES; l++) begin
      if (cell_r[l].valid && cell_r[l].first) begin
        info = cell_info_r[l];
      end
      lane_info[l] = info;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_info_r <= '0;
    end else begin
      carry_info_r <= lane_info[LANES-1];
    end
  end

  // Describe each TLP at its last cell
  always_comb begin
    logic [POST_TAG_W-1:0] queued[NUM_VCS];
    for (int v = 0; v < NUM_VCS; v++) begin
      queued[v] = posted_queued_r[v];
    end
    for (int l = 0; l < LANES; l++) begin
      // The destination, sequence, barrier and pool fields are not needed here
      /* verilator lint_off UNUSEDSIGNAL */
      cell_meta_t meta;
      /* verilator lint_on UNUSEDSIGNAL */
      meta = cell_r[l].meta;
      lane_desc[l] = '{
          src: meta.src,
          ro: meta.ro,
          ncells: meta.ncells,
          dwords: meta.dwords,
          data_credits: lane_info[l].data_credits,
          posted_tag: queued[meta.vc],
          intx: upstream && (meta.cls == CLS_P) && lane_info[l].intx,
          intx_pin: lane_info[l].intx_pin,
          intx_assert: lane_info[l].intx_assert
      };
      lane_posted_end[l] = cell_r[l].valid && cell_r[l].last && (meta.cls == CLS_P);
      if (lane_posted_end[l]) begin
        queued[meta.vc] = queued[meta.vc] + 1'b1;
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      posted_queued_nxt[v] = queued[v];
    end
  end

  // Sort lanes into queues
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int l = 0; l < LANES; l++) begin
        q_addr_push[q][l] = cell_r[l].valid && (lane_queue[l] == QUEUE_W'(unsigned'(q)));
        q_desc_push[q][l] = q_addr_push[q][l] && cell_r[l].last;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    localparam int CLS = q % NUM_CLASSES;
    localparam int VC = q / NUM_CLASSES;
    ins_tx_queue #(
        .RING_DEPTH(ring_of(CLS)),
        .DESC_DEPTH(DESC_DEPTH),
        .ORDERED   (CLS != POSTED),
        .RO_EXEMPT (CLS == COMPLETION)
    ) u_queue (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_addr_push   (q_addr_push[q]),
        .i_addr        (wr_addr),
        .i_desc_push   (q_desc_push[q]),
        .i_desc        (lane_desc),
        .o_head_valid  (q_head_valid[q]),
        .o_head        (q_head[q]),
        .o_head_met    (q_head_met[q]),
        .o_head_stale  (q_head_stale[q]),
        .o_second_valid(q_second_valid[q]),
        .o_second      (q_second[q]),
        .o_second_met  (q_second_met[q]),
        .i_desc_pops   (q_desc_pops[q]),
        .o_head_addr   (q_head_addr[q]),
        .i_addr_pop    (q_addr_pop[q]),
        .i_posted_left (posted_left_r[VC]),
        .i_link_fall   (link_fall),
        .i_link_down   (!i_link_up),
        .o_desc_count  (q_desc_count[q])
    );
  end

  // Count posted TLPs queued and left, per VC
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      posted_left_nxt[v] = posted_left_r[v] + POST_TAG_W'(q_desc_pops[v*NUM_CLASSES+POSTED]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        posted_queued_r[v] <= '0;
        posted_left_r[v]   <= '0;
      end
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        posted_left_r[v]   <= posted_left_nxt[v];
        posted_queued_r[v] <= posted_queued_nxt[v];
      end
    end
  end

  // Track cells held per queue
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      used_nxt[q] = used_r[q];
      for (int l = 0; l < LANES; l++) begin
        used_nxt[q] = used_nxt[q] +
                      TXQ_COUNT_W'(i_cell[l].valid && (in_queue[l] == QUEUE_W'(unsigned'(q)))) -
                      TXQ_COUNT_W'(free_valid[l] && (free_queue[l] == QUEUE_W'(unsigned'(q))));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        used_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        used_r[q] <= used_nxt[q];
      end
    end
  end

  // Report the room left in each queue share, and in its descriptor list
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int share_left;
      int desc_left;
      share_left = share_of(q % NUM_CLASSES) - int'(used_r[q]);
      desc_left  = DESC_DEPTH - 1 - int'(q_desc_count[q]);
      for (int l = 0; l < LANES; l++) begin
        desc_left = desc_left - int'(q_desc_push[q][l]);
      end
      if (share_left > desc_left) begin
        share_left = desc_left;
      end
      if (share_left < 0) begin
        share_left = 0;
      end
      o_room[q/NUM_CLASSES][q%NUM_CLASSES] = DEPTH_W'(share_left);
    end
  end

  // Take every cell, since the placement margin keeps a bank free for each
  assign o_cell_ready = 1'b1;

  // Check link credits for each queue head, and for the head with the TLP behind it
  function automatic logic type_fits(
      input logic inf_hdr, input logic inf_data, input logic [HDR_CRED_W-1:0] limit_hdr,
      input logic [HDR_CRED_W-1:0] used_hdr, input logic [DATA_CRED_W-1:0] limit_data,
      input logic [DATA_CRED_W-1:0] used_data, input logic [HDR_CRED_W-1:0] need_hdr,
      input logic [DATA_CRED_W-1:0] need_data);
    return (inf_hdr || credit_fits_hdr(limit_hdr, used_hdr, need_hdr)) &&
        (inf_data || credit_fits_data(limit_data, used_data, need_data));
  endfunction

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [DATA_CRED_W-1:0] need;
        logic [DATA_CRED_W-1:0] need_pair;
        logic [QUEUE_W-1:0] q;
        q         = QUEUE_W'(v * NUM_CLASSES + c);
        need      = DATA_CRED_W'(q_head[q].data_credits);
        need_pair = need + DATA_CRED_W'(q_second[q].data_credits);
        case (c)
          POSTED: begin
            q_credit_ok[q] = type_fits(
              i_fc_ph_inf[v],
              i_fc_pd_inf[v],
              i_fc_ph_limit[v],
              cc_ph_r[v],
              i_fc_pd_limit[v],
              cc_pd_r[v],
              8'd1,
              need
            );
            q_pair_ok[q] = type_fits(
              i_fc_ph_inf[v],
              i_fc_pd_inf[v],
              i_fc_ph_limit[v],
              cc_ph_r[v],
              i_fc_pd_limit[v],
              cc_pd_r[v],
              8'd2,
              need_pair
            );
          end
          NON_POSTED: begin
            q_credit_ok[q] = type_fits(
              i_fc_nph_inf[v],
              i_fc_npd_inf[v],
              i_fc_nph_limit[v],
              cc_nph_r[v],
              i_fc_npd_limit[v],
              cc_npd_r[v],
              8'd1,
              need
            );
            q_pair_ok[q] = type_fits(
              i_fc_nph_inf[v],
              i_fc_npd_inf[v],
              i_fc_nph_limit[v],
              cc_nph_r[v],
              i_fc_npd_limit[v],
              cc_npd_r[v],
              8'd2,
              need_pair
            );
          end
          default: begin
            q_credit_ok[q] = type_fits(
              i_fc_cplh_inf[v],
              i_fc_cpld_inf[v],
              i_fc_cplh_limit[v],
              cc_cplh_r[v],
              i_fc_cpld_limit[v],
              cc_cpld_r[v],
              8'd1,
              need
            );
            q_pair_ok[q] = type_fits(
              i_fc_cplh_inf[v],
              i_fc_cpld_inf[v],
              i_fc_cplh_limit[v],
              cc_cplh_r[v],
              i_fc_cpld_limit[v],
              cc_cpld_r[v],
              8'd2,
              need_pair
            );
          end
        endcase

        // Send the next TLP of the queue along when it is ready too
        q_pair_ok[q] = q_pair_ok[q] && q_second_valid[q] && q_second_met[q] &&
                       !q_head[q].intx && !q_second[q].intx;
      end
    end
  end

  // Collapse INTx wires after the swizzle by the source device number
  function automatic logic [INTX_PINS-1:0] collapse(input logic [NUM_PORTS*INTX_PINS-1:0] wires);
    logic [INTX_PINS-1:0] pins;
    pins = '0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int n = 0; n < INTX_PINS; n++) begin
        pins[(n+s)%INTX_PINS] = pins[(n+s)%INTX_PINS] | wires[s*INTX_PINS+n];
      end
    end
    return pins;
  endfunction

  always_comb begin
    wire_collapsed = collapse(wire_r);
    q_intx_drop    = '0;
    q_intx_change  = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      logic [NUM_PORTS*INTX_PINS-1:0] wires;
      logic [INTX_PINS-1:0] collapsed_nxt;
      /* verilator lint_off UNUSEDSIGNAL */
      tx_desc_t head;
      /* verilator lint_on UNUSEDSIGNAL */
      head  = q_head[v*NUM_CLASSES+POSTED];
      wires = wire_r;
      if (int'(head.src) < NUM_PORTS) begin
        wires[{head.src[SOURCE_W-1:0], head.intx_pin}] = head.intx_assert;
      end
      collapsed_nxt = collapse(wires);
      intx_out_pin[v] = head.intx_pin + head.src[1:0];
      q_intx_change[v*NUM_CLASSES+POSTED] = q_head_valid[v*NUM_CLASSES+POSTED] && head.intx &&
        (wire_collapsed[intx_out_pin[v]] != collapsed_nxt[intx_out_pin[v]]);
      q_intx_drop[v*NUM_CLASSES+POSTED] = q_head_valid[v*NUM_CLASSES+POSTED] && head.intx &&
        !q_intx_change[v*NUM_CLASSES+POSTED];
    end
  end

  // Decide which heads may leave now
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_stale_ready[q] = q_head_valid[q] && q_head_stale[q];
      q_ready[q] = q_head_valid[q] && !q_head_stale[q] && link_up_r && q_head_met[q] &&
                   (q_credit_ok[q] || q_intx_drop[q]);
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_class_ready[v] = q_ready[v*NUM_CLASSES+:NUM_CLASSES];
      vc_ready[v]       = |vc_class_ready[v];
    end
  end

  // Hold each local TLP in a register, so that its credit check starts from flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_cfg_r.valid  <= 1'b0;
      local_cong_r.valid <= 1'b0;
    end else begin
      if (!local_cfg_r.valid) begin
        local_cfg_r.valid <= i_local_cfg.valid;
      end else if (!link_up_r || (job_ready && pick_local && !pick_local_cong)) begin
        local_cfg_r.valid <= 1'b0;
      end
      if (!local_cong_r.valid) begin
        local_cong_r.valid <= i_local_cong.valid;
      end else if (!link_up_r || (job_ready && pick_local && pick_local_cong)) begin
        local_cong_r.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!local_cfg_r.valid) begin
      local_cfg_r.cls    <= i_local_cfg.cls;
      local_cfg_r.dwords <= i_local_cfg.dwords;
      local_cfg_r.data   <= i_local_cfg.data;
      cfg_info           <= decode_header(i_local_cfg.data);
    end
    if (!local_cong_r.valid) begin
      local_cong_r.cls    <= i_local_cong.cls;
      local_cong_r.dwords <= i_local_cong.dwords;
      local_cong_r.data   <= i_local_cong.data;
      cong_info           <= decode_header(i_local_cong.data);
    end
  end

  assign o_local_cfg_ready  = !local_cfg_r.valid;
  assign o_local_cong_ready = !local_cong_r.valid;

  // Check credits of the local TLPs
  always_comb begin
    logic [DATA_CRED_W-1:0] cfg_need;
    logic [DATA_CRED_W-1:0] cong_need;
    cfg_need  = DATA_CRED_W'(cfg_info.data_credits);
    cong_need = DATA_CRED_W'(cong_info.data_credits);
    if (local_cfg_r.cls == CLS_P) begin
      cfg_fits = type_fits(
        i_fc_ph_inf[local_vc],
        i_fc_pd_inf[local_vc],
        i_fc_ph_limit[local_vc],
        cc_ph_r[local_vc],
        i_fc_pd_limit[local_vc],
        cc_pd_r[local_vc],
        8'd1,
        cfg_need
      );
    end else begin
      cfg_fits = type_fits(
        i_fc_cplh_inf[local_vc],
        i_fc_cpld_inf[local_vc],
        i_fc_cplh_limit[local_vc],
        cc_cplh_r[local_vc],
        i_fc_cpld_limit[local_vc],
        cc_cpld_r[local_vc],
        8'd1,
        cfg_need
      );
    end
    if (local_cong_r.cls == CLS_P) begin
      cong_fits = type_fits(
        i_fc_ph_inf[local_vc],
        i_fc_pd_inf[local_vc],
        i_fc_ph_limit[local_vc],
        cc_ph_r[local_vc],
        i_fc_pd_limit[local_vc],
        cc_pd_r[local_vc],
        8'd1,
        cong_need
      );
    end else begin
      cong_fits = type_fits(
        i_fc_cplh_inf[local_vc],
        i_fc_cpld_inf[local_vc],
        i_fc_cplh_limit[local_vc],
        cc_cplh_r[local_vc],
        i_fc_cpld_limit[local_vc],
        cc_cpld_r[local_vc],
        8'd1,
        cong_need
      );
    end
    cfg_fits  = cfg_fits && local_cfg_r.valid;
    cong_fits = cong_fits && local_cong_r.valid;
  end

  // Choose the VC by weighted round robin. A turn lasts twice the weight in TLPs, so
  // that a weight of one still lets a pair of TLPs go together.
  always_comb begin
    if (vc_ready[vc_cur_r]) begin
      pick_vc = vc_cur_r;
    end else begin
      pick_vc = ~vc_cur_r;
    end
    vc_turn = (vc_weight_r[pick_vc] == '0) ? 5'd2 : {vc_weight_r[pick_vc], 1'b0};
    vc_left = (pick_vc == vc_cur_r) ? vc_turn - vc_served_r : vc_turn;
  end

  // The grant index is used, the one-hot grant and valid are not
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_class_arb
    /* verilator lint_off PINCONNECTEMPTY */
    ins_rr_arb #(
        .N(NUM_CLASSES)
    ) u_class_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (vc_class_ready[v]),
        .i_advance  (vc_advance[v]),
        .o_grant    (),
        .o_grant_idx(vc_class_idx[v]),
        .o_valid    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Pick discards first, then local TLPs, then the queues
  always_comb begin
    pick_valid      = 1'b0;
    pick_local      = 1'b0;
    pick_local_cong = 1'b0;
    pick_queue      = '0;
    pick_queue_vc   = '0;
    pick_queue_cls  = CLS_P;
    pick_discard    = 1'b0;
    vc_advance      = '0;
    if (q_stale_ready != '0) begin
      pick_valid   = 1'b1;
      pick_discard = 1'b1;
      for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
        if (q_stale_ready[q]) begin
          pick_queue     = QUEUE_W'(unsigned'(q));
          pick_queue_vc  = VC_W'(q / NUM_CLASSES);
          pick_queue_cls = tlp_class_e'(q % NUM_CLASSES);
        end
      end
    end else if (link_up_r && (cfg_fits || cong_fits)) begin
      pick_valid      = 1'b1;
      pick_local      = 1'b1;
      pick_local_cong = cong_fits && (!cfg_fits || local_turn_r);
    end else if (vc_ready != '0) begin
      pick_valid          = 1'b1;
      pick_queue_vc       = pick_vc;
      pick_queue_cls      = tlp_class_e'(vc_class_idx[pick_vc]);
      pick_queue          = QUEUE_W'(pick_vc * NUM_CLASSES + vc_class_idx[pick_vc]);
      vc_advance[pick_vc] = job_ready;
    end
  end

  // Select the picked queue's head and the TLP behind it
  always_comb begin
    pick_head        = '0;
    pick_second      = '0;
    pick_pair_ok     = 1'b0;
    pick_intx_drop   = 1'b0;
    pick_intx_change = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (pick_queue == QUEUE_W'(unsigned'(q))) begin
        pick_head        = q_head[q];
        pick_second      = q_second[q];
        pick_pair_ok     = q_pair_ok[q];
        pick_intx_drop   = q_intx_drop[q];
        pick_intx_change = q_intx_change[q];
      end
    end
  end

  assign pick_pair = pick_valid && !pick_local && !pick_discard && pick_pair_ok &&
                     (vc_left >= 5'd2);
  assign pick_charge = job_ready && pick_valid && !pick_discard && !(!pick_local && pick_intx_drop);

  // Hand the pick to the output stage
  assign intx_code = (pick_head.intx_assert ? MSG_ASSERT_INTA : MSG_DEASSERT_INTA) +
                     8'(intx_out_pin[pick_queue_vc]);

  always_comb begin
    job = '{
        local_tlp: pick_local,
        queue_id: pick_queue,
        src: pick_head.src,
        cls: pick_queue_cls,
        ncells: pick_head.ncells,
        dwords: pick_head.dwords,
        pair: pick_pair,
        src_b: pick_second.src,
        ncells_b: pick_second.ncells,
        dwords_b: pick_second.dwords,
        discard: pick_discard || link_fall || pick_intx_drop,
        silent: pick_intx_drop && !pick_discard,
        edit: pick_intx_change && !pick_discard,
        code: intx_code
    };
    job_data = '0;
    if (pick_local) begin
      job.src    = i_port_id;
      job.ncells = NCELLS_W'(1);
      job.pair   = 1'b0;
      job.edit   = 1'b0;
      job.silent = 1'b0;
      if (pick_local_cong) begin
        job.cls    = local_cong_r.cls;
        job.dwords = TLP_DW_W'(local_cong_r.dwords);
        job_data   = local_cong_r.data;
      end else begin
        job.cls    = local_cfg_r.cls;
        job.dwords = TLP_DW_W'(local_cfg_r.dwords);
        job_data   = local_cfg_r.data;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_desc_pops[q] = '0;
      if (job_ready && pick_valid && !pick_local && (pick_queue == QUEUE_W'(unsigned'(q)))) begin
        q_desc_pops[q] = pick_pair ? 2'd2 : 2'd1;
      end
      q_addr_pop[q] = (fetch_queue == QUEUE_W'(unsigned'(q))) ? fetch_count : 3'd0;
    end
    for (int l = 0; l < LANES; l++) begin
      fetch_addr[l] = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (fetch_queue == QUEUE_W'(unsigned'(q))) begin
          fetch_addr[l] = q_head_addr[q][l];
        end
      end
    end
  end

  // Local TLPs held while the link is down are dropped
  assign local_dropped = link_up_r ? 3'd0 : 3'(local_cfg_r.valid) + 3'(local_cong_r.valid);

  // Update scheduling state on a pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vc_cur_r     <= '0;
      vc_served_r  <= '0;
      local_turn_r <= 1'b0;
    end else if (job_ready && pick_valid) begin
      if (pick_local) begin
        local_turn_r <= !pick_local_cong;
      end else if (!pick_discard) begin
        logic [4:0] served;
        served = ((pick_vc == vc_cur_r) ? vc_served_r : 5'd0) + (pick_pair ? 5'd2 : 5'd1);
        if (served >= vc_turn) begin
          vc_cur_r    <= ~pick_vc;
          vc_served_r <= '0;
        end else begin
          vc_cur_r    <= pick_vc;
          vc_served_r <= served;
        end
      end
    end
  end

  // Charge link credits, and start them again at every rising link
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_rise) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        cc_ph_r[v]   <= '0;
        cc_pd_r[v]   <= '0;
        cc_nph_r[v]  <= '0;
        cc_npd_r[v]  <= '0;
        cc_cplh_r[v] <= '0;
        cc_cpld_r[v] <= '0;
      end
    end else if (pick_charge) begin
      logic       [       VC_W-1:0] vc;
      tlp_class_e                   cls;
      logic       [DATA_CRED_W-1:0] need;
      logic       [            1:0] headers;
      headers = (pick_pair && !pick_local) ? 2'd2 : 2'd1;
      if (pick_local) begin
        vc   = local_vc;
        cls  = pick_local_cong ? local_cong_r.cls : local_cfg_r.cls;
        need = DATA_CRED_W'(pick_local_cong ? cong_info.data_credits : cfg_info.data_credits);
      end else begin
        vc   = pick_queue_vc;
        cls  = pick_queue_cls;
        need = DATA_CRED_W'(pick_head.data_credits);
        if (pick_pair) begin
          need = need + DATA_CRED_W'(pick_second.data_credits);
        end
      end
      case (cls)
        CLS_P: begin
          cc_ph_r[vc] <= cc_ph_r[vc] + HDR_CRED_W'(headers);
          cc_pd_r[vc] <= cc_pd_r[vc] + need;
        end
        CLS_NP: begin
          cc_nph_r[vc] <= cc_nph_r[vc] + HDR_CRED_W'(headers);
          cc_npd_r[vc] <= cc_npd_r[vc] + need;
        end
        default: begin
          cc_cplh_r[vc] <= cc_cplh_r[vc] + HDR_CRED_W'(headers);
          cc_cpld_r[vc] <= cc_cpld_r[vc] + need;
        end
      endcase
    end
  end

  // Record the wire an INTx message leaves with
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wire_r <= '0;
    end else if (job_ready && pick_valid && !pick_local && !pick_discard &&
                 (pick_queue_cls == CLS_P) && pick_head.intx &&
                 (int'(pick_head.src) < NUM_PORTS)) begin
      wire_r[{pick_head.src[SOURCE_W-1:0], pick_head.intx_pin}] <= pick_head.intx_assert;
    end
  end

  ins_tx_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_valid    (pick_valid),
      .i_job          (job),
      .i_job_data     (job_data),
      .o_job_ready    (job_ready),
      .o_fetch_queue  (fetch_queue),
      .o_fetch_count  (fetch_count),
      .i_fetch_addr   (fetch_addr),
      .o_rd_valid     (rd_valid),
      .o_rd_addr      (rd_addr),
      .i_rd_grant     (rd_grant),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data      (rd_data),
      .o_free_valid   (free_valid),
      .o_free_addr    (free_addr),
      .o_free_queue   (free_queue),
      .i_link_up      (link_up_r),
      .i_link_fall    (link_fall),
      .o_tx_valid     (o_tx_valid),
      .o_tx_data      (o_tx_data),
      .o_tx_sop       (o_tx_sop),
      .o_tx_eop       (o_tx_eop),
      .o_tx_eop_dw    (o_tx_eop_dw),
      .i_tx_ready     (i_tx_ready),
      .o_ur           (o_ur),
      .i_ur_ready     (i_ur_ready),
      .o_sent_tlps    (sent_tlps),
      .o_sent_dwords  (sent_dwords),
      .o_dropped      (out_dropped)
  );

  // Report depth per VC and counts per cycle
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic [TXQ_COUNT_W-1:0] total;
      total = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        total = total + used_r[v*NUM_CLASSES+c];
      end
      o_depth[v] = DEPTH_W'(total);
    end
  end

  // Spread bursts of drops over later cycles, three a cycle at most
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_owed_r <= '0;
      o_stat       <= '0;
    end else begin
      logic [3:0] owed;
      owed = drops_owed_r + 4'(out_dropped) + 4'(local_dropped);
      o_stat.tlps   <= sent_tlps;
      o_stat.dwords <= sent_dwords;
      o_stat.drops  <= (owed > 4'd3) ? 2'd3 : owed[1:0];
      drops_owed_r  <= (owed > 4'd3) ? owed - 4'd3 : '0;
    end
  end

`ifndef SYNTHESIS
  a_space_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(used_r[0]) + 32'(used_r[1]) + 32'(used_r[2]) + 32'(used_r[3]) + 32'(used_r[4]) +
    32'(used_r[5]) <= USABLE);
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_share_checks
    a_share_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(used_r[q]) <= share_of(
        q % NUM_CLASSES
    ));
  end
  a_pair_from_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_pair |-> pick_valid && !pick_local && !pick_discard && pick_pair_ok);
  a_ur_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ur.valid && !i_ur_ready |=> o_ur.valid && $stable(
      o_ur.data
  ));
  a_local_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_local_cfg.valid && !o_local_cfg_ready |=> i_local_cfg.valid);
`endif

endmodule
