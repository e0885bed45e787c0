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
    input  logic  [DEPTH_W-1:0] i_tx_room[       NUM_VCS][NUM_CLASSES],
    output cell_t               o_tx_cell[CELLS_PER_BEAT],
    // Wired ahead of the waiting copy, which is not built yet; ins_tx takes every cell
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                i_tx_cell_ready,
    /* verilator lint_on UNUSEDSIGNAL */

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

  // Hold back the cell buffer's placement margin so that every plane finds a bank
  localparam int PLACE_MARGIN = (NUM_PLANES - 1) * BANK_DEPTH + BANKS - NUM_PLANES + 2;
  localparam int SPARE_CELLS = RESEQ_CELLS - PLACE_MARGIN - NUM_PORTS * RESEQ_FLOOR;
  localparam int SHARED_CELLS = (SPARE_CELLS < RESEQ_SHARED) ? SPARE_CELLS : RESEQ_SHARED;

  // Cap each (VC, class) so that the other five caps leave room for its largest TLP
  localparam int NP_CELLS = 2;
  localparam int NP_CAP = NP_CELLS;
  localparam int DATA_CAP_P = (SHARED_CELLS - 2 * NP_CAP - MAX_TLP_CELLS) / 3;
  localparam int DATA_CAP_NP = (SHARED_CELLS - NP_CAP - NP_CELLS) / 4;
  localparam int DATA_CAP = (DATA_CAP_P < DATA_CAP_NP) ? DATA_CAP_P : DATA_CAP_NP;

  // Registered plane cells
  cell_t                             cell_r        [    NUM_PLANES];

  // Buffer ports
  logic         [    NUM_PLANES-1:0] wr_valid;
  logic         [        CELL_W-1:0] wr_data       [    NUM_PLANES];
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
  logic         [        SLOT_W-1:0] prev_addr_r   [    NUM_PLANES];
  logic         [    NUM_PLANES-1:0] link_valid;
  logic         [    NUM_PLANES-1:0] comp_valid_r;
  logic         [        SLOT_W-1:0] comp_slot_r   [    NUM_PLANES];
  cell_meta_t                        comp_meta_r   [    NUM_PLANES];

  // Between the parts
  logic         [         SEQ_W-1:0] next_seq      [     NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic         [         SEQ_W-1:0] next_grant    [     NUM_PORTS] [    NUM_VCS] [NUM_CLASSES];
  logic         [      RELEASES-1:0] rel_valid;
  logic         [        SLOT_W-1:0] rel_slot      [      RELEASES];
  cell_meta_t                        rel_meta      [      RELEASES];
  logic         [CELLS_PER_BEAT-1:0] done_valid;
  cell_meta_t                        done_meta     [CELLS_PER_BEAT];
  logic         [    COPY_CNT_W-1:0] copy_free;
  logic         [        SENT_W-1:0] sent          [       NUM_VCS] [NUM_CLASSES];
  cell_t                             tx_cell       [CELLS_PER_BEAT];

  // Depth and sampling
  logic         [       DEPTH_W-1:0] depth_r       [       NUM_VCS];
  cong_sample_t                      sample_r;

  // Register the cells from the planes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        cell_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        cell_r[k] <= i_cell[k];
      end
    end
  end

  // Return a plane credit for every cell taken
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      o_plane_credit[k] = cell_r[k].valid;
    end
  end

  // Write every arriving cell
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      wr_valid[k] = cell_r[k].valid;
      wr_data[k] = cell_r[k].data;
      link_valid[k] = cell_r[k].valid && !cell_r[k].first;
    end
  end

  ins_cellbuf #(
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

  // Track each plane's TLP and hand over complete ones
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_valid_r <= '0;
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        comp_valid_r[k] <= cell_r[k].valid && cell_r[k].last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      if (cell_r[k].valid) begin
        prev_addr_r[k] <= wr_addr[k];
        if (cell_r[k].first) begin
          first_addr_r[k] <= wr_addr[k];
        end
      end
      comp_slot_r[k] <= cell_r[k].first ? wr_addr[k] : first_addr_r[k];
      comp_meta_r[k] <= cell_r[k].meta;
    end
  end

  ins_reseq_resv #(
      .NUM_PORTS   (NUM_PORTS),
      .SHARED_CELLS(SHARED_CELLS),
      .DATA_CAP    (DATA_CAP),
      .NP_CAP      (NP_CAP),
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
      .COPY_DEPTH(COPY_DEPTH)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_comp_valid(comp_valid_r),
      .i_comp_slot (comp_slot_r),
      .i_comp_meta (comp_meta_r),
      .i_tx_room   (i_tx_room),
      .i_tx_sent   (sent),
      .i_copy_free (copy_free),
      .o_rel_valid (rel_valid),
      .o_rel_slot  (rel_slot),
      .o_rel_meta  (rel_meta),
      .i_next_grant(next_grant),
      .o_next_seq  (next_seq)
  );

  ins_reseq_copy #(
      .NUM_PLANES(NUM_PLANES),
      .RELEASES  (RELEASES),
      .DEPTH     (COPY_DEPTH),
      .BANKS     (BANKS)
  ) u_copy (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_valid  (link_valid),
      .i_link_addr   (prev_addr_r),
      .i_link_next   (wr_addr),
      .i_rel_valid   (rel_valid),
      .i_rel_slot    (rel_slot),
      .i_rel_meta    (rel_meta),
      .o_free_entries(copy_free),
      .o_rd_valid    (rd_valid),
      .o_rd_addr     (rd_addr),
      .i_rd_grant    (rd_grant),
      .i_rd_data     (rd_data),
      .o_free_valid  (free_valid),
      .o_free_addr   (free_addr),
      .o_done_valid  (done_valid),
      .o_done_meta   (done_meta),
      .o_tx_cell     (tx_cell),
      .o_sent        (sent)
  );

  assign o_tx_cell = tx_cell;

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
          if (cell_r[k].valid && (cell_r[k].meta.vc == VC_W'(v))) begin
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
        if (cell_r[k].valid && cell_r[k].first && (cell_r[k].meta.cls != CLS_CPL)) begin
          sample_r.valid <= 1'b1;
          sample_r.src   <= cell_r[k].meta.src;
          sample_r.vc    <= cell_r[k].meta.vc;
          sample_r.rid   <= cell_r[k].data[63:48];
        end
      end
    end
  end

  assign o_depth  = depth_r;
  assign o_sample = sample_r;

`ifndef SYNTHESIS
  logic [CELLS_PER_BEAT-1:0] rd_granted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_granted_r <= '0;
    end else begin
      rd_granted_r <= rd_valid & rd_grant;
    end
  end

  a_read_data_follows_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_data_valid == rd_granted_r);
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_chk_plane
    a_cell_for_this_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cell_r[k].valid |-> (cell_r[k].meta.dst == i_port_id));
    a_cells_fit_buffer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cell_r[k].valid |-> (free_cells >= FREE_W'($countones(
        wr_valid
    ))));
  end
`endif

endmodule
