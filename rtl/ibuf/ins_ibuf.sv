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
  localparam int CELLS = IBUF_CELLS;
  localparam int BANK_DEPTH = IBUF_CELLS / IBUF_BANKS;
  localparam int READS = NUM_PLANES + 1;
  localparam int PAIR_FREES = NUM_SEGS * MAX_TLP_CELLS;
  localparam int FREES = PAIR_FREES + 2 + 2 * NUM_PLANES;
  localparam int COPIES_W = $clog2(MAX_PORTS + 1);
  localparam int CREDIT_EVENTS = 2 * NUM_PLANES + 2;

  // Cell buffer ports
  logic        [CELLS_PER_BEAT-1:0]               wr_valid;
  logic        [        CELL_W-1:0]               wr_data         [CELLS_PER_BEAT];
  logic        [        ADDR_W-1:0]               wr_addr         [CELLS_PER_BEAT];
  logic        [         READS-1:0]               rd_valid;
  logic        [        ADDR_W-1:0]               rd_addr         [         READS];
  logic        [         READS-1:0]               rd_grant;
  logic        [         READS-1:0]               rd_data_valid;
  logic        [        CELL_W-1:0]               rd_data         [         READS];
  logic        [         FREES-1:0]               free_valid;
  logic        [        ADDR_W-1:0]               free_addr       [         FREES];

  // Cell links
  logic        [         CELLS-1:0][  ADDR_W-1:0] cell_next_r;
  logic        [CELLS_PER_BEAT-1:0]               link_we;
  logic        [        ADDR_W-1:0]               link_addr       [CELLS_PER_BEAT];
  logic        [        ADDR_W-1:0]               link_next       [CELLS_PER_BEAT];

  // Pairing
  logic        [      NUM_SEGS-1:0]               pair_valid;
  rx_desc_t                                       pair_desc       [      NUM_SEGS];
  logic        [        ADDR_W-1:0]               pair_id         [      NUM_SEGS];
  logic        [    PAIR_FREES-1:0]               pair_free_valid;
  logic        [        ADDR_W-1:0]               pair_free_addr  [    PAIR_FREES];
  logic        [      NUM_SEGS-1:0]               fwd_valid;
  logic        [      NUM_SEGS-1:0]               local_valid;
  logic        [      NUM_SEGS-1:0]               local_np;

  // Tags and copies
  logic        [      NUM_SEGS-1:0]               tag_we;
  logic        [    DESC_TAG_W-1:0]               tag             [      NUM_SEGS];
  logic        [        ADDR_W-1:0]               tag_id          [      NUM_SEGS];
  logic        [   TLP_DCRED_W-1:0]               tag_dcred       [      NUM_SEGS];
  logic        [      NUM_SEGS-1:0]               tag_bcast;
  logic                                           copies_we;
  logic        [        ADDR_W-1:0]               copies_id;
  logic        [      COPIES_W-1:0]               copies;
  logic        [         CELLS-1:0][COPIES_W-1:0] copies_r;

  // Grants and readers
  logic        [    DESC_TAG_W-1:0]               grant_tag       [    NUM_PLANES];
  cell_meta_t                                     grant_meta      [    NUM_PLANES];
  logic        [        ADDR_W-1:0]               grant_id        [    NUM_PLANES];
  logic        [   TLP_DCRED_W-1:0]               grant_dcred     [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]               grant_bcast;
  logic        [    NUM_PLANES-1:0]               lists_empty;
  logic        [    NUM_PLANES-1:0]               reader_empty;
  logic        [    NUM_PLANES-1:0]               reader_free;
  logic        [        ADDR_W-1:0]               reader_free_addr[    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]               drain_free;
  logic        [        ADDR_W-1:0]               drain_free_addr [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]               tag_free;
  logic        [    DESC_TAG_W-1:0]               tag_free_tag    [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]               copy_done;
  logic        [        ADDR_W-1:0]               copy_id         [    NUM_PLANES];
  logic        [    NUM_PLANES-1:0]               copy_last;
  logic        [      COPIES_W-1:0]               copy_left       [    NUM_PLANES];

  // Credit events
  logic        [ CREDIT_EVENTS-1:0]               credit_valid;
  logic        [          VC_W-1:0]               credit_vc       [ CREDIT_EVENTS];
  tlp_class_e                                     credit_cls      [ CREDIT_EVENTS];
  logic        [   TLP_DCRED_W-1:0]               credit_data     [ CREDIT_EVENTS];
  credit_ret_t                                    credit_ret_r    [       NUM_VCS] [NUM_CLASSES];

  // Local queues
  logic        [               1:0]               local_free;
  logic        [        ADDR_W-1:0]               local_free_addr [             2];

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
      .DATA_W    (CELL_W)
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
      .i_free_valid   (free_valid),
      .i_free_addr    (free_addr),
      .o_free_cells   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Chain cells and pair them with descriptors
  ins_ibuf_write u_write (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cell      (i_cell),
      .i_desc      (i_desc),
      .i_wr_addr   (wr_addr),
      .o_link_we   (link_we),
      .o_link_addr (link_addr),
      .o_link_next (link_next),
      .o_pair_valid(pair_valid),
      .o_pair_desc (pair_desc),
      .o_pair_id   (pair_id),
      .o_free_valid(pair_free_valid),
      .o_free_addr (pair_free_addr)
  );

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < CELLS_PER_BEAT; w++) begin
      if (link_we[w]) begin
        cell_next_r[link_addr[w]] <= link_next[w];
      end
    end
  end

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
      .i_id          (pair_id),
      .o_enq         (o_enq),
      .o_tag_we      (tag_we),
      .o_tag         (tag),
      .o_tag_id      (tag_id),
      .o_tag_dcred   (tag_dcred),
      .o_tag_bcast   (tag_bcast),
      .o_copies_we   (copies_we),
      .o_copies_id   (copies_id),
      .o_copies      (copies),
      .i_tag_free    (tag_free),
      .i_tag_free_tag(tag_free_tag)
  );

  // Ready lists and plane requests
  ins_ibuf_ready #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_ready (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tag_we         (tag_we),
      .i_tag            (tag),
      .i_tag_id         (tag_id),
      .i_tag_dcred      (tag_dcred),
      .i_tag_bcast      (tag_bcast),
      .i_ready          (i_ready),
      .o_plane_req      (o_plane_req),
      .o_plane_req_cells(o_plane_req_cells),
      .i_plane_grant    (i_plane_grant),
      .i_plane_grant_dst(i_plane_grant_dst),
      .o_grant_tag      (grant_tag),
      .o_grant_meta     (grant_meta),
      .o_grant_id       (grant_id),
      .o_grant_dcred    (grant_dcred),
      .o_grant_bcast    (grant_bcast),
      .o_lists_empty    (lists_empty)
  );

  // One reader per plane
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_reader
    logic       [       VC_W-1:0] credit_vc_k  [2];
    tlp_class_e                   credit_cls_k [2];
    logic       [TLP_DCRED_W-1:0] credit_data_k[2];
    logic       [            1:0] credit_bits;

    ins_ibuf_reader u_reader (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_grant        (i_plane_grant[k]),
        .i_grant_tag    (grant_tag[k]),
        .i_grant_meta   (grant_meta[k]),
        .i_grant_id     (grant_id[k]),
        .i_grant_dcred  (grant_dcred[k]),
        .i_grant_bcast  (grant_bcast[k]),
        .o_rd_valid     (rd_valid[k]),
        .o_rd_addr      (rd_addr[k]),
        .i_rd_grant     (rd_grant[k]),
        .i_rd_data_valid(rd_data_valid[k]),
        .i_rd_data      (rd_data[k]),
        .i_rd_next      (cell_next_r[rd_addr[k]]),
        .o_cell         (o_plane_cell[k]),
        .i_cell_ready   (i_plane_cell_ready[k]),
        .o_free_valid   (reader_free[k]),
        .o_free_addr    (reader_free_addr[k]),
        .o_drain_valid  (drain_free[k]),
        .o_drain_addr   (drain_free_addr[k]),
        .o_tag_free     (tag_free[k]),
        .o_tag_free_tag (tag_free_tag[k]),
        .o_copy_done    (copy_done[k]),
        .o_copy_id      (copy_id[k]),
        .i_copy_last    (copy_last[k]),
        .o_credit_valid (credit_bits),
        .o_credit_vc    (credit_vc_k),
        .o_credit_cls   (credit_cls_k),
        .o_credit_data  (credit_data_k),
        .o_empty        (reader_empty[k])
    );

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
      logic first_of_id;
      same        = 0;
      first_of_id = 1'b1;
      for (int j = 0; j < NUM_PLANES; j++) begin
        if (copy_done[j] && (copy_id[j] == copy_id[k])) begin
          same = same + 1;
          if (j < k) begin
            first_of_id = 1'b0;
          end
        end
      end
      copy_left[k] = copies_r[copy_id[k]] - COPIES_W'(same);
      copy_last[k] = copy_done[k] && (copy_left[k] == '0) && first_of_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (copies_we) begin
      copies_r[copies_id] <= copies;
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      if (copy_done[k]) begin
        copies_r[copy_id[k]] <= copy_left[k];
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
      .o_rd_valid     (rd_valid[NUM_PLANES]),
      .o_rd_addr      (rd_addr[NUM_PLANES]),
      .i_rd_grant     (rd_grant[NUM_PLANES]),
      .i_rd_data_valid(rd_data_valid[NUM_PLANES]),
      .i_rd_data      (rd_data[NUM_PLANES]),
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
      free_valid[PAIR_FREES+2+2*k]   = reader_free[k];
      free_addr[PAIR_FREES+2+2*k]    = reader_free_addr[k];
      free_valid[PAIR_FREES+2+2*k+1] = drain_free[k];
      free_addr[PAIR_FREES+2+2*k+1]  = drain_free_addr[k];
    end
  end

  // Sum credit returns per VC and class, one cycle later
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
          credit_ret_t sum;
          sum = '0;
          for (int x = 0; x < CREDIT_EVENTS; x++) begin
            if (credit_valid[x] && (int'(credit_vc[x]) == v) && (int'(credit_cls[x]) == c)) begin
              sum.hdr  = sum.hdr + 1'b1;
              sum.data = sum.data + RET_DATA_W'(credit_data[x]);
            end
          end
          credit_ret_r[v][c] <= sum;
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
      copy_done[k] |-> (copies_r[copy_id[k]] != '0));
  end
`endif

endmodule
