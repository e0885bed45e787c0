// Receive flow-control credits
module ins_rx_credit
  import ins_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_link_up,
    input logic [2:0] i_mps,

    // Posted headers taken at a link fall for the Deassert_INTx messages
    input logic            i_inject,
    input logic [VC_W-1:0] i_inject_vc,
    input logic            i_inject_busy,

    // Charges of TLPs decoded this cycle
    input logic       [NUM_SEGS-1:0] i_charge_valid,
    input logic       [    VC_W-1:0] i_charge_vc   [NUM_SEGS],
    input tlp_class_e                i_charge_cls  [NUM_SEGS],
    input logic       [         8:0] i_charge_data [NUM_SEGS],

    // Returns of dropped TLPs and of TLPs freed by the ingress buffer
    input logic        [NUM_SEGS-1:0] i_drop_valid,
    input logic        [    VC_W-1:0] i_drop_vc   [NUM_SEGS],
    input tlp_class_e                 i_drop_cls  [NUM_SEGS],
    input logic        [         8:0] i_drop_data [NUM_SEGS],
    input credit_ret_t                i_credit_ret[ NUM_VCS][NUM_CLASSES],

    // Credits free, signed
    output logic [ HDR_CRED_W-1:0] o_free_hdr [NUM_VCS][NUM_CLASSES],
    output logic [DATA_CRED_W-1:0] o_free_data[NUM_VCS][NUM_CLASSES],

    // Advertisement
    output logic [ HDR_CRED_W-1:0] o_rx_fc_ph  [NUM_VCS],
    output logic [DATA_CRED_W-1:0] o_rx_fc_pd  [NUM_VCS],
    output logic [ HDR_CRED_W-1:0] o_rx_fc_nph [NUM_VCS],
    output logic [DATA_CRED_W-1:0] o_rx_fc_npd [NUM_VCS],
    output logic [ HDR_CRED_W-1:0] o_rx_fc_cplh[NUM_VCS],
    output logic [DATA_CRED_W-1:0] o_rx_fc_cpld[NUM_VCS],
    output logic                   o_fc_hold
);

  // One Deassert_INTx per pin
  localparam int INJECT_TLPS = 4;

  // Credit budgets, index VC * 3 + class, classes in the order P, NP, CPL
  localparam logic [NUM_VCS*NUM_CLASSES-1:0][HDR_CRED_W-1:0] HDR_LIMIT = {
    8'd8, 8'd10, 8'd16, 8'd64, 8'd64, 8'd80
  };
  localparam logic [NUM_VCS*NUM_CLASSES-1:0][DATA_CRED_W-1:0] DATA_LIMIT = {
    12'd32, 12'd4, 12'd256, 12'd184, 12'd16, 12'd320
  };

  logic [ HDR_CRED_W-1:0] alloc_hdr_r   [NUM_VCS][NUM_CLASSES];
  logic [ HDR_CRED_W-1:0] recv_hdr_r    [NUM_VCS][NUM_CLASSES];
  logic [DATA_CRED_W-1:0] alloc_data_r  [NUM_VCS][NUM_CLASSES];
  logic [DATA_CRED_W-1:0] recv_data_r   [NUM_VCS][NUM_CLASSES];
  logic [ HDR_CRED_W-1:0] alloc_hdr_nxt [NUM_VCS][NUM_CLASSES];
  logic [ HDR_CRED_W-1:0] recv_hdr_nxt  [NUM_VCS][NUM_CLASSES];
  logic [DATA_CRED_W-1:0] alloc_data_nxt[NUM_VCS][NUM_CLASSES];
  logic [DATA_CRED_W-1:0] recv_data_nxt [NUM_VCS][NUM_CLASSES];
  logic                   link_prev_r;
  logic                   hold_r;
  logic                   hold_nxt;
  logic                   link_fall;
  logic                   link_rise;
  logic                   frozen;
  logic                   min_met;
  logic [DATA_CRED_W-1:0] min_data_pc;

  assign link_fall   = link_prev_r && !i_link_up;
  assign link_rise   = !link_prev_r && i_link_up;
  assign frozen      = !hold_r && !link_prev_r && !i_link_up;
  assign min_data_pc = (i_mps == 3'd0) ? 12'd8 : 12'd16;

  // Count charges and returns per type
  always_comb begin
    min_met = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [ HDR_CRED_W-1:0] ret_hdr;
        logic [DATA_CRED_W-1:0] ret_data;
        logic [ HDR_CRED_W-1:0] chg_hdr;
        logic [DATA_CRED_W-1:0] chg_data;
        logic [DATA_CRED_W-1:0] min_data;

        ret_hdr  = HDR_CRED_W'(i_credit_ret[v][c].hdr);
        ret_data = DATA_CRED_W'(i_credit_ret[v][c].data);
        chg_hdr  = '0;
        chg_data = '0;
        for (int l = 0; l < NUM_SEGS; l++) begin
          if (i_drop_valid[l] && i_drop_vc[l] == VC_W'(unsigned'(v)) && i_drop_cls[l] == tlp_class_e'(c)) begin
            ret_hdr  = ret_hdr + 1'b1;
            ret_data = ret_data + DATA_CRED_W'(i_drop_data[l]);
          end
          if (i_charge_valid[l] && i_charge_vc[l] == VC_W'(unsigned'(v))
              && i_charge_cls[l] == tlp_class_e'(c)) begin
            chg_hdr  = chg_hdr + 1'b1;
            chg_data = chg_data + DATA_CRED_W'(i_charge_data[l]);
          end
        end

        // Charge the Deassert_INTx messages of a link fall ahead of their beats
        if (link_fall && i_inject && i_inject_vc == VC_W'(unsigned'(v)) && c == int'(CLS_P)) begin
          chg_hdr = chg_hdr + HDR_CRED_W'(INJECT_TLPS);
        end

        // Rebase on a link fall, and again on the rise to take in the returns held back
        // while the advertisement was frozen. Between the two nothing is received, so the
        // received count holds those returns, negated.
        if (link_fall || link_rise) begin
          alloc_hdr_nxt[v][c]  = alloc_hdr_r[v][c] + ret_hdr - recv_hdr_r[v][c] - chg_hdr;
          alloc_data_nxt[v][c] = alloc_data_r[v][c] + ret_data - recv_data_r[v][c] - chg_data;
          recv_hdr_nxt[v][c]   = '0;
          recv_data_nxt[v][c]  = '0;
        end else if (frozen) begin
          alloc_hdr_nxt[v][c]  = alloc_hdr_r[v][c];
          alloc_data_nxt[v][c] = alloc_data_r[v][c];
          recv_hdr_nxt[v][c]   = recv_hdr_r[v][c] - ret_hdr;
          recv_data_nxt[v][c]  = recv_data_r[v][c] - ret_data;
        end else begin
          alloc_hdr_nxt[v][c]  = alloc_hdr_r[v][c] + ret_hdr;
          alloc_data_nxt[v][c] = alloc_data_r[v][c] + ret_data;
          recv_hdr_nxt[v][c]   = recv_hdr_r[v][c] + chg_hdr;
          recv_data_nxt[v][c]  = recv_data_r[v][c] + chg_data;
        end

        // Check the minimum free
        o_free_hdr[v][c] = alloc_hdr_r[v][c] - recv_hdr_r[v][c];
        o_free_data[v][c] = alloc_data_r[v][c] - recv_data_r[v][c];
        min_data = (c == int'(CLS_NP)) ? 12'd1 : min_data_pc;
        if ($signed(
                o_free_hdr[v][c]
            ) < $signed(
                8'd1
            ) || $signed(
                o_free_data[v][c]
            ) < $signed(
                min_data
            )) begin
          min_met = 1'b0;
        end
      end
    end
  end

  assign hold_nxt = link_fall || (hold_r && (!min_met || i_inject_busy));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_prev_r <= 1'b0;
      hold_r      <= 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          alloc_hdr_r[v][c]  <= HDR_LIMIT[v*NUM_CLASSES+c];
          alloc_data_r[v][c] <= DATA_LIMIT[v*NUM_CLASSES+c];
          recv_hdr_r[v][c]   <= '0;
          recv_data_r[v][c]  <= '0;
        end
      end
    end else begin
      link_prev_r <= i_link_up;
      hold_r      <= hold_nxt;
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          alloc_hdr_r[v][c]  <= alloc_hdr_nxt[v][c];
          alloc_data_r[v][c] <= alloc_data_nxt[v][c];
          recv_hdr_r[v][c]   <= recv_hdr_nxt[v][c];
          recv_data_r[v][c]  <= recv_data_nxt[v][c];
        end
      end
    end
  end

  // Map to the ports
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    assign o_rx_fc_ph[v]   = alloc_hdr_r[v][CLS_P];
    assign o_rx_fc_pd[v]   = alloc_data_r[v][CLS_P];
    assign o_rx_fc_nph[v]  = alloc_hdr_r[v][CLS_NP];
    assign o_rx_fc_npd[v]  = alloc_data_r[v][CLS_NP];
    assign o_rx_fc_cplh[v] = alloc_hdr_r[v][CLS_CPL];
    assign o_rx_fc_cpld[v] = alloc_data_r[v][CLS_CPL];
  end

  assign o_fc_hold = hold_r;

`ifndef SYNTHESIS
  // Compare registered copies, so the checks do not depend on how inputs are sampled
  logic frozen_r;

  always_ff @(posedge i_clk) begin
    frozen_r <= frozen;
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk_vc
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_chk_cls
      logic [ HDR_CRED_W-1:0] hdr_prev_r;
      logic [DATA_CRED_W-1:0] data_prev_r;

      always_ff @(posedge i_clk) begin
        hdr_prev_r  <= alloc_hdr_r[v][c];
        data_prev_r <= alloc_data_r[v][c];
      end

      // The frozen advertisement is never zero and does not move
      a_frozen_nonzero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!hold_r && !link_prev_r) |-> (alloc_hdr_r[v][c] != '0 && alloc_data_r[v][c] != '0));
      a_frozen_stable :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        frozen_r |-> (alloc_hdr_r[v][c] == hdr_prev_r && alloc_data_r[v][c] == data_prev_r));
    end
  end
`endif

endmodule
