// Ingress buffer
module ins_ibuf
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [PORT_W-1:0] i_port_id,

    // From ins_rx
    input  rx_cell_t    i_cell      [CELLS_PER_BEAT],
    input  rx_desc_t    i_desc      [      NUM_SEGS],
    output credit_ret_t o_credit_ret[       NUM_VCS][NUM_CLASSES],

    // Enqueue to ins_seq, ready TLPs back from it
    output voq_desc_t   o_enq  [NUM_SEGS],
    input  ready_push_t i_ready[NUM_SEGS],

    // Plane connections
    output logic  [ NUM_PORTS-1:0] o_plane_req       [NUM_PLANES],
    output logic  [  NCELLS_W-1:0] o_plane_req_cells [NUM_PLANES][NUM_PORTS],
    input  logic  [NUM_PLANES-1:0] i_plane_grant,
    input  logic  [    PORT_W-1:0] i_plane_grant_dst [NUM_PLANES],
    output cell_t                  o_plane_cell      [NUM_PLANES],
    input  logic  [NUM_PLANES-1:0] i_plane_cell_ready,
    output logic  [NUM_PLANES-1:0] o_plane_empty,

    // Local queues read by ins_cfg
    output local_head_t o_local_p,
    output local_head_t o_local_np,
    input  logic        i_local_p_pop,
    input  logic        i_local_np_pop
);

  localparam int ADDR_W = IBUF_ADDR_W;
  localparam int BANK_DEPTH = IBUF_CELLS / IBUF_BANKS;
  localparam int READS = 2 * NUM_PLANES + 1;
  localparam int LOCAL_READ = 2 * NUM_PLANES;
  localparam int PAIR_FREES = NUM_SEGS * MAX_TLP_CELLS;
  localparam int FREES = PAIR_FREES + 2 + 3 * NUM_PLANES;
  localparam int COPIES_W = $clog2(MAX_PORTS + 1);
  localparam int CREDIT_EVENTS = 2 * NUM_PLANES + 2;
  localparam int SUM_LEAVES = 1 << $clog2(CREDIT_EVENTS);
  localparam int TAGS = IBUF_TAGS;
  localparam int DESC_W = $bits(ibuf_desc_t);
  localparam int META_W = $bits(cell_meta_t);
  localparam int PLANE_IDX_W = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;

  // Cell buffer ports
  logic        [CELLS_PER_BEAT-1:0]                           wr_valid;
  logic        [        CELL_W-1:0]                           wr_data         [CELLS_PER_BEAT];
  logic        [        ADDR_W-1:0]                           wr_addr         [CELLS_PER_BEAT];
  logic        [         READS-1:0]                           rd_valid;
  logic        [        ADDR_W-1:0]                           rd_addr         [         READS];
  logic        [         READS-1:0]                           rd_grant;
  logic        [         READS-1:0]                           rd_data_valid;
  logic        [        CELL_W-1:0]                           rd_data         [         READS];
  logic        [         FREES-1:0]                           free_valid;
  logic        [        ADDR_W-1:0]                           free_addr       [         FREES];
  logic        [         FREES-1:0]                           free_valid_r;
  logic        [        ADDR_W-1:0]                           free_addr_r     [         FREES];

  // Pairing
  logic        [      NUM_SEGS-1:0]                           pair_valid;
  rx_desc_t                                                   pair_desc       [      NUM_SEGS];
  logic        [        ADDR_W-1:0]                           pair_id         [      NUM_SEGS];
  logic        [ MAX_TLP_CELLS-1:0][ADDR_W-1:0]               pair_cells      [      NUM_SEGS];
  logic        [    PAIR_FREES-1:0]                           pair_free_valid;
  logic        [        ADDR_W-1:0]                           pair_free_addr  [    PAIR_FREES];
  logic        [      NUM_SEGS-1:0]                           fwd_valid;
  logic        [      NUM_SEGS-1:0]                           local_valid;
  logic        [      NUM_SEGS-1:0]                           local_np;

  // Descriptors and broadcast slots
  logic        [      NUM_SEGS-1:0]                           desc_we;
  logic        [      NUM_SEGS-1:0]                           bank_we;
  logic        [    DESC_TAG_W-2:0]                           bank_waddr      [      NUM_SEGS];
  ibuf_desc_t                                                 bank_wdata      [      NUM_SEGS];
  logic        [    DESC_TAG_W-1:0]                           desc_tag        [      NUM_SEGS];
  ibuf_desc_t                                                 desc_wdata      [      NUM_SEGS];
  logic        [        DESC_W-1:0]                           desc_rdata      [      NUM_SEGS];
  logic                                                       copies_we;
  logic        [   IBUF_SLOT_W-1:0]                           copies_slot;
  logic        [      COPIES_W-1:0]                           copies;
  logic        [      COPIES_W-1:0]                           slot_count_r    [IBUF_BCAST_SLOTS];
  logic        [IBUF_BCAST_SLOTS-1:0]                         slot_busy;

  // Metadata pushed by ins_seq, one bank per push lane
  logic        [        META_W-1:0]                           meta_rdata      [      NUM_SEGS];

  // Fetch arbitration per bank
  logic        [    NUM_PLANES-1:0]                           desc_req;
  logic        [    NUM_PLANES-1:0]                           desc_ahead;
  logic        [    NUM_PLANES-1:0]                           meta_ahead;
  logic        [    DESC_TAG_W-1:0]                           desc_req_tag    [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]                           desc_grant;
  logic        [    NUM_PLANES-1:0]                           desc_bank_r;
  logic        [    NUM_PLANES-1:0]                           meta_req;
  logic        [    DESC_TAG_W-1:0]                           meta_req_tag    [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]                           meta_req_lane;
  logic        [    NUM_PLANES-1:0]                           meta_grant;
  logic        [    NUM_PLANES-1:0]                           meta_bank_r;
  logic        [   PLANE_IDX_W-1:0]                           desc_prio_r     [      NUM_SEGS];
  logic        [   PLANE_IDX_W-1:0]                           meta_prio_r     [      NUM_SEGS];
  logic        [      NUM_SEGS-1:0]                           desc_re;
  logic        [    DESC_TAG_W-2:0]                           desc_raddr      [      NUM_SEGS];
  logic        [      NUM_SEGS-1:0]                           meta_re;
  logic        [    DESC_TAG_W-1:0]                           meta_raddr      [      NUM_SEGS];
  logic        [   PLANE_IDX_W-1:0]                           desc_winner     [      NUM_SEGS];
  logic        [    NUM_PLANES-1:0]                           desc_pick       [      NUM_SEGS];
  logic        [    NUM_PLANES-1:0]                           meta_pick       [      NUM_SEGS];
  logic        [   PLANE_IDX_W-1:0]                           meta_winner     [      NUM_SEGS];

  // Grants and readers
  logic        [    DESC_TAG_W-1:0]                           grant_tag       [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]                           grant_lane;
  logic        [      NCELLS_W-1:0]                           grant_cells     [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]                           spec_valid;
  logic        [        PORT_W-1:0]                           spec_dst        [    NUM_PLANES];
  logic        [    DESC_TAG_W-1:0]                           spec_tag        [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]                           spec_lane;
  logic        [    NUM_PLANES-1:0]                           lists_empty;
  logic        [    NUM_PLANES-1:0]                           reader_empty;
  logic        [               1:0]                           reader_free     [    NUM_PLANES];
  logic        [        ADDR_W-1:0]                           reader_free_addr[    NUM_PLANES] [2];
  logic        [    NUM_PLANES-1:0]                           drain_free;
  logic        [        ADDR_W-1:0]                           drain_free_addr [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]                           tag_free;
  logic        [    DESC_TAG_W-1:0]                           tag_free_tag    [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]                           copy_done;
  logic        [   IBUF_SLOT_W-1:0]                           copy_slot       [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]                           copy_last;
  logic        [      COPIES_W-1:0]                           copy_left       [    NUM_PLANES];

  // Credit events
  logic        [ CREDIT_EVENTS-1:0]                           credit_valid;
  logic        [          VC_W-1:0]                           credit_vc       [ CREDIT_EVENTS];
  tlp_class_e                                                 credit_cls      [ CREDIT_EVENTS];
  logic        [   TLP_DCRED_W-1:0]                           credit_data     [ CREDIT_EVENTS];
  credit_ret_t                                                credit_ret_r    [       NUM_VCS] [NUM_CLASSES];

  // Local queues
  logic        [               1:0]                           local_free;
  logic        [        ADDR_W-1:0]                           local_free_addr [             2];

  // Write cells as they arrive
  always_comb begin
    for (int w = 0; w < CELLS_PER_BEAT; w++) begin
      wr_valid[w] = i_cell[w].valid;
      wr_data[w]  = i_cell[w].data;
    end
  end

  // The free count is checked against the margin inside the cell buffer
  /* verilator lint_off PINCONNECTEMPTY */
  ins_cellbuf #(
      .BANKS     (IBUF_BANKS),
      .BANK_DEPTH(BANK_DEPTH),
      .WRITES    (CELLS_PER_BEAT),
      .READS     (READS),
      .FREES     (FREES),
      .DATA_W    (CELL_W),
      .LANE_BANKS(1'b1)
  ) u_cells (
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
      .i_free_valid   (free_valid_r),
      .i_free_addr    (free_addr_r),
      .o_free_cells   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Collect cell addresses and pair them with descriptors
  ins_ibuf_write u_write (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cell      (i_cell),
      .i_desc      (i_desc),
      .i_wr_addr   (wr_addr),
      .o_pair_valid(pair_valid),
      .o_pair_desc (pair_desc),
      .o_pair_id   (pair_id),
      .o_pair_cells(pair_cells),
      .o_free_valid(pair_free_valid),
      .o_free_addr (pair_free_addr)
  );

  // Sort paired TLPs by action
  always_comb begin
    for (int p = 0; p < NUM_SEGS; p++) begin
      fwd_valid[p]   = pair_valid[p] &&
                       (pair_desc[p].action == ACT_FWD || pair_desc[p].action == ACT_BCAST);
      local_valid[p] = pair_valid[p] &&
                       (pair_desc[p].action == ACT_LOCAL || pair_desc[p].action == ACT_UR);
      local_np[p] = (pair_desc[p].action == ACT_UR) || (pair_desc[p].cls != CLS_P);
    end
  end

  // Enqueue to ins_seq
  ins_ibuf_enq #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_enq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_id     (i_port_id),
      .i_valid       (fwd_valid),
      .i_desc        (pair_desc),
      .i_cells       (pair_cells),
      .o_enq         (o_enq),
      .o_desc_we     (desc_we),
      .o_desc_tag    (desc_tag),
      .o_desc        (desc_wdata),
      .o_copies_we   (copies_we),
      .o_copies_slot (copies_slot),
      .o_copies      (copies),
      .i_slot_busy   (slot_busy),
      .i_tag_free    (tag_free),
      .i_tag_free_tag(tag_free_tag)
  );

  // Plane index a number of steps after another, wrapping at NUM_PLANES
  function automatic logic [PLANE_IDX_W-1:0] next_plane(input logic [PLANE_IDX_W-1:0] from,
                                                         input int step);
    int sum;
    sum = int'(from) + step;
    if (sum >= NUM_PLANES) begin
      sum = sum - NUM_PLANES;
    end
    return PLANE_IDX_W'(sum);
  endfunction

  // Pick one fetch per bank, rotating priority among the readers. Fetches for granted TLPs
  // go first, and fetches ahead take a bank that none of them wants. Both picks are one-hot
  // and made side by side, so the address mux follows them directly.
  function automatic logic [NUM_PLANES-1:0] rotate_pick(input logic [NUM_PLANES-1:0] req,
                                                         input logic [PLANE_IDX_W-1:0] prio);
    logic [NUM_PLANES-1:0] pick;
    logic                  found;
    pick  = '0;
    found = 1'b0;
    for (int step = 0; step < NUM_PLANES; step++) begin
      logic [PLANE_IDX_W-1:0] cand;
      cand = next_plane(prio, step);
      if (!found && req[cand]) begin
        pick[cand] = 1'b1;
        found      = 1'b1;
      end
    end
    return pick;
  endfunction

  always_comb begin
    for (int b = 0; b < NUM_SEGS; b++) begin
      logic [NUM_PLANES-1:0] first_desc;
      logic [NUM_PLANES-1:0] first_meta;
      logic [NUM_PLANES-1:0] any_desc;
      logic [NUM_PLANES-1:0] any_meta;
      logic [NUM_PLANES-1:0] pick_desc;
      logic [NUM_PLANES-1:0] pick_meta;
      for (int k = 0; k < NUM_PLANES; k++) begin
        any_desc[k]   = desc_req[k] && (int'(desc_req_tag[k][0]) == b);
        any_meta[k]   = meta_req[k] && (int'(meta_req_lane[k]) == b);
        first_desc[k] = any_desc[k] && !desc_ahead[k];
        first_meta[k] = any_meta[k] && !meta_ahead[k];
      end
      pick_desc = (first_desc != '0) ? rotate_pick(first_desc, desc_prio_r[b]) :
                                       rotate_pick(any_desc, desc_prio_r[b]);
      pick_meta = (first_meta != '0) ? rotate_pick(first_meta, meta_prio_r[b]) :
                                       rotate_pick(any_meta, meta_prio_r[b]);
      desc_pick[b]  = pick_desc;
      meta_pick[b]  = pick_meta;
      desc_re[b]    = (any_desc != '0);
      meta_re[b]    = (any_meta != '0);
      desc_raddr[b] = '0;
      meta_raddr[b] = '0;
      desc_winner[b] = '0;
      meta_winner[b] = '0;
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (pick_desc[k]) begin
          desc_raddr[b]  = desc_raddr[b] | (DESC_TAG_W - 1)'(ibuf_tag_fold(desc_req_tag[k]) >> 1);
          desc_winner[b] = desc_winner[b] | PLANE_IDX_W'(k);
        end
        if (pick_meta[k]) begin
          meta_raddr[b]  = meta_raddr[b] | ibuf_tag_fold(meta_req_tag[k]);
          meta_winner[b] = meta_winner[b] | PLANE_IDX_W'(k);
        end
      end
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      desc_grant[k] = desc_pick[desc_req_tag[k][0]][k];
      meta_grant[k] = meta_pick[meta_req_lane[k]][k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_SEGS; b++) begin
        desc_prio_r[b] <= '0;
        meta_prio_r[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NUM_SEGS; b++) begin
        if (desc_re[b]) begin
          desc_prio_r[b] <= next_plane(desc_winner[b], 1);
        end
        if (meta_re[b]) begin
          meta_prio_r[b] <= next_plane(meta_winner[b], 1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      desc_bank_r[k] <= desc_req_tag[k][0];
      meta_bank_r[k] <= meta_req_lane[k];
    end
  end

  // Route each descriptor write to the bank of its tag's parity
  always_comb begin
    for (int b = 0; b < NUM_SEGS; b++) begin
      bank_we[b]    = 1'b0;
      bank_waddr[b] = '0;
      bank_wdata[b] = desc_wdata[0];
      for (int p = 0; p < NUM_SEGS; p++) begin
        if (desc_we[p] && (int'(desc_tag[p][0]) == b)) begin
          bank_we[b]    = 1'b1;
          bank_waddr[b] = (DESC_TAG_W - 1)'(ibuf_tag_fold(desc_tag[p]) >> 1);
          bank_wdata[b] = desc_wdata[p];
        end
      end
    end
  end

  // Descriptor banks by tag parity, metadata banks by push lane
  for (genvar b = 0; b < NUM_SEGS; b++) begin : g_store
    ins_ram_2p #(
        .DEPTH(TAGS / 2),
        .WIDTH(DESC_W)
    ) u_desc (
        .i_clk  (i_clk),
        .i_re   (desc_re[b]),
        .i_raddr(desc_raddr[b]),
        .o_rdata(desc_rdata[b]),
        .i_we   (bank_we[b]),
        .i_waddr(bank_waddr[b]),
        .i_wdata(bank_wdata[b])
    );

    ins_ram_2p #(
        .DEPTH(TAGS),
        .WIDTH(META_W)
    ) u_meta (
        .i_clk  (i_clk),
        .i_re   (meta_re[b]),
        .i_raddr(meta_raddr[b]),
        .o_rdata(meta_rdata[b]),
        .i_we   (i_ready[b].valid),
        .i_waddr(ibuf_tag_fold(i_ready[b].tag)),
        .i_wdata(i_ready[b].meta)
    );
  end

  // Ready lists and plane requests
  ins_ibuf_ready #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_ready (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ready          (i_ready),
      .o_plane_req      (o_plane_req),
      .o_plane_req_cells(o_plane_req_cells),
      .i_plane_grant    (i_plane_grant),
      .i_plane_grant_dst(i_plane_grant_dst),
      .o_grant_tag      (grant_tag),
      .o_grant_lane     (grant_lane),
      .o_grant_cells    (grant_cells),
      .o_spec_valid     (spec_valid),
      .o_spec_dst       (spec_dst),
      .o_spec_tag       (spec_tag),
      .o_spec_lane      (spec_lane),
      .o_lists_empty    (lists_empty)
  );

  // One reader per plane, on two read ports
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_reader
    logic       [       VC_W-1:0] credit_vc_k  [2];
    tlp_class_e                   credit_cls_k [2];
    logic       [TLP_DCRED_W-1:0] credit_data_k[2];
    logic       [            1:0] credit_bits;
    logic       [            1:0] rd_valid_k;
    logic       [     ADDR_W-1:0] rd_addr_k    [2];
    logic       [     CELL_W-1:0] rd_data_k    [2];

    ins_ibuf_reader u_reader (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_grant        (i_plane_grant[k]),
        .i_grant_tag    (grant_tag[k]),
        .i_grant_lane   (grant_lane[k]),
        .i_grant_cells  (grant_cells[k]),
        .i_grant_dst    (i_plane_grant_dst[k]),
        .i_spec_valid   (spec_valid[k]),
        .i_spec_dst     (spec_dst[k]),
        .i_spec_tag     (spec_tag[k]),
        .i_spec_lane    (spec_lane[k]),
        .o_desc_req     (desc_req[k]),
        .o_desc_ahead   (desc_ahead[k]),
        .o_desc_tag     (desc_req_tag[k]),
        .i_desc_grant   (desc_grant[k]),
        .i_desc         (ibuf_desc_t'(desc_rdata[desc_bank_r[k]])),
        .o_meta_req     (meta_req[k]),
        .o_meta_ahead   (meta_ahead[k]),
        .o_meta_tag     (meta_req_tag[k]),
        .o_meta_lane    (meta_req_lane[k]),
        .i_meta_grant   (meta_grant[k]),
        .i_meta         (cell_meta_t'(meta_rdata[meta_bank_r[k]])),
        .o_rd_valid     (rd_valid_k),
        .o_rd_addr      (rd_addr_k),
        .i_rd_grant     (rd_grant[2*k+:2]),
        .i_rd_data_valid(rd_data_valid[2*k+:2]),
        .i_rd_data      (rd_data_k),
        .o_cell         (o_plane_cell[k]),
        .i_cell_ready   (i_plane_cell_ready[k]),
        .o_free_valid   (reader_free[k]),
        .o_free_addr    (reader_free_addr[k]),
        .o_drain_valid  (drain_free[k]),
        .o_drain_addr   (drain_free_addr[k]),
        .o_tag_free     (tag_free[k]),
        .o_tag_free_tag (tag_free_tag[k]),
        .o_copy_done    (copy_done[k]),
        .o_copy_slot    (copy_slot[k]),
        .i_copy_last    (copy_last[k]),
        .o_credit_valid (credit_bits),
        .o_credit_vc    (credit_vc_k),
        .o_credit_cls   (credit_cls_k),
        .o_credit_data  (credit_data_k),
        .o_empty        (reader_empty[k])
    );

    for (genvar l = 0; l < 2; l++) begin : g_port
      assign rd_valid[2*k+l] = rd_valid_k[l];
      assign rd_addr[2*k+l]  = rd_addr_k[l];
      assign rd_data_k[l]    = rd_data[2*k+l];
    end

    for (genvar c = 0; c < 2; c++) begin : g_credit
      assign credit_valid[2*k+c] = credit_bits[c];
      assign credit_vc[2*k+c]    = credit_vc_k[c];
      assign credit_cls[2*k+c]   = credit_cls_k[c];
      assign credit_data[2*k+c]  = credit_data_k[c];
    end
  end

  // Count down broadcast copies; the last reader to finish frees the TLP
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      int   same;
      logic first_of_slot;
      same          = 0;
      first_of_slot = 1'b1;
      for (int j = 0; j < NUM_PLANES; j++) begin
        if (copy_done[j] && (copy_slot[j] == copy_slot[k])) begin
          same = same + 1;
          if (j < k) begin
            first_of_slot = 1'b0;
          end
        end
      end
      copy_left[k] = slot_count_r[copy_slot[k]] - COPIES_W'(same);
      copy_last[k] = copy_done[k] && (copy_left[k] == '0) && first_of_slot;
    end
    for (int q = 0; q < IBUF_BCAST_SLOTS; q++) begin
      slot_busy[q] = (slot_count_r[q] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < IBUF_BCAST_SLOTS; q++) begin
        slot_count_r[q] <= '0;
      end
    end else begin
      if (copies_we) begin
        slot_count_r[copies_slot] <= copies;
      end
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (copy_done[k]) begin
          slot_count_r[copy_slot[k]] <= copy_left[k];
        end
      end
    end
  end

  // Local queues
  ins_ibuf_local u_local (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (local_valid),
      .i_push_np      (local_np),
      .i_push_id      (pair_id),
      .i_push_desc    (pair_desc),
      .o_rd_valid     (rd_valid[LOCAL_READ]),
      .o_rd_addr      (rd_addr[LOCAL_READ]),
      .i_rd_grant     (rd_grant[LOCAL_READ]),
      .i_rd_data_valid(rd_data_valid[LOCAL_READ]),
      .i_rd_data      (rd_data[LOCAL_READ]),
      .o_local_p      (o_local_p),
      .o_local_np     (o_local_np),
      .i_local_p_pop  (i_local_p_pop),
      .i_local_np_pop (i_local_np_pop),
      .o_free_valid   (local_free),
      .o_free_addr    (local_free_addr),
      .o_credit_valid (credit_valid[2*NUM_PLANES+:2]),
      .o_credit_vc    (credit_vc[2*NUM_PLANES:2*NUM_PLANES+1]),
      .o_credit_cls   (credit_cls[2*NUM_PLANES:2*NUM_PLANES+1]),
      .o_credit_data  (credit_data[2*NUM_PLANES:2*NUM_PLANES+1])
  );

  // Gather the free lanes
  always_comb begin
    for (int f = 0; f < PAIR_FREES; f++) begin
      free_valid[f] = pair_free_valid[f];
      free_addr[f]  = pair_free_addr[f];
    end
    for (int q = 0; q < 2; q++) begin
      free_valid[PAIR_FREES+q] = local_free[q];
      free_addr[PAIR_FREES+q]  = local_free_addr[q];
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      free_valid[PAIR_FREES+2+3*k]   = reader_free[k][0];
      free_addr[PAIR_FREES+2+3*k]    = reader_free_addr[k][0];
      free_valid[PAIR_FREES+2+3*k+1] = reader_free[k][1];
      free_addr[PAIR_FREES+2+3*k+1]  = reader_free_addr[k][1];
      free_valid[PAIR_FREES+2+3*k+2] = drain_free[k];
      free_addr[PAIR_FREES+2+3*k+2]  = drain_free_addr[k];
    end
  end

  // Register frees. Reads are granted after the same cycle's writes are placed, and counting
  // their frees in that cycle too does not fit the clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= '0;
    end else begin
      free_valid_r <= free_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    free_addr_r <= free_addr;
  end

  // Sum credit returns per VC and class in the cycle the TLP leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          credit_ret_r[v][c] <= '0;
        end
      end
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          logic [CREDIT_EVENTS-1:0] hit;
          logic [   RET_DATA_W-1:0] part [SUM_LEAVES];
          for (int x = 0; x < SUM_LEAVES; x++) begin
            part[x] = '0;
          end
          for (int x = 0; x < CREDIT_EVENTS; x++) begin
            hit[x]  = credit_valid[x] && (int'(credit_vc[x]) == v) && (int'(credit_cls[x]) == c);
            part[x] = hit[x] ? RET_DATA_W'(credit_data[x]) : '0;
          end

          // Add the data credits as a tree
          for (int level = SUM_LEAVES / 2; level >= 1; level = level / 2) begin
            for (int x = 0; x < level; x++) begin
              part[x] = part[2*x] + part[2*x+1];
            end
          end
          credit_ret_r[v][c].hdr  <= RET_HDR_W'($countones(hit));
          credit_ret_r[v][c].data <= part[0];
        end
      end
    end
  end

  assign o_credit_ret = credit_ret_r;

  // A plane sees the port empty only when no list, push or reader holds anything for it
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      logic pushed;
      pushed = 1'b0;
      for (int p = 0; p < NUM_SEGS; p++) begin
        if (i_ready[p].valid && (int'(i_ready[p].plane) == k)) begin
          pushed = 1'b1;
        end
      end
      o_plane_empty[k] = lists_empty[k] && reader_empty[k] && !pushed;
    end
  end

`ifndef SYNTHESIS
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_copy_checks
    a_copy_count_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_done[k] |-> (slot_count_r[copy_slot[k]] != '0));
  end
  a_desc_banks_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (desc_we[0] && desc_we[1]) |-> (desc_tag[0][0] != desc_tag[1][0]));
  a_desc_lane1_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_we[1] |-> desc_tag[1][0]);
  a_slot_free_on_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    copies_we |-> (slot_count_r[copies_slot] == '0));
`endif

endmodule
