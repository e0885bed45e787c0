// Test plan cover points
module tb_cover
  import ins_pkg::*;
#(
  parameter int NUM_PORTS  = 16,
  parameter int NUM_PLANES = 4
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_mgmt_rst_n,
  input logic                i_rx_valid [NUM_PORTS],
  input logic [NUM_SEGS-1:0] i_rx_sop   [NUM_PORTS],
  input logic [NUM_SEGS-1:0] i_rx_eop   [NUM_PORTS],
  input logic                o_tx_valid [NUM_PORTS],
  input logic                i_link_up  [NUM_PORTS]
);

  // Points seen only by the cocotb testbench, which pulses one bit a cycle per hit.
  // The order must match PYTHON_POINTS in dv/tb/harness.py.
  localparam int PYTHON_POINTS = 22;
  localparam int SPREAD_WINDOW = 512;

  logic [PYTHON_POINTS-1:0] python_hit;
  initial python_hit = '0;

  int unsigned cycle = 0;

  always_ff @(posedge i_clk) cycle <= cycle + 1;

  // Receive beats
  logic [NUM_PORTS-1:0] two_starts;
  logic [NUM_PORTS-1:0] segment1_start;
  logic [NUM_PORTS-1:0] idle_inside;
  logic [NUM_PORTS-1:0] rx_busy;
  logic [NUM_PORTS-1:0] tx_busy;
  logic [NUM_PORTS-1:0] two_errors;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx
    logic open;
    logic gap;
    logic open_nxt;

    assign two_starts[p]     = i_rx_valid[p] && i_rx_sop[p] == '1;
    assign segment1_start[p] = i_rx_valid[p] && i_rx_sop[p][1];
    assign rx_busy[p]        = i_rx_valid[p];
    assign tx_busy[p]        = o_tx_valid[p];
    assign two_errors[p]     = g_port[p].u_rx.o_err[0].valid && g_port[p].u_rx.o_err[1].valid;

    // Follow the open TLP through the segments of a beat
    always_comb begin
      open_nxt = open;
      for (int s = 0; s < NUM_SEGS; s++) begin
        if (i_rx_sop[p][s]) open_nxt = 1'b1;
        if (i_rx_eop[p][s]) open_nxt = 1'b0;
      end
    end

    // Count a gap only when the next beat continues the TLP, because a TLP cut short
    // by a malformed-TLP test is followed by idle beats and a new start
    always_ff @(posedge i_clk) begin
      idle_inside[p] <= 1'b0;
      if (!i_rst_n || !i_link_up[p]) begin
        open <= 1'b0;
        gap  <= 1'b0;
      end else if (i_rx_valid[p]) begin
        open <= open_nxt;
        gap  <= 1'b0;
        idle_inside[p] <= gap && !i_rx_sop[p][0];
      end else if (open) begin
        gap <= 1'b1;
      end
    end
  end

  // Traffic in the cycle before a reset
  logic traffic;

  always_ff @(posedge i_clk) traffic <= |rx_busy || |tx_busy;

  // Sequence number wrap at any reservation port
  logic [NUM_PORTS-1:0] seq_wrap;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_seq
    logic [NUM_PORTS-1:0] last;

    for (genvar e = 0; e < NUM_PORTS; e++) begin : g_egress
      assign last[e] = g_port[i].u_seq.o_resv_req[e].valid &&
                       g_port[i].u_seq.o_resv_req[e].seq == '1;
    end
    assign seq_wrap[i] = |last;
  end

  // Plane enables and the planes that lookups returned in the last four cycles
  logic [NUM_PLANES-1:0] enable;
  logic [NUM_PLANES-1:0] enable_r;
  logic [NUM_PLANES-1:0] bound;
  logic [NUM_PLANES-1:0] bound_r [4];
  logic [NUM_PLANES-1:0] disabled;

  assign enable   = u_mgmt.o_cfg.plane_enable[NUM_PLANES-1:0];
  assign disabled = enable_r & ~enable;

  always_comb begin
    bound = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SEGS; s++) begin
        if (u_bal.o_rsp[p][s].valid) bound[u_bal.o_rsp[p][s].plane] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    enable_r   <= enable;
    bound_r[0] <= bound;
    for (int d = 1; d < 4; d++) bound_r[d] <= bound_r[d-1];
  end

  // Arrivals and releases per source at each reorder buffer
  logic [NUM_PORTS-1:0]  link_fell_several;
  logic [NUM_PLANES-1:0] spread_at [NUM_PORTS];

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_reseq
    int unsigned arrived_at [NUM_PORTS][NUM_VCS][NUM_PLANES];
    int held [NUM_PORTS];
    int change [NUM_PORTS];
    int sources;

    always_comb begin
      for (int s = 0; s < NUM_PORTS; s++) change[s] = 0;
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (g_port[e].u_reseq.i_cell[k].valid && g_port[e].u_reseq.i_cell[k].first) begin
          change[g_port[e].u_reseq.i_cell[k].meta.src] += 1;
        end
      end
      if (g_port[e].u_reseq.i_tx_cell_ready) begin
        for (int c = 0; c < CELLS_PER_BEAT; c++) begin
          if (g_port[e].u_reseq.o_tx_cell[c].valid && g_port[e].u_reseq.o_tx_cell[c].first) begin
            change[g_port[e].u_reseq.o_tx_cell[c].meta.src] -= 1;
          end
        end
      end
      sources = 0;
      for (int s = 0; s < NUM_PORTS; s++) sources += int'(held[s] > 0);
    end

    // Find a domain that arrived over a falling plane and another plane
    always_comb begin
      spread_at[e] = '0;
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (disabled[k]) begin
          for (int s = 0; s < NUM_PORTS; s++) begin
            for (int v = 0; v < NUM_VCS; v++) begin
              for (int j = 0; j < NUM_PLANES; j++) begin
                if (j != k && cycle - arrived_at[s][v][k] < SPREAD_WINDOW &&
                    cycle - arrived_at[s][v][j] < SPREAD_WINDOW) begin
                  spread_at[e][k] = 1'b1;
                end
              end
            end
          end
        end
      end
    end

    // Stamp arrivals, and age every stamp out in reset. The counts start again from zero
    // while the link is down, because the fall discards the buffer.
    always_ff @(posedge i_clk) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (g_port[e].u_reseq.i_cell[k].valid && g_port[e].u_reseq.i_cell[k].first) begin
          arrived_at[g_port[e].u_reseq.i_cell[k].meta.src][g_port[e].u_reseq.i_cell[k].meta.vc][k] <= cycle;
        end
      end
      if (!i_rst_n) begin
        for (int s = 0; s < NUM_PORTS; s++) begin
          for (int v = 0; v < NUM_VCS; v++) begin
            for (int k = 0; k < NUM_PLANES; k++) arrived_at[s][v][k] <= cycle - SPREAD_WINDOW;
          end
        end
      end
      for (int s = 0; s < NUM_PORTS; s++) begin
        held[s] <= !i_rst_n || !i_link_up[e] ? 0 : held[s] + change[s];
      end
    end

    assign link_fell_several[e] = i_rst_n && !i_link_up[e] && sources >= 2;
  end

  logic [NUM_PLANES-1:0] spread;

  always_comb begin
    spread = '0;
    for (int e = 0; e < NUM_PORTS; e++) spread |= spread_at[e];
  end

  // Writes that wait and a low cell ready inside every port
  logic [NUM_PORTS-1:0] reseq_write_waits;
  logic [NUM_PORTS-1:0] tx_cell_ready_low;

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_wait
    assign reseq_write_waits[e] = |(g_port[e].u_reseq.u_cellbuf.i_wr_valid &
                                    ~g_port[e].u_reseq.u_cellbuf.o_wr_taken);
    assign tx_cell_ready_low[e] = !g_port[e].u_tx.o_cell_ready;
  end

  // Skip the first cycles, in which the harness has not yet driven the resets
  logic started;
  logic settled;

  assign started = cycle > 16;

  always_ff @(posedge i_clk) settled <= i_rst_n;

  // Cover points seen at the ports and unit ports
  rx_two_starts_in_beat:      cover property (@(posedge i_clk) started && i_rst_n && |two_starts);
  rx_start_in_segment1:       cover property (@(posedge i_clk) started && i_rst_n && |segment1_start);
  rx_idle_beat_inside_tlp:    cover property (@(posedge i_clk) started && |idle_inside);
  seq_number_wrap:            cover property (@(posedge i_clk) started && i_rst_n && |seq_wrap);
  plane_disable_bind_offset0: cover property (@(posedge i_clk) started && i_rst_n && |(disabled & bound));
  plane_disable_bind_offset1: cover property (@(posedge i_clk) started && i_rst_n && |(disabled & bound_r[0]));
  plane_disable_bind_offset2: cover property (@(posedge i_clk) started && i_rst_n && |(disabled & bound_r[1]));
  plane_disable_bind_offset3: cover property (@(posedge i_clk) started && i_rst_n && |(disabled & bound_r[2]));
  core_reset_under_traffic:   cover property (@(posedge i_clk) started && $fell(i_rst_n) && traffic);
  mgmt_reset_under_traffic:   cover property (@(posedge i_clk) started && $fell(i_mgmt_rst_n) && traffic);
  plane_disabled_spread:      cover property (@(posedge i_clk) started && i_rst_n && |spread);
  two_errors_every_port:      cover property (@(posedge i_clk) started && i_rst_n && &two_errors);
  link_down_several_sources:  cover property (@(posedge i_clk) started && |link_fell_several);
  reseq_write_waits_for_bank: cover property (@(posedge i_clk) started && settled && i_rst_n && |reseq_write_waits);
  output_queue_ready_low:     cover property (@(posedge i_clk) started && settled && i_rst_n && |tx_cell_ready_low);

  // Cover points seen by the cocotb testbench
  ingress_ph_vc0_exhausted:   cover property (@(posedge i_clk) python_hit[0]);
  ingress_pd_vc0_exhausted:   cover property (@(posedge i_clk) python_hit[1]);
  ingress_nph_vc0_exhausted:  cover property (@(posedge i_clk) python_hit[2]);
  ingress_npd_vc0_exhausted:  cover property (@(posedge i_clk) python_hit[3]);
  ingress_cplh_vc0_exhausted: cover property (@(posedge i_clk) python_hit[4]);
  ingress_cpld_vc0_exhausted: cover property (@(posedge i_clk) python_hit[5]);
  ingress_ph_vc1_exhausted:   cover property (@(posedge i_clk) python_hit[6]);
  ingress_pd_vc1_exhausted:   cover property (@(posedge i_clk) python_hit[7]);
  ingress_nph_vc1_exhausted:  cover property (@(posedge i_clk) python_hit[8]);
  ingress_npd_vc1_exhausted:  cover property (@(posedge i_clk) python_hit[9]);
  ingress_cplh_vc1_exhausted: cover property (@(posedge i_clk) python_hit[10]);
  ingress_cpld_vc1_exhausted: cover property (@(posedge i_clk) python_hit[11]);
  egress_ph_held:             cover property (@(posedge i_clk) python_hit[12]);
  egress_pd_held:             cover property (@(posedge i_clk) python_hit[13]);
  egress_nph_held:            cover property (@(posedge i_clk) python_hit[14]);
  egress_npd_held:            cover property (@(posedge i_clk) python_hit[15]);
  egress_cplh_held:           cover property (@(posedge i_clk) python_hit[16]);
  egress_cpld_held:           cover property (@(posedge i_clk) python_hit[17]);
  ro_overtakes:               cover property (@(posedge i_clk) python_hit[18]);
  ido_overtakes:              cover property (@(posedge i_clk) python_hit[19]);
  core_reset_tlps_inside:     cover property (@(posedge i_clk) python_hit[20]);
  mgmt_reset_tlps_inside:     cover property (@(posedge i_clk) python_hit[21]);

endmodule

bind ins_switch tb_cover #(
  .NUM_PORTS (NUM_PORTS),
  .NUM_PLANES(NUM_PLANES)
) u_cover (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_mgmt_rst_n(i_mgmt_rst_n),
  .i_rx_valid  (i_rx_valid),
  .i_rx_sop    (i_rx_sop),
  .i_rx_eop    (i_rx_eop),
  .o_tx_valid  (o_tx_valid),
  .i_link_up   (i_link_up)
);
