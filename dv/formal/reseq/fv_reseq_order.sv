// Release-order proof harness
module fv_reseq_order
  import ins_pkg::*;
#(
    parameter int ABS_W = 5
) (
    input logic i_clk,

    // Free choices of the environment
    input logic       i_create,
    input logic       i_create_src,
    input logic [1:0] i_create_cls,
    input logic       i_create_ro,
    input logic       i_create_ido,
    input logic       i_create_rid,
    input logic       i_create_plane,
    input logic       i_create_large,
    input logic [1:0] i_deliver,
    input logic       i_room_open,
    input logic       i_copy_open
);

  localparam int NUM_PORTS = 4;
  localparam int NUM_PLANES = 2;
  localparam int SOURCES = 2;
  localparam int SLOTS = 8;
  localparam int FIFO = 2;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int HOLD = 16;

  typedef struct packed {
    logic                live;
    logic                arrived;
    logic                src;
    logic [1:0]          cls;
    logic                ro;
    logic                ido;
    logic [ABS_W-1:0]    index;
    logic [ABS_W-1:0]    barrier;
    logic [NCELLS_W-1:0] ncells;
    logic [ABS_W-1:0]    ready_age;
  } record_t;

  // Reset in the first two cycles
  logic [1:0] reset_count_r = '0;
  logic       rst_n;
  assign rst_n = reset_count_r[1];
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      reset_count_r <= reset_count_r + 1'b1;
    end
  end

  // Unit under proof
  logic       [NUM_PLANES-1:0] comp_valid;
  logic       [    SLOT_W-1:0] comp_slot   [NUM_PLANES];
  cell_meta_t                  comp_meta   [NUM_PLANES];
  logic       [   DEPTH_W-1:0] tx_room     [   NUM_VCS] [NUM_CLASSES];
  logic       [           2:0] tx_sent     [   NUM_VCS] [NUM_CLASSES];
  logic       [           1:0] rel_valid;
  logic       [    SLOT_W-1:0] rel_slot    [         2];
  cell_meta_t                  rel_meta    [         2];
  logic       [NUM_PLANES-1:0] plane_hold;
  logic       [          80:0] comp_desc   [NUM_PLANES];
  logic       [          80:0] rel_desc    [         2];
  logic       [NUM_PLANES-1:0] comp_met;
  logic       [           4:0] offer_index [NUM_PLANES];

  // TLPs offered in the cycle before they complete, as the cell buffer takes a last cell
  logic       [NUM_PLANES-1:0] offer_valid;
  logic       [    SLOT_W-1:0] offer_slot  [NUM_PLANES];
  cell_meta_t                  offer_meta  [NUM_PLANES];
  logic       [NUM_PLANES-1:0] offer_met;
  logic       [     SEQ_W-1:0] next_seq    [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic       [     SEQ_W-1:0] next_grant  [ NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];

  ins_reseq_order #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES),
      .RELEASES  (2),
      .COPY_DEPTH(8),
      .SLOTS     (SLOTS)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_offer_list(offer_index),
      .i_comp_valid(comp_valid),
      .i_comp_slot (comp_slot),
      .i_comp_meta (comp_meta),
      .i_comp_met  (comp_met),
      .i_comp_desc (comp_desc),
      .o_plane_hold(plane_hold),
      .i_tx_room   (tx_room),
      .i_tx_sent   (tx_sent),
      .i_copy_free (i_copy_open ? 4'd8 : 4'd1),
      .i_next_grant(next_grant),
      .o_rel_valid (rel_valid),
      .o_rel_slot  (rel_slot),
      .o_rel_meta  (rel_meta),
      .o_rel_desc  (rel_desc),
      .o_next_seq  (next_seq)
  );

  // Environment state
  record_t             slot_r      [     SLOTS];
  logic    [ABS_W-1:0] created_r   [   SOURCES] [NUM_CLASSES];
  logic    [ABS_W-1:0] posted_r    [   SOURCES];
  logic                last_valid_r[   SOURCES] [          2];
  logic    [ABS_W-1:0] last_index_r[   SOURCES] [          2];
  logic    [      2:0] fifo_slot_r [NUM_PLANES] [       FIFO];
  logic    [      1:0] fifo_count_r[NUM_PLANES];

  // Release model
  logic    [ABS_W-1:0] frontier_r  [   SOURCES];
  logic    [  SLOTS:0] ahead_r     [   SOURCES];
  logic    [  SLOTS:0] ahead_nxt   [   SOURCES];
  logic    [ABS_W-1:0] frontier_nxt[   SOURCES];
  logic    [ABS_W-1:0] class_next_r[   SOURCES] [NUM_CLASSES];

  // Rules for leaving, as the model sees them
  logic    [SLOTS-1:0] may_leave;
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      record_t rec;
      logic    met;
      rec = slot_r[i];
      met = frontier_r[rec.src] >= rec.barrier;
      may_leave[i] = rec.live && rec.arrived;
      if (rec.cls == 2'(CLS_P)) begin
        may_leave[i] = may_leave[i] && (rec.ro || rec.index == frontier_r[rec.src]);
      end else begin
        may_leave[i] = may_leave[i] && (rec.index == class_next_r[rec.src][rec.cls]) &&
                       (met || (rec.cls == 2'(CLS_CPL) && rec.ro));
      end
    end
  end

  // Cells released and taken by the output queue, one queue per class of VC 0
  localparam int INFL_W = 10;
  logic [INFL_W-1:0] inflight_r[NUM_CLASSES];
  logic [       2:0] sent      [NUM_CLASSES];
  logic [INFL_W-1:0] rel_cells [NUM_CLASSES];
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      sent[c] = (inflight_r[c] >= INFL_W'(4)) ? 3'd4 : 3'(inflight_r[c]);
      rel_cells[c] = '0;
      for (int j = 0; j < 2; j++) begin
        if (rel_valid[j] && rel_meta[j].cls == tlp_class_e'(c)) begin
          rel_cells[c] = rel_cells[c] + INFL_W'(rel_meta[j].ncells);
        end
      end
    end
  end

  // Step the model's frontier over released posted TLPs
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      logic [SLOTS:0] bits;
      int             steps;
      bits = ahead_r[s];
      for (int j = 0; j < 2; j++) begin
        record_t rec;
        rec = slot_r[rel_slot[j][2:0]];
        if (rel_valid[j] && rec.cls == 2'(CLS_P) && rec.src == 1'(s)) begin
          bits[rec.index-frontier_r[s]] = 1'b1;
        end
      end
      steps = 0;
      for (int d = 0; d <= SLOTS; d++) begin
        if (bits[d] && steps == d) begin
          steps = d + 1;
        end
      end
      ahead_nxt[s]    = bits >> steps;
      frontier_nxt[s] = frontier_r[s] + ABS_W'(steps);
    end
  end

  // Pick a free slot
  logic       free_found;
  logic [2:0] free_slot;
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (!slot_r[i].live) begin
        free_found = 1'b1;
        free_slot  = 3'(i);
      end
    end
  end

  // Hold the environment to the interface rules
  logic create_ok;
  logic [ABS_W-1:0] new_index;
  always_comb begin
    new_index = created_r[i_create_src][i_create_cls];
    create_ok = i_create && rst_n && free_found && (i_create_cls != 2'd3) &&
                (fifo_count_r[i_create_plane] < 2'(FIFO)) && (new_index < ABS_W'((1 << ABS_W) - 4));
    if (i_create_cls == 2'(CLS_NP)) begin
      create_ok = create_ok && !i_create_ro;
    end
  end

  // TLPs are granted as they are created
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          next_grant[p][v][c] = (p < SOURCES && v == 0) ? SEQ_W'(created_r[p][c]) : '0;
        end
      end
    end
  end

  // Offer the head of each plane's queue, which completes in the next cycle
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      record_t             rec;
      logic    [SEQ_W-1:0] diff;
      logic    [      1:0] kind;
      rec = slot_r[fifo_slot_r[k][0]];
      offer_valid[k] = rst_n && i_deliver[k] && (fifo_count_r[k] != '0) && !plane_hold[k];
      offer_slot[k] = SLOT_W'(fifo_slot_r[k][0]);
      offer_meta[k] = '0;
      offer_meta[k].src = PORT_W'(rec.src);
      offer_meta[k].dst = '0;
      offer_meta[k].vc = '0;
      offer_meta[k].cls = tlp_class_e'(rec.cls);
      offer_meta[k].seq = SEQ_W'(rec.index);
      offer_meta[k].barrier = SEQ_W'(rec.barrier);
      offer_meta[k].ro = rec.ro;
      offer_meta[k].ido = rec.ido;
      offer_meta[k].ncells = rec.ncells;

      // Barrier check and list of the arrival, as the reorder buffer forms them
      diff = next_seq[{1'b0, rec.src}][0][CLS_P] - SEQ_W'(rec.barrier);
      offer_met[k] = !diff[SEQ_W-1];
      kind = (rec.cls == 2'(CLS_P) && (rec.ro || (rec.ido && offer_met[k]))) ? 2'd3 : rec.cls;
      offer_index[k] = {1'b0, rec.src, 1'b0, kind};
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        tx_room[v][c] = i_room_open ? DEPTH_W'(64) : '0;
        tx_sent[v][c] = (v == 0) ? sent[c] : '0;
      end
    end
  end

  // Complete the offered TLPs
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      comp_valid <= '0;
    end else begin
      comp_valid <= offer_valid;
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      comp_desc[k] <= '0;
      comp_slot[k] <= offer_slot[k];
      comp_meta[k] <= offer_meta[k];
      comp_met[k]  <= offer_met[k];
    end
  end

  // Track TLPs from creation to release
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOTS; i++) begin
        slot_r[i] <= '0;
      end
      for (int s = 0; s < SOURCES; s++) begin
        posted_r[s]   <= '0;
        frontier_r[s] <= '0;
        ahead_r[s]    <= '0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          created_r[s][c]    <= '0;
          class_next_r[s][c] <= '0;
        end
        for (int h = 0; h < 2; h++) begin
          last_valid_r[s][h] <= 1'b0;
          last_index_r[s][h] <= '0;
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        inflight_r[c] <= '0;
      end
      for (int k = 0; k < NUM_PLANES; k++) begin
        fifo_count_r[k] <= '0;
        for (int e = 0; e < FIFO; e++) begin
          fifo_slot_r[k][e] <= '0;
        end
      end
    end else begin
      // Count the cycles each TLP has been free to leave
      for (int i = 0; i < SLOTS; i++) begin
        if (may_leave[i] && slot_r[i].ready_age != '1) begin
          slot_r[i].ready_age <= slot_r[i].ready_age + 1'b1;
        end else if (!may_leave[i]) begin
          slot_r[i].ready_age <= '0;
        end
      end

      // Model the output queue taking cells
      for (int c = 0; c < NUM_CLASSES; c++) begin
        inflight_r[c] <= inflight_r[c] - INFL_W'(sent[c]) + rel_cells[c];
      end

      // Deliver
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (comp_valid[k]) begin
          slot_r[comp_slot[k]].arrived <= 1'b1;
        end
        if (offer_valid[k]) begin
          fifo_slot_r[k][0] <= fifo_slot_r[k][1];
        end
      end

      // Create
      if (create_ok) begin
        record_t rec;
        logic [1:0] count;
        rec = '0;
        rec.live = 1'b1;
        rec.src = i_create_src;
        rec.cls = i_create_cls;
        rec.ro = i_create_ro;
        rec.ido = i_create_ido && (i_create_cls == 2'(CLS_P));
        rec.index = new_index;
        rec.ncells = i_create_large ? NCELLS_W'(MAX_TLP_CELLS) : NCELLS_W'(1);
        if (i_create_cls == 2'(CLS_P)) begin
          rec.barrier = last_valid_r[i_create_src][i_create_rid] ?
                        last_index_r[i_create_src][i_create_rid] + 1'b1 : '0;
          last_valid_r[i_create_src][i_create_rid] <= 1'b1;
          last_index_r[i_create_src][i_create_rid] <= new_index;
          posted_r[i_create_src] <= posted_r[i_create_src] + 1'b1;
        end else begin
          rec.barrier = posted_r[i_create_src];
        end
        slot_r[free_slot] <= rec;
        created_r[i_create_src][i_create_cls] <= new_index + 1'b1;
        count = fifo_count_r[i_create_plane];
        if (offer_valid[i_create_plane]) begin
          count = count - 1'b1;
        end
        fifo_slot_r[i_create_plane][count] <= free_slot;
      end
      for (int k = 0; k < NUM_PLANES; k++) begin
        fifo_count_r[k] <= fifo_count_r[k] - 2'(offer_valid[k]) +
                           2'(create_ok && (i_create_plane == 1'(k)));
      end

      // Release in the order the unit reports
      for (int j = 0; j < 2; j++) begin
        if (rel_valid[j]) begin
          record_t rec;
          rec = slot_r[rel_slot[j][2:0]];
          slot_r[rel_slot[j][2:0]] <= '0;
          if (rec.cls != 2'(CLS_P)) begin
            class_next_r[rec.src][rec.cls] <= rec.index + 1'b1;
          end
        end
      end
      for (int s = 0; s < SOURCES; s++) begin
        frontier_r[s] <= frontier_nxt[s];
        ahead_r[s]    <= ahead_nxt[s];
      end
    end
  end

  // Judge every release against the rules
  logic [1:0] rel_known;
  logic [1:0] rel_intact;
  logic [1:0] rel_in_order;
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      record_t rec;
      logic    met;
      rec = slot_r[rel_slot[j][2:0]];
      met = frontier_r[rec.src] >= rec.barrier;

      // Nothing is released that did not arrive, or twice
      rel_known[j] = rec.live && rec.arrived;
      if (j == 1 && rel_valid[0] && rel_slot[0] == rel_slot[1]) begin
        rel_known[j] = 1'b0;
      end

      // Metadata comes back unchanged
      rel_intact[j] = (rel_meta[j].src == PORT_W'(rec.src)) &&
                      (rel_meta[j].cls == tlp_class_e'(rec.cls)) &&
                      (rel_meta[j].seq == SEQ_W'(rec.index)) && (rel_meta[j].ncells == rec.ncells);

      // Posted order, class order and barriers
      if (rec.cls == 2'(CLS_P)) begin
        rel_in_order[j] = rec.ro || (rec.ido ? met : (rec.index == frontier_r[rec.src]));
      end else begin
        rel_in_order[j] = (rec.index == class_next_r[rec.src][rec.cls]) &&
                          (met || (rec.cls == 2'(CLS_CPL) && rec.ro));
      end
    end
  end

  // Flag a TLP that may leave but has waited too long
  logic late;
  always_comb begin
    late = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_r[i].ready_age >= ABS_W'(HOLD)) begin
        late = 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      for (int j = 0; j < 2; j++) begin
        if (rel_valid[j]) begin
          assert (rel_known[j]);
          assert (rel_intact[j]);
          assert (rel_in_order[j]);
        end
      end
    end
  end

`else
  for (genvar j = 0; j < 2; j++) begin : g_rel
    a_release_known :
    assert property (@(posedge i_clk) disable iff (!rst_n) rel_valid[j] |-> rel_known[j]);
    a_release_intact :
    assert property (@(posedge i_clk) disable iff (!rst_n) rel_valid[j] |-> rel_intact[j]);
    a_release_in_order :
    assert property (@(posedge i_clk) disable iff (!rst_n) rel_valid[j] |-> rel_in_order[j]);
  end

`ifdef PROGRESS
  a_release_in_time :
  assert property (@(posedge i_clk) disable iff (!rst_n) !late);
`endif
`endif

endmodule
