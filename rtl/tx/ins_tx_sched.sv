// Link-credit gate and output scheduler
module ins_tx_sched
  import ins_pkg::*;
  import ins_tx_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and link state, registered
    input logic [NUM_TCS-1:0]      i_tc_vc,
    input logic [NUM_VCS-1:0][3:0] i_vc_weight,
    input logic                    i_link_up,
    input logic                    i_link_rise,
    input logic                    i_link_fall,

    // PME_TO_Ack gathering on the upstream port, registered
    input logic [NUM_PORTS-1:0] i_ports_up,
    input logic [NUM_PORTS-1:0] i_downstream,
    input logic [    RID_W-1:0] i_bridge_id,
    input logic                 i_pme_turn_off,
    input logic [NUM_PORTS-1:0] i_pme_turn_off_mask,

    // Queue heads
    input  logic     [NUM_QUEUES-1:0] i_head_valid,
    input  tx_desc_t                  i_head        [NUM_QUEUES],
    input  logic     [NUM_QUEUES-1:0] i_head_met,
    input  logic     [NUM_QUEUES-1:0] i_head_stale,
    input  logic     [NUM_QUEUES-1:0] i_second_valid,
    input  tx_desc_t                  i_second      [NUM_QUEUES],
    input  logic     [NUM_QUEUES-1:0] i_second_met,
    input  logic     [TXQ_DESC_PTR_W-1:0] i_head_place[NUM_QUEUES],
    output logic     [           1:0] o_desc_pops   [NUM_QUEUES],

    // Switch-generated TLPs
    input  local_tlp_t i_local_cfg,
    output logic       o_local_cfg_ready,
    input  local_tlp_t i_local_cong,
    output logic       o_local_cong_ready,
    output logic [2:0] o_local_dropped,

    // Link partner credit limits as they arrive, and infinite flags registered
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

    // Picks for the output stage
    output logic                 o_job_valid,
    output tx_job_t              o_job,
    output logic    [CELL_W-1:0] o_job_data,
    input  logic                 i_job_ready
);

  localparam int CHARGE_W = TLP_DCRED_W + 1;

  // Credits consumed, per VC and class
  logic         [ HDR_CRED_W-1:0]             cc_hdr_r         [NUM_VCS][NUM_CLASSES];
  logic         [ HDR_CRED_W-1:0]             cc_hdr_nxt       [NUM_VCS][NUM_CLASSES];
  logic         [DATA_CRED_W-1:0]             cc_data_r        [NUM_VCS][NUM_CLASSES];
  logic         [DATA_CRED_W-1:0]             cc_data_nxt      [NUM_VCS][NUM_CLASSES];
  logic         [            1:0]             charge_hdr_r     [NUM_VCS][NUM_CLASSES];
  logic         [            1:0]             charge_hdr_nxt   [NUM_VCS][NUM_CLASSES];
  logic         [   CHARGE_W-1:0]             charge_data_r    [NUM_VCS][NUM_CLASSES];
  logic         [   CHARGE_W-1:0]             charge_data_nxt  [NUM_VCS][NUM_CLASSES];
  logic         [ HDR_CRED_W-1:0]             left_hdr_r       [NUM_VCS][NUM_CLASSES];
  logic         [DATA_CRED_W-1:0]             left_data_r      [NUM_VCS][NUM_CLASSES];
  logic         [ HDR_CRED_W-1:0]             limit_hdr        [NUM_VCS][NUM_CLASSES];
  logic         [DATA_CRED_W-1:0]             limit_data       [NUM_VCS][NUM_CLASSES];

  // Credits left under each limit
  logic         [ HDR_CRED_W-1:0]             avail_hdr        [NUM_VCS][NUM_CLASSES];
  logic         [NUM_CLASSES-1:0]             inf_hdr          [NUM_VCS];
  logic         [NUM_CLASSES-1:0]             inf_data         [NUM_VCS];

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
  logic         [        DATA_CRED_W-1:0]      q_need           [NUM_QUEUES];
  logic         [        DATA_CRED_W-1:0]      q_need_pair      [NUM_QUEUES];
  logic                                        pick_intx_drop;
  logic                                        pick_intx_change;
  logic         [                    7:0]      intx_code;
  logic         [         NUM_QUEUES-1:0]      q_ready;
  logic         [         NUM_QUEUES-1:0]      q_stale_ready;
  logic         [         NUM_QUEUES-1:0]      q_intx_drop;
  logic         [         NUM_QUEUES-1:0]      q_intx_change;
  logic         [         NUM_QUEUES-1:0]      q_pme_drop;
  logic                                        pick_pme_drop;
  logic         [     TXQ_DESC_PTR_W-1:0]      pick_place;
  logic                                        pick_drop;
  logic         [            NUM_VCS-1:0]      vc_pair_room;
  logic         [            NUM_VCS-1:0]      vc_turn_over     [2];
  logic         [        NUM_CLASSES-1:0]      vc_class_ready   [   NUM_VCS];
  logic         [$clog2(NUM_CLASSES)-1:0]      vc_class_idx     [   NUM_VCS];
  logic         [        NUM_CLASSES-1:0]      vc_class_grant   [   NUM_VCS];
  logic         [         NUM_QUEUES-1:0]      q_picked;
  logic         [            NUM_VCS-1:0]      vc_ready;
  logic         [            NUM_VCS-1:0]      vc_advance;
  logic         [               VC_W-1:0]      vc_cur_r;
  logic         [                    4:0]      vc_served_r;
  logic         [               VC_W-1:0]      pick_vc;
  logic                                        pick_valid;
  logic                                        pick_local;
  logic                                        pick_local_cong;
  logic         [            QUEUE_W-1:0]      pick_queue;
  logic         [               VC_W-1:0]      pick_queue_vc;
  tlp_class_e                                  pick_queue_cls;
  logic                                        pick_discard;
  logic                                        pick_charge;
  logic                                        local_turn_r;
  logic                                        cfg_fits;
  logic                                        cong_fits;
  logic                                        cfg_vc;
  logic                                        cong_vc;
  // The INTx fields of a local TLP are not used
  /* verilator lint_off UNUSEDSIGNAL */
  tx_hdr_info_t                                cfg_info;
  tx_hdr_info_t                                cong_info;
  local_tlp_t                                  local_cfg_r;
  local_tlp_t                                  local_cong_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Upstream message state
  logic                                        queue_take;
  logic         [                    1:0]      intx_out_pin     [   NUM_VCS];
  logic                                        pme_load;
  logic         [             CELL_W-1:0]      pme_tlp;

  assign o_job_valid = pick_valid;


  // Check link credits for each queue head, and for the head with the TLP behind it
  function automatic logic hdr_fits(input logic [HDR_CRED_W-1:0] avail,
                                    input logic [HDR_CRED_W-1:0] need);
    logic [HDR_CRED_W-1:0] diff;
    diff = avail - need;
    return diff <= {1'b1, {(HDR_CRED_W - 1) {1'b0}}};
  endfunction

  function automatic logic data_fits(input logic [DATA_CRED_W-1:0] avail,
                                     input logic [DATA_CRED_W-1:0] need);
    logic [DATA_CRED_W-1:0] diff;
    diff = avail - need;
    return diff <= {1'b1, {(DATA_CRED_W - 1) {1'b0}}};
  endfunction

  // Take the last pick's header charge, still held apart from the consumed count, off the
  // balance of each VC and class. The data checks add the held charge to the need instead,
  // so every check starts from registers alone.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        avail_hdr[v][c]  = left_hdr_r[v][c] - HDR_CRED_W'(charge_hdr_r[v][c]);
      end
      limit_hdr[v]  = '{i_fc_ph_limit[v], i_fc_nph_limit[v], i_fc_cplh_limit[v]};
      limit_data[v] = '{i_fc_pd_limit[v], i_fc_npd_limit[v], i_fc_cpld_limit[v]};
      inf_hdr[v]    = {i_fc_cplh_inf[v], i_fc_nph_inf[v], i_fc_ph_inf[v]};
      inf_data[v]   = {i_fc_cpld_inf[v], i_fc_npd_inf[v], i_fc_pd_inf[v]};
    end
  end

  // A pair is checked without adding the two needs: each must fit in half of what is
  // left, which keeps the adder off the pick path and only gives up pairs when credits
  // are short. Twice each need plus the pending charge is compared with the balance, so
  // the charge is not subtracted first.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [QUEUE_W-1:0] q;
        logic [DATA_CRED_W-1:0] need;
        logic [DATA_CRED_W-1:0] need_second;
        logic [DATA_CRED_W-1:0] twice;
        logic [DATA_CRED_W-1:0] twice_second;
        logic pair_data;
        q              = QUEUE_W'(v * NUM_CLASSES + c);
        need           = DATA_CRED_W'(i_head[q].data_credits);
        need_second    = DATA_CRED_W'(i_second[q].data_credits);
        twice          = (need << 1) + DATA_CRED_W'(charge_data_r[v][c]);
        twice_second   = (need_second << 1) + DATA_CRED_W'(charge_data_r[v][c]);
        q_need[q]      = need;
        q_need_pair[q] = need + need_second;
        pair_data      = !left_data_r[v][c][DATA_CRED_W-1] && (twice <= left_data_r[v][c]) &&
                         (twice_second <= left_data_r[v][c]);
        q_credit_ok[q] = (inf_hdr[v][c] || hdr_fits(avail_hdr[v][c], HDR_CRED_W'(1))) &&
                         (inf_data[v][c] ||
                          data_fits(left_data_r[v][c],
                                    need + DATA_CRED_W'(charge_data_r[v][c])));
        q_pair_ok[q]   = (inf_hdr[v][c] || hdr_fits(avail_hdr[v][c], HDR_CRED_W'(2))) &&
                         (inf_data[v][c] || pair_data);

        // Send the next TLP of the queue along when it is ready too
        q_pair_ok[q] = q_pair_ok[q] && i_second_valid[q] && i_second_met[q] &&
                       !i_head[q].intx && !i_second[q].intx && !i_head[q].pme_ack &&
                       !i_second[q].pme_ack;
      end
    end
  end

  ins_tx_msg #(
      .NUM_PORTS(NUM_PORTS)
  ) u_msg (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_link_up          (i_link_up),
      .i_link_fall        (i_link_fall),
      .i_ports_up         (i_ports_up),
      .i_downstream       (i_downstream),
      .i_bridge_id        (i_bridge_id),
      .i_pme_turn_off     (i_pme_turn_off),
      .i_pme_turn_off_mask(i_pme_turn_off_mask),
      .i_head_valid       (i_head_valid),
      .i_head             (i_head),
      .o_intx_drop        (q_intx_drop),
      .o_intx_change      (q_intx_change),
      .o_pme_drop         (q_pme_drop),
      .o_intx_out_pin     (intx_out_pin),
      .i_take             (queue_take),
      .i_take_cls         (pick_queue_cls),
      .i_take_head        (pick_head),
      .i_take_pme         (pick_pme_drop),
      .i_slot_busy        (local_cfg_r.valid),
      .o_pme_load         (pme_load),
      .o_pme_tlp          (pme_tlp)
  );

  // Decide which heads may leave now
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_stale_ready[q] = i_head_valid[q] && i_head_stale[q];
      q_ready[q] = i_head_valid[q] && !i_head_stale[q] && i_link_up && i_head_met[q] &&
                   (q_credit_ok[q] || q_intx_drop[q] || q_pme_drop[q]);
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_class_ready[v] = q_ready[v*NUM_CLASSES+:NUM_CLASSES];
      vc_ready[v]       = |vc_class_ready[v];
    end
  end

  // Hold each local TLP in a register, so that its credit check starts from flops. A
  // PME_TO_Ack due in the cycle of a link fall is not held, because the fall clears it. The
  // ready to ins_cfg is kept off the link pin.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_cfg_r.valid  <= 1'b0;
      local_cong_r.valid <= 1'b0;
    end else begin
      if (!local_cfg_r.valid) begin
        local_cfg_r.valid <= pme_load ? !i_link_fall : i_local_cfg.valid;
      end else if (!i_link_up || (i_job_ready && pick_local && !pick_local_cong)) begin
        local_cfg_r.valid <= 1'b0;
      end
      if (!local_cong_r.valid) begin
        local_cong_r.valid <= i_local_cong.valid;
      end else if (!i_link_up || (i_job_ready && pick_local && pick_local_cong)) begin
        local_cong_r.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pme_load) begin
      local_cfg_r.cls    <= CLS_P;
      local_cfg_r.dwords <= 4'd4;
      local_cfg_r.data   <= pme_tlp;
      cfg_info           <= decode_header(pme_tlp);
    end else if (!local_cfg_r.valid) begin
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

  assign o_local_cfg_ready  = !local_cfg_r.valid && !pme_load;
  assign o_local_cong_ready = !local_cong_r.valid;

  // Map each local TLP to the VC of the TC in its own header
  assign cfg_vc  = i_tc_vc[local_cfg_r.data[22:20]];
  assign cong_vc = i_tc_vc[local_cong_r.data[22:20]];

  // Check credits of the local TLPs on both VCs and both classes, then select, so the
  // VC only drives the last multiplexer
  always_comb begin
    logic [NUM_VCS-1:0] cfg_fits_p;
    logic [NUM_VCS-1:0] cfg_fits_cpl;
    logic [NUM_VCS-1:0] cong_fits_p;
    logic [NUM_VCS-1:0] cong_fits_cpl;
    for (int v = 0; v < NUM_VCS; v++) begin
      logic hdr_p;
      logic hdr_cpl;
      hdr_p            = inf_hdr[v][POSTED] || hdr_fits(avail_hdr[v][POSTED], HDR_CRED_W'(1));
      hdr_cpl          = inf_hdr[v][COMPLETION] ||
                         hdr_fits(avail_hdr[v][COMPLETION], HDR_CRED_W'(1));
      cfg_fits_p[v]    = hdr_p && (inf_data[v][POSTED] ||
                         data_fits(left_data_r[v][POSTED],
                                   DATA_CRED_W'(cfg_info.data_credits) +
                                   DATA_CRED_W'(charge_data_r[v][POSTED])));
      cfg_fits_cpl[v]  = hdr_cpl && (inf_data[v][COMPLETION] ||
                         data_fits(left_data_r[v][COMPLETION],
                                   DATA_CRED_W'(cfg_info.data_credits) +
                                   DATA_CRED_W'(charge_data_r[v][COMPLETION])));
      cong_fits_p[v]   = hdr_p && (inf_data[v][POSTED] ||
                         data_fits(left_data_r[v][POSTED],
                                   DATA_CRED_W'(cong_info.data_credits) +
                                   DATA_CRED_W'(charge_data_r[v][POSTED])));
      cong_fits_cpl[v] = hdr_cpl && (inf_data[v][COMPLETION] ||
                         data_fits(left_data_r[v][COMPLETION],
                                   DATA_CRED_W'(cong_info.data_credits) +
                                   DATA_CRED_W'(charge_data_r[v][COMPLETION])));
    end
    cfg_fits  = local_cfg_r.valid && ((local_cfg_r.cls == CLS_P) ? cfg_fits_p[cfg_vc] :
                                                                  cfg_fits_cpl[cfg_vc]);
    cong_fits = local_cong_r.valid && ((local_cong_r.cls == CLS_P) ? cong_fits_p[cong_vc] :
                                                                    cong_fits_cpl[cong_vc]);
  end

  // Choose the VC by weighted round robin. A turn lasts twice the weight in TLPs, so
  // that a weight of one still lets a pair of TLPs go together.
  always_comb begin
    if (vc_ready[vc_cur_r]) begin
      pick_vc = vc_cur_r;
    end else begin
      pick_vc = ~vc_cur_r;
    end
  end

  // Work out from registers alone, for each VC, whether a pair fits in its turn and
  // whether one or two TLPs end the turn, so the pick only selects
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic [4:0] turn;
      logic [4:0] served;
      turn            = (i_vc_weight[v] == '0) ? 5'd2 : {i_vc_weight[v], 1'b0};
      served          = (VC_W'(v) == vc_cur_r) ? vc_served_r : 5'd0;
      vc_pair_room[v] = (turn - served) >= 5'd2;
      vc_turn_over[0][v] = (served + 5'd1) >= turn;
      vc_turn_over[1][v] = (served + 5'd2) >= turn;
    end
  end

  // The valid is not used
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_class_arb
    /* verilator lint_off PINCONNECTEMPTY */
    ins_rr_arb #(
        .N(NUM_CLASSES)
    ) u_class_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (vc_class_ready[v]),
        .i_advance  (vc_advance[v]),
        .o_grant    (vc_class_grant[v]),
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
    end else if (i_link_up && (cfg_fits || cong_fits)) begin
      pick_valid      = 1'b1;
      pick_local      = 1'b1;
      pick_local_cong = cong_fits && (!cfg_fits || local_turn_r);
    end else if (vc_ready != '0) begin
      pick_valid          = 1'b1;
      pick_queue_vc       = pick_vc;
      pick_queue_cls      = tlp_class_e'(vc_class_idx[pick_vc]);
      pick_queue          = QUEUE_W'(pick_vc * NUM_CLASSES + vc_class_idx[pick_vc]);
      vc_advance[pick_vc] = i_job_ready;
    end
  end

  // Select the picked queue's head and the TLP behind it
  always_comb begin
    pick_head        = '0;
    pick_second      = '0;
    pick_pair_ok     = 1'b0;
    pick_intx_drop   = 1'b0;
    pick_intx_change = 1'b0;
    pick_pme_drop    = 1'b0;
    pick_place       = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (pick_queue == QUEUE_W'(unsigned'(q))) begin
        pick_place       = i_head_place[q];
        pick_head        = i_head[q];
        pick_second      = i_second[q];
        pick_pair_ok     = q_pair_ok[q];
        pick_intx_drop   = q_intx_drop[q];
        pick_intx_change = q_intx_change[q];
        pick_pme_drop    = q_pme_drop[q];
      end
    end
  end

  // A local pick leaves queue 0's drop flags behind, or its TLP would be dropped with them
  assign pick_drop = !pick_local && (pick_intx_drop || pick_pme_drop);
  assign pick_pair = pick_valid && !pick_local && !pick_discard && pick_pair_ok &&
                     vc_pair_room[pick_vc];
  assign pick_charge = i_job_ready && pick_valid && !pick_discard && !pick_drop && !i_link_fall;
  assign queue_take  = i_job_ready && pick_valid && !pick_local && !pick_discard;

  // Hand the pick to the output stage
  assign intx_code = (pick_head.intx_assert ? MSG_ASSERT_INTA : MSG_DEASSERT_INTA) +
                     8'(intx_out_pin[pick_queue_vc]);

  always_comb begin
    o_job = '{
        local_tlp: pick_local,
        queue_id: pick_queue,
        place: pick_place,
        cls: pick_queue_cls,
        ncells: pick_head.ncells,
        dwords: '0,
        pair: pick_pair,
        ncells_b: pick_second.ncells,
        discard: pick_discard || i_link_fall || pick_drop,
        silent: pick_drop && !pick_discard,
        edit: pick_intx_change && !pick_discard,
        code: intx_code
    };
    o_job_data = '0;
    if (pick_local) begin
      o_job.ncells = NCELLS_W'(1);
      o_job.pair   = 1'b0;
      o_job.edit   = 1'b0;
      o_job.silent = 1'b0;
      if (pick_local_cong) begin
        o_job.cls    = local_cong_r.cls;
        o_job.dwords = TLP_DW_W'(local_cong_r.dwords);
        o_job_data   = local_cong_r.data;
      end else begin
        o_job.cls    = local_cfg_r.cls;
        o_job.dwords = TLP_DW_W'(local_cfg_r.dwords);
        o_job_data   = local_cfg_r.data;
      end
    end
  end

  // Pop the picked queue from one-hot grants, so the pick is never encoded and decoded
  // again on its way to the queue counters
  always_comb begin
    logic [NUM_QUEUES-1:0] stale_first;
    logic                  queue_turn;
    stale_first = q_stale_ready & (~q_stale_ready + 1'b1);
    queue_turn  = (q_stale_ready == '0) && !(i_link_up && (cfg_fits || cong_fits));
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_picked[q] = (q_stale_ready != '0) ? stale_first[q] :
                    queue_turn && (pick_vc == VC_W'(q / NUM_CLASSES)) &&
                    vc_class_grant[q/NUM_CLASSES][q%NUM_CLASSES];
      o_desc_pops[q] = '0;
      if (i_job_ready && q_picked[q]) begin
        o_desc_pops[q] = ((q_stale_ready == '0) && q_pair_ok[q] &&
                          vc_pair_room[q/NUM_CLASSES]) ? 2'd2 : 2'd1;
      end
    end
  end

  // Local TLPs held while the link is down are dropped
  assign o_local_dropped = i_link_up ? 3'd0 : 3'(local_cfg_r.valid) + 3'(local_cong_r.valid);

  // Update scheduling state on a pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vc_cur_r     <= '0;
      vc_served_r  <= '0;
      local_turn_r <= 1'b0;
    end else if (i_job_ready && pick_valid) begin
      if (pick_local) begin
        local_turn_r <= !pick_local_cong;
      end else if (!pick_discard) begin
        logic [4:0] served;
        served = ((pick_vc == vc_cur_r) ? vc_served_r : 5'd0) + (pick_pair ? 5'd2 : 5'd1);
        if (vc_turn_over[pick_pair][pick_vc]) begin
          vc_cur_r    <= ~pick_vc;
          vc_served_r <= '0;
        end else begin
          vc_cur_r    <= pick_vc;
          vc_served_r <= served;
        end
      end
    end
  end

  // Charge link credits. The pick only selects the amount, which is added a cycle later.
  // A queue's charge follows its one-hot grant, so the pick is not encoded on the way.
  always_comb begin
    tlp_class_e                   local_cls;
    logic                         local_vc;
    logic       [   CHARGE_W-1:0] local_need;
    local_cls  = pick_local_cong ? local_cong_r.cls : local_cfg_r.cls;
    local_vc   = pick_local_cong ? cong_vc : cfg_vc;
    local_need = CHARGE_W'(pick_local_cong ? cong_info.data_credits : cfg_info.data_credits);
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [QUEUE_W-1:0] q;
        logic               from_queue;
        logic               from_local;
        logic               as_pair;
        q          = QUEUE_W'(v * NUM_CLASSES + c);
        from_queue = i_job_ready && q_picked[q] && (q_stale_ready == '0) && !q_intx_drop[q] &&
                     !q_pme_drop[q] && !i_link_fall;
        as_pair    = q_pair_ok[q] && vc_pair_room[v];
        from_local = pick_charge && pick_local && (local_vc == VC_W'(v)) &&
                     (local_cls == tlp_class_e'(c));
        charge_hdr_nxt[v][c]  = '0;
        charge_data_nxt[v][c] = '0;
        if (from_queue && as_pair) begin
          charge_hdr_nxt[v][c]  = 2'd2;
          charge_data_nxt[v][c] = CHARGE_W'(q_need_pair[q]);
        end else if (from_queue) begin
          charge_hdr_nxt[v][c]  = 2'd1;
          charge_data_nxt[v][c] = CHARGE_W'(q_need[q]);
        end else if (from_local) begin
          charge_hdr_nxt[v][c]  = 2'd1;
          charge_data_nxt[v][c] = local_need;
        end
        cc_hdr_nxt[v][c]  = cc_hdr_r[v][c] + HDR_CRED_W'(charge_hdr_r[v][c]);
        cc_data_nxt[v][c] = cc_data_r[v][c] + DATA_CRED_W'(charge_data_r[v][c]);
      end
    end
  end

  // Start the credit counts again at every rising link
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_rise) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          cc_hdr_r[v][c]      <= '0;
          cc_data_r[v][c]     <= '0;
          charge_hdr_r[v][c]  <= '0;
          charge_data_r[v][c] <= '0;
          left_hdr_r[v][c]    <= i_rst_n ? limit_hdr[v][c] : '0;
          left_data_r[v][c]   <= i_rst_n ? limit_data[v][c] : '0;
        end
      end
    end else begin
      cc_hdr_r      <= cc_hdr_nxt;
      cc_data_r     <= cc_data_nxt;
      charge_hdr_r  <= charge_hdr_nxt;
      charge_data_r <= charge_data_nxt;
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          left_hdr_r[v][c]  <= limit_hdr[v][c] - cc_hdr_nxt[v][c];
          left_data_r[v][c] <= limit_data[v][c] - cc_data_nxt[v][c];
        end
      end
    end
  end


`ifndef SYNTHESIS
  a_pair_from_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_pair |-> pick_valid && !pick_local && !pick_discard && pick_pair_ok);
  a_local_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_local_cfg.valid && !o_local_cfg_ready |=> i_local_cfg.valid);
  a_charge_of_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_charge && !pick_local |-> (charge_hdr_nxt[pick_queue_vc][pick_queue_cls] ==
                                    (pick_pair ? 2'd2 : 2'd1)));
  a_picked_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid && !pick_local |-> q_picked == (NUM_QUEUES'(1) << pick_queue));
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_pop_checks
    a_pop_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_desc_pops[q] != '0) |-> i_head_valid[q] && (i_head_met[q] || i_head_stale[q]));
  end
`endif

endmodule
