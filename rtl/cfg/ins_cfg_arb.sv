// Local queue arbitration
module ins_cfg_arb
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS = MAX_PORTS,
    localparam int IDX_W     = $clog2(NUM_PORTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Local queues and link-down discards of every port
    input  local_head_t                 i_local_p     [NUM_PORTS],
    input  local_head_t                 i_local_np    [NUM_PORTS],
    output logic        [NUM_PORTS-1:0] o_local_p_pop,
    output logic        [NUM_PORTS-1:0] o_local_np_pop,
    // The source port field is wider than the port index below 16 ports
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_ur_t                      i_ur          [NUM_PORTS],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [NUM_PORTS-1:0] o_ur_ready,

    // Completion slots
    input  logic [NUM_PORTS-1:0] i_slot_busy,
    output logic                 o_reserve_any,
    output logic [    IDX_W-1:0] o_reserve_dest,

    // Taken request, to the decode stage
    output logic                    o_s1_valid,
    output logic       [       1:0] o_s1_src,
    output logic       [ IDX_W-1:0] o_s1_port,
    output logic       [ IDX_W-1:0] o_s1_dest,
    output logic                    o_s1_ur,
    output tlp_class_e              o_s1_cls,
    output logic       [CELL_W-1:0] o_s1_cell
);

  localparam int NUM_SOURCES = 3 * NUM_PORTS;

  logic       [NUM_SOURCES-1:0] offer;
  logic       [NUM_SOURCES-1:0] offer_valid;
  logic       [NUM_SOURCES-1:0] offer_r;
  logic       [NUM_SOURCES-1:0] source_grant;
  logic       [  NUM_PORTS-1:0] port_req;
  logic       [  NUM_PORTS-1:0] port_grant;
  logic       [      IDX_W-1:0] ur_dest     [NUM_PORTS];
  logic                         reserve_any;
  logic       [      IDX_W-1:0] reserve_dest;
  logic       [NUM_SOURCES-1:0] take_r;
  logic       [NUM_SOURCES-1:0] take_grant;
  logic                         take_any;
  // The one-hot grants are used, the indices are not
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [2*NUM_PORTS-1:0] source_idx;
  logic       [      IDX_W-1:0] port_idx;
  logic                         port_any;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [            1:0] grant_src;
  logic       [      IDX_W-1:0] grant_port;
  logic       [      IDX_W-1:0] grant_dest;
  logic                         grant_ur;
  tlp_class_e                   grant_cls;
  logic       [     CELL_W-1:0] grant_cell;
  logic                         s1_valid_r;
  logic       [            1:0] s1_src_r;
  logic       [      IDX_W-1:0] s1_port_r;
  logic       [      IDX_W-1:0] s1_dest_r;
  logic                         s1_ur_r;
  tlp_class_e                   s1_cls_r;
  logic       [     CELL_W-1:0] s1_cell_r;

  // Find the completion slot each source needs
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ur_dest[p] = i_ur[p].src[IDX_W-1:0];
    end
  end

  // Register the offers, leaving out the winner, and every source that needs a slot
  // in the cycle after a slot is reserved, because the reservation is not yet visible
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      offer_valid[p] = i_local_np[p].valid;
      offer_valid[NUM_PORTS+p] = i_local_p[p].valid;
      offer_valid[2*NUM_PORTS+p] = i_ur[p].valid;
      offer[p] = i_local_np[p].valid && !i_slot_busy[p] && !reserve_any;
      offer[NUM_PORTS+p] = i_local_p[p].valid;
      offer[2*NUM_PORTS+p] = i_ur[p].valid && !i_slot_busy[ur_dest[p]] && !reserve_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r <= '0;
    end else begin
      offer_r <= offer & ~source_grant & ~take_r;
    end
  end

  // Choose a source within each port, then a port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_arb
    logic [2:0] local_req;
    logic [2:0] local_grant;
    logic [1:0] local_idx;
    logic       local_any;
    assign local_req = {offer_r[2*NUM_PORTS+p], offer_r[NUM_PORTS+p], offer_r[p]};

    ins_rr_arb #(
        .N(3)
    ) u_source_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (local_req),
        .i_advance  (port_grant[p]),
        .o_grant    (local_grant),
        .o_grant_idx(local_idx),
        .o_valid    (local_any)
    );

    assign port_req[p]                 = local_any;
    assign source_grant[p]             = i_rst_n && port_grant[p] && local_grant[0];
    assign source_grant[NUM_PORTS+p]   = i_rst_n && port_grant[p] && local_grant[1];
    assign source_grant[2*NUM_PORTS+p] = i_rst_n && port_grant[p] && local_grant[2];
    assign source_idx[2*p+:2]          = local_idx;
  end

  ins_rr_arb #(
      .N(NUM_PORTS)
  ) u_port_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (port_req),
      .i_advance  (1'b1),
      .o_grant    (port_grant),
      .o_grant_idx(port_idx),
      .o_valid    (port_any)
  );

  // Reserve the completion slot of the winner
  always_comb begin
    reserve_any  = 1'b0;
    reserve_dest = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (source_grant[p]) begin
        reserve_any  = 1'b1;
        reserve_dest = IDX_W'($unsigned(p));
      end
      if (source_grant[2*NUM_PORTS+p]) begin
        reserve_any  = 1'b1;
        reserve_dest = ur_dest[p];
      end
    end
  end

  // Pop the winner in the next cycle, its head is still in place
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= '0;
    end else begin
      take_r <= source_grant;
    end
  end

  assign take_any   = i_rst_n && (take_r != '0);

  // Pop the taken source and capture its head
  assign take_grant = take_r & {NUM_SOURCES{i_rst_n}};

  always_comb begin
    grant_src  = CFG_SRC_NP;
    grant_port = '0;
    grant_dest = '0;
    grant_ur   = 1'b0;
    grant_cls  = CLS_NP;
    grant_cell = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_local_np_pop[p] = take_grant[p];
      o_local_p_pop[p]  = take_grant[NUM_PORTS+p];
      o_ur_ready[p]     = take_grant[2*NUM_PORTS+p];
      if (take_grant[p]) begin
        grant_src  = CFG_SRC_NP;
        grant_port = IDX_W'($unsigned(p));
        grant_dest = IDX_W'($unsigned(p));
        grant_ur   = i_local_np[p].ur;
        grant_cls  = i_local_np[p].cls;
        grant_cell = i_local_np[p].data;
      end
      if (take_grant[NUM_PORTS+p]) begin
        grant_src  = CFG_SRC_P;
        grant_port = IDX_W'($unsigned(p));
        grant_cls  = i_local_p[p].cls;
        grant_cell = i_local_p[p].data;
      end
      if (take_grant[2*NUM_PORTS+p]) begin
        grant_src  = CFG_SRC_UR;
        grant_port = IDX_W'($unsigned(p));
        grant_dest = i_ur[p].src[IDX_W-1:0];
        grant_ur   = 1'b1;
        grant_cls  = CLS_NP;
        grant_cell = i_ur[p].data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= take_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_r != '0) begin
      s1_src_r  <= grant_src;
      s1_port_r <= grant_port;
      s1_dest_r <= grant_dest;
      s1_ur_r   <= grant_ur;
      s1_cls_r  <= grant_cls;
      s1_cell_r <= grant_cell;
    end
  end

  assign o_reserve_any  = reserve_any;
  assign o_reserve_dest = reserve_dest;
  assign o_s1_valid     = s1_valid_r;
  assign o_s1_src       = s1_src_r;
  assign o_s1_port      = s1_port_r;
  assign o_s1_dest      = s1_dest_r;
  assign o_s1_ur        = s1_ur_r;
  assign o_s1_cls       = s1_cls_r;
  assign o_s1_cell      = s1_cell_r;

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(source_grant));
  a_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (source_grant & ~offer_r) == '0);
  a_taken_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take_r & ~offer_valid) == '0);
`endif

endmodule
