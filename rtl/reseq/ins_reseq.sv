// Egress reorder buffer
module ins_reseq
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [PORT_W-1:0] i_port_id,

    // Reservations from every ingress
    input  resv_req_t i_resv_req[NUM_PORTS],
    output resv_rsp_t o_resv_rsp[NUM_PORTS],

    // Cells from the planes
    input  cell_t                  i_cell        [NUM_PLANES],
    output logic  [NUM_PLANES-1:0] o_plane_credit,

    // Release to ins_tx
    input  logic  [DEPTH_W-1:0] i_tx_room      [       NUM_VCS][NUM_CLASSES],
    output cell_t               o_tx_cell      [CELLS_PER_BEAT],
    input  logic                i_tx_cell_ready,

    // Congestion inputs
    output logic         [DEPTH_W-1:0] o_depth [NUM_VCS],
    output cong_sample_t               o_sample
);

  // Buffer shape
  localparam int BANKS = 8;
  localparam int BANK_DEPTH = RESEQ_CELLS / BANKS;
  localparam int SLOT_W = $clog2(RESEQ_CELLS);
  localparam int RELEASES = 2;
  localparam int COPY_DEPTH = 8;
  localparam int SENT_W = $clog2(CELLS_PER_BEAT + 1);
  localparam int COPY_CNT_W = $clog2(COPY_DEPTH + 1);
  localparam int FREE_W = $clog2(RESEQ_CELLS + 1);
  localparam int INDEX_W = $clog2(MAX_TLP_CELLS);
  localparam int SKID_CNT_W = $clog2(PLANE_CREDITS + 1);
  localparam int IDX_W = $clog2(NUM_PORTS);
  localparam int KIND_EARLY = 3;
  localparam int LIST_IDX_W = IDX_W + VC_W + 2;

  // Everything outside the source floors is shared, because writers wait for banks
  localparam int SPARE_CELLS = RESEQ_CELLS - NUM_PORTS * RESEQ_FLOOR;
  localparam int SHARED_CELLS = (SPARE_CELLS < RESEQ_SHARED) ? SPARE_CELLS : RESEQ_SHARED;

  typedef struct packed {
    logic              first;
    logic              last;
    cell_meta_t        meta;
    logic [CELL_W-1:0] data;
  } skid_t;

  // What the copy needs of a TLP beyond its list fields: the addresses of its first cell and
  // of the cells after it but the last, whose address is the TLP's slot
  typedef struct packed {
    logic [SLOT_W-1:0]                    first;
    logic [MAX_TLP_CELLS-3:0][SLOT_W-1:0] cells;
    logic                                 ro;
    logic                                 ido;
    logic                                 pool;
    logic [TLP_DW_W-1:0]                  dwords;
  } desc_t;

  typedef struct packed {
    logic              valid;
    logic              first;
    tlp_class_e        cls;
    logic [VC_W-1:0]   vc;
    logic [PORT_W-1:0] src;
    logic [RID_W-1:0]  rid;
  } arrival_t;

  // Skid FIFOs in front of the buffer
  skid_t                             skid_head     [    NUM_PLANES];
  skid_t                             offer         [    NUM_PLANES];
  logic         [    NUM_PLANES-1:0] offer_met;
  logic         [    LIST_IDX_W-1:0] offer_index   [    NUM_PLANES];
  logic         [    NUM_PLANES-1:0] skid_push;
  logic         [    NUM_PLANES-1:0] skid_pop;
  logic         [    NUM_PLANES-1:0] skid_empty;
  logic         [    NUM_PLANES-1:0] skid_full;
  logic         [    SKID_CNT_W-1:0] skid_count    [    NUM_PLANES];
  logic         [    NUM_PLANES-1:0] credit_r;
  logic         [    NUM_PLANES-1:0] plane_hold;
  logic         [    NUM_PLANES-1:0] offered_r;
  arrival_t                          arrival_r     [    NUM_PLANES];

  // Buffer ports
  logic         [    NUM_PLANES-1:0] wr_valid;
  logic         [        CELL_W-1:0] wr_data       [    NUM_PLANES];
  logic         [    NUM_PLANES-1:0] wr_taken;
  logic         [        SLOT_W-1:0] wr_addr       [    NUM_PLANES];
  logic         [CELLS_PER_BEAT-1:0] rd_valid;
  logic         [        SLOT_W-1:0] rd_addr       [CELLS_PER_BEAT];
  logic         [CELLS_PER_BEAT-1:0] rd_grant;
  logic         [CELLS_PER_BEAT-1:0] rd_data_valid;
  logic         [        CELL_W-1:0] rd_data       [CELLS_PER_BEAT];
  logic         [CELLS_PER_BEAT-1:0] free_valid;
  logic         [        SLOT_W-1:0] free_addr     [CELLS_PER_BEAT];
  logic         [        FREE_W-1:0] free_cells;

  // Per-plane TLP assembly
  logic         [        SLOT_W-1:0] first_addr_r  [    NUM_PLANES];
  logic         [       INDEX_W-1:0] index_r       [    NUM_PLANES];
  logic         [        SLOT_W-1:0] cells_r       [    NUM_PLANES] [MAX_TLP_CELLS-1];
  logic         [    NUM_PLANES-1:0] comp_valid_r;
  logic         [        SLOT_W-1:0] comp_slot_r   [    NUM_PLANES];
  cell_meta_t                        comp_meta_r   [    NUM_PLANES];
  logic         [    NUM_PLANES-1:0] comp_met_r;
  desc_t                             comp_desc_r   [    NUM_PLANES];
  logic         [ $bits(desc_t)-1:0] comp_word     [    NUM_PLANES];
  logic         [ $bits(desc_t)-1:0] rel_word      [      RELEASES];

  // Between the parts
  logic         [         SEQ_W-1:0] next_seq      [     NUM_PORTS] [        NUM_VCS] [NUM_CLASSES];
  logic         [         SEQ_W-1:0] next_grant    [     NUM_PORTS] [        NUM_VCS] [NUM_CLASSES];
  logic         [      RELEASES-1:0] rel_valid;
  logic         [        SLOT_W-1:0] rel_slot      [      RELEASES];
  logic         [        SLOT_W-1:0] rel_first     [      RELEASES];
  cell_meta_t                        rel_meta      [      RELEASES];
  logic         [        SLOT_W-1:0] rel_cells     [      RELEASES] [MAX_TLP_CELLS-1];
  cell_meta_t                        rel_desc_meta [      RELEASES];
  logic         [CELLS_PER_BEAT-1:0] done_valid;
  cell_meta_t                        done_meta     [CELLS_PER_BEAT];
  logic         [    COPY_CNT_W-1:0] copy_free;
  logic         [        SENT_W-1:0] sent          [       NUM_VCS] [    NUM_CLASSES];

  // Depth and sampling
  logic         [       DEPTH_W-1:0] depth_r       [       NUM_VCS];
  cong_sample_t                      sample_r;

  // Hold each plane's cells until the buffer takes them
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_skid
    ins_fifo #(
        .WIDTH($bits(skid_t)),
        .DEPTH(PLANE_CREDITS)
    ) u_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (skid_push[k]),
        .i_data ({i_cell[k].first, i_cell[k].last, i_cell[k].meta, i_cell[k].data}),
        .i_pop  (skid_pop[k]),
        .o_data (skid_head[k]),
        .o_empty(skid_empty[k]),
        .o_full (skid_full[k]),
        .o_count(skid_count[k])
    );
  end

  // Offer every skid head to the buffer, or the arriving cell past an empty skid, which
  // saves the arrival a cycle
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      if (skid_empty[k]) begin
        offer[k] = {i_cell[k].first, i_cell[k].last, i_cell[k].meta, i_cell[k].data};
      end else begin
        offer[k] = skid_head[k];
      end
      wr_valid[k]  = (!skid_empty[k] || i_cell[k].valid) &&
                     !(offer[k].last && plane_hold[k] && !offered_r[k]);
      wr_data[k] = offer[k].data;
      skid_pop[k] = wr_taken[k] && !skid_empty[k];
      skid_push[k] = i_cell[k].valid && !(skid_empty[k] && wr_taken[k]);
    end
  end

  // Check each offered cell's posted barrier against its frontier here, a cycle ahead of the
  // lists. The frontier is then a cycle old, which can only leave a barrier unmet for longer.
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      logic [IDX_W-1:0] src;
      logic [SEQ_W-1:0] frontier;
      logic [SEQ_W-1:0] diff;
      src          = offer[k].meta.src[IDX_W-1:0];
      frontier     = next_seq[src][offer[k].meta.vc][CLS_P];
      diff         = frontier - offer[k].meta.barrier;
      offer_met[k] = !diff[SEQ_W-1];
    end
  end

  // Find the list each offered cell's TLP joins. Posted TLPs with RO, or with IDO and a met
  // barrier, go to the early lists.
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      logic       early;
      logic [1:0] kind;
      early = (offer[k].meta.cls == CLS_P) &&
              (offer[k].meta.ro || (offer[k].meta.ido && offer_met[k]));
      kind = early ? 2'(KIND_EARLY) : 2'(offer[k].meta.cls);
      offer_index[k] = {offer[k].meta.src[IDX_W-1:0], offer[k].meta.vc, kind};
    end
  end

  // Return a plane credit for every cell that leaves its skid. Note the offers left waiting,
  // which stay on offer whatever the hold of their plane.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r  <= '0;
      offered_r <= '0;
    end else begin
      credit_r  <= wr_taken;
      offered_r <= wr_valid & ~wr_taken;
    end
  end

  assign o_plane_credit = credit_r;

  ins_cellbuf_wait #(
      .BANKS     (BANKS),
      .BANK_DEPTH(BANK_DEPTH),
      .WRITES    (NUM_PLANES),
      .READS     (CELLS_PER_BEAT),
      .FREES     (CELLS_PER_BEAT),
      .DATA_W    (CELL_W)
  ) u_cellbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (wr_valid),
      .i_wr_data      (wr_data),
      .o_wr_taken     (wr_taken),
      .o_wr_addr      (wr_addr),
      .i_rd_valid     (rd_valid),
      .i_rd_addr      (rd_addr),
      .o_rd_grant     (rd_grant),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data      (rd_data),
      .i_free_valid   (free_valid),
      .i_free_addr    (free_addr),
      .o_free_cells   (free_cells)
  );

  // Collect the cell addresses of each plane's TLP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        index_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (wr_taken[k]) begin
          index_r[k] <= offer[k].last ? '0 : (offer[k].first ? INDEX_W'(1) : index_r[k] + 1'b1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      if (wr_taken[k]) begin
        if (offer[k].first) begin
          first_addr_r[k] <= wr_addr[k];
        end else begin
          for (int i = 1; i < MAX_TLP_CELLS; i++) begin
            if (index_r[k] == INDEX_W'(i)) begin
              cells_r[k][i-1] <= wr_addr[k];
            end
          end
        end
      end
    end
  end

  // Hand over each TLP once its last cell is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_valid_r <= '0;
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        comp_valid_r[k] <= wr_taken[k] && offer[k].last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      if (wr_taken[k] && offer[k].last) begin
        comp_slot_r[k]        <= wr_addr[k];
        comp_meta_r[k]        <= offer[k].meta;
        comp_met_r[k]         <= offer_met[k];
        comp_desc_r[k].first  <= offer[k].first ? wr_addr[k] : first_addr_r[k];
        comp_desc_r[k].ro     <= offer[k].meta.ro;
        comp_desc_r[k].ido    <= offer[k].meta.ido;
        comp_desc_r[k].pool   <= offer[k].meta.pool;
        comp_desc_r[k].dwords <= offer[k].meta.dwords;
        for (int i = 1; i < MAX_TLP_CELLS - 1; i++) begin
          comp_desc_r[k].cells[i-1] <= (index_r[k] == INDEX_W'(i)) ? wr_addr[k] : cells_r[k][i-1];
        end
      end
    end
  end

  // Give the copy each released TLP's cells and metadata. A TLP is called by its last cell,
  // whose address ends the list of cells after the first.
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      comp_word[k] = comp_desc_r[k];
    end
    for (int j = 0; j < RELEASES; j++) begin
      desc_t desc;
      desc                    = rel_word[j];
      rel_first[j]            = desc.first;
      rel_desc_meta[j]        = rel_meta[j];
      rel_desc_meta[j].dst    = i_port_id;
      rel_desc_meta[j].ro     = desc.ro;
      rel_desc_meta[j].ido    = desc.ido;
      rel_desc_meta[j].pool   = desc.pool;
      rel_desc_meta[j].dwords = desc.dwords;
      for (int i = 0; i < MAX_TLP_CELLS - 2; i++) begin
        rel_cells[j][i] = desc.cells[i];
      end
      rel_cells[j][MAX_TLP_CELLS-2] = rel_slot[j];
    end
  end

  ins_reseq_resv #(
      .NUM_PORTS   (NUM_PORTS),
      .SHARED_CELLS(SHARED_CELLS),
      .RETURNS     (CELLS_PER_BEAT),
      .RELEASES    (RELEASES)
  ) u_resv (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_resv_req  (i_resv_req),
      .o_resv_rsp  (o_resv_rsp),
      .i_next_seq  (next_seq),
      .i_ret_valid (done_valid),
      .i_ret_meta  (done_meta),
      .o_next_grant(next_grant),
      .i_rel_valid (rel_valid),
      .i_rel_meta  (rel_meta)
  );

  ins_reseq_order #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES),
      .RELEASES  (RELEASES),
      .COPY_DEPTH(COPY_DEPTH),
      .BANKS     (BANKS),
      .DESC_W    ($bits(desc_t))
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_offer_list(offer_index),
      .i_comp_valid(comp_valid_r),
      .i_comp_slot (comp_slot_r),
      .i_comp_meta (comp_meta_r),
      .i_comp_met  (comp_met_r),
      .i_comp_desc (comp_word),
      .o_plane_hold(plane_hold),
      .i_tx_room   (i_tx_room),
      .i_tx_sent   (sent),
      .i_copy_free (copy_free),
      .o_rel_valid (rel_valid),
      .o_rel_slot  (rel_slot),
      .o_rel_meta  (rel_meta),
      .o_rel_desc  (rel_word),
      .i_next_grant(next_grant),
      .o_next_seq  (next_seq)
  );

  ins_reseq_copy #(
      .RELEASES(RELEASES),
      .DEPTH   (COPY_DEPTH),
      .BANKS   (BANKS)
  ) u_copy (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rel_valid    (rel_valid),
      .i_rel_slot     (rel_first),
      .i_rel_cells    (rel_cells),
      .i_rel_meta     (rel_desc_meta),
      .o_free_entries (copy_free),
      .o_rd_valid     (rd_valid),
      .o_rd_addr      (rd_addr),
      .i_rd_grant     (rd_grant),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data      (rd_data),
      .o_free_valid   (free_valid),
      .o_free_addr    (free_addr),
      .o_done_valid   (done_valid),
      .o_done_meta    (done_meta),
      .o_tx_cell      (o_tx_cell),
      .i_tx_ready     (i_tx_cell_ready),
      .o_sent         (sent)
  );

  // Note the arriving cells for depth and sampling
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        arrival_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        arrival_r[k].valid <= i_cell[k].valid;
        arrival_r[k].first <= i_cell[k].first;
        arrival_r[k].cls   <= i_cell[k].meta.cls;
        arrival_r[k].vc    <= i_cell[k].meta.vc;
        arrival_r[k].src   <= i_cell[k].meta.src;
        arrival_r[k].rid   <= i_cell[k].data[63:48];
      end
    end
  end

  // Count cells held per VC
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        depth_r[v] <= '0;
      end
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic [DEPTH_W-1:0] depth;
        depth = depth_r[v];
        for (int k = 0; k < NUM_PLANES; k++) begin
          if (arrival_r[k].valid && (arrival_r[k].vc == VC_W'(v))) begin
            depth = depth + 1'b1;
          end
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          depth = depth - DEPTH_W'(sent[v][c]);
        end
        depth_r[v] <= depth;
      end
    end
  end

  // Sample the requester of one arriving request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_r <= '0;
    end else begin
      sample_r.valid <= 1'b0;
      for (int k = NUM_PLANES - 1; k >= 0; k--) begin
        if (arrival_r[k].valid && arrival_r[k].first && (arrival_r[k].cls != CLS_CPL)) begin
          sample_r.valid <= 1'b1;
          sample_r.src   <= arrival_r[k].src;
          sample_r.vc    <= arrival_r[k].vc;
          sample_r.rid   <= arrival_r[k].rid;
        end
      end
    end
  end

  assign o_depth  = depth_r;
  assign o_sample = sample_r;

`ifndef SYNTHESIS
  // Cells held in the buffer, for the checks only
  logic [RESEQ_CELLS-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int j = 0; j < CELLS_PER_BEAT; j++) begin
        if (free_valid[j]) begin
          held_r[free_addr[j]] <= 1'b0;
        end
      end
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (wr_taken[k]) begin
          held_r[wr_addr[k]] <= 1'b1;
        end
      end
    end
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_chk_plane
    a_cell_for_this_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cell[k].valid |-> (i_cell[k].meta.dst == i_port_id));
    a_skid_never_overflows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell[k].valid |-> !skid_full[k]);
    a_taken_only_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_taken[k] |-> wr_valid[k]);
    a_cell_written_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_taken[k] |-> !held_r[wr_addr[k]]);
    for (genvar o = 0; o < k; o++) begin : g_other
      a_one_address_per_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_taken[k] && wr_taken[o] |-> (wr_addr[k] != wr_addr[o]));
    end
  end
  for (genvar j = 0; j < CELLS_PER_BEAT; j++) begin : g_chk_free
    a_free_only_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid[j] |-> held_r[free_addr[j]]);
  end
  // Count cycles in which writes wait with free cells in the buffer
  logic [1:0] stalled_r;
  int         skid_total;

  always_comb begin
    skid_total = 0;
    for (int k = 0; k < NUM_PLANES; k++) begin
      skid_total = skid_total + int'(skid_count[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= '0;
    end else if ((wr_valid != '0) && (free_cells != '0) && (wr_taken == '0)) begin
      stalled_r <= (stalled_r == 2'd3) ? stalled_r : stalled_r + 1'b1;
    end else begin
      stalled_r <= '0;
    end
  end

  // Count how long each skid head has waited for a bank
  logic [3:0] head_wait_r[NUM_PLANES];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      if (!i_rst_n || !wr_valid[k] || wr_taken[k]) begin
        head_wait_r[k] <= '0;
      end else if (head_wait_r[k] != 4'hf) begin
        head_wait_r[k] <= head_wait_r[k] + 1'b1;
      end
    end
  end

  // A head waits two cycles to become urgent, then at most one turn of the urgent lanes
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_chk_wait
    a_skid_head_wait_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_wait_r[k] <= 4'(2 + NUM_PLANES - 1));
  end

  a_one_write_proceeds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stalled_r <= 2'd2);
  a_reserved_cells_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_cells) >= skid_total);
`endif

endmodule
