// Local posted and non-posted queues
module ins_ibuf_local
  import ins_pkg::*;
#(
    localparam int ADDR_W = IBUF_ADDR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // TLPs consumed by the switch, lane 0 first
    input logic     [NUM_SEGS-1:0] i_push,
    input logic     [NUM_SEGS-1:0] i_push_np,
    input logic     [  ADDR_W-1:0] i_push_id  [NUM_SEGS],
    input rx_desc_t                i_push_desc[NUM_SEGS],

    // Cell buffer read port for the first cell of each head
    output logic              o_rd_valid,
    output logic [ADDR_W-1:0] o_rd_addr,
    input  logic              i_rd_grant,
    input  logic              i_rd_data_valid,
    input  logic [CELL_W-1:0] i_rd_data,

    // Heads toward ins_cfg
    output local_head_t o_local_p,
    output local_head_t o_local_np,
    input  logic        i_local_p_pop,
    input  logic        i_local_np_pop,

    // Popped TLPs: their first cell and their credits
    output logic       [            1:0] o_free_valid,
    output logic       [     ADDR_W-1:0] o_free_addr   [2],
    output logic       [            1:0] o_credit_valid,
    output logic       [       VC_W-1:0] o_credit_vc   [2],
    output tlp_class_e                   o_credit_cls  [2],
    output logic       [TLP_DCRED_W-1:0] o_credit_data [2]
);

  typedef struct packed {
    tlp_class_e             cls;
    logic                   ur;
    logic [TLP_DW_W-1:0]    dwords;
    logic [VC_W-1:0]        vc;
    logic [TLP_DCRED_W-1:0] dcred;
  } local_info_t;

  localparam int CELLS = 1 << ADDR_W;
  localparam int QUEUES = 2;

  // Per-TLP records and links
  local_info_t [ CELLS-1:0]             info_r;
  logic        [ CELLS-1:0][ADDR_W-1:0] next_r;

  // Lists
  logic        [       1:0]             push          [QUEUES];
  logic        [ADDR_W-1:0]             push_id       [     2];
  logic                                 push_aux      [     2];
  logic        [QUEUES-1:0]             list_valid;
  logic        [ADDR_W-1:0]             list_head     [QUEUES];
  // Local lists carry no side field
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 list_aux      [QUEUES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       1:0]             list_link_we  [QUEUES];
  logic        [ADDR_W-1:0]             list_link_addr[QUEUES] [2];
  logic        [QUEUES-1:0]             list_pop;

  // Output stage per queue
  logic        [QUEUES-1:0]             out_valid_r;
  logic        [QUEUES-1:0]             loading_r;
  logic        [ADDR_W-1:0]             out_id_r      [QUEUES];
  local_info_t                          out_info_r    [QUEUES];
  logic        [CELL_W-1:0]             out_data_r    [QUEUES];
  logic        [QUEUES-1:0]             want;
  logic                                 load_np;
  logic        [QUEUES-1:0]             pop;

  // Store records and link appends
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEGS; p++) begin
      if (i_push[p]) begin
        info_r[i_push_id[p]] <= '{
            cls: i_push_desc[p].cls,
            ur: (i_push_desc[p].action == ACT_UR),
            dwords: i_push_desc[p].dwords,
            vc: i_push_desc[p].vc,
            dcred: i_push_desc[p].data_credits
        };
      end
    end
    for (int q = 0; q < QUEUES; q++) begin
      for (int p = 0; p < 2; p++) begin
        if (list_link_we[q][p]) begin
          next_r[list_link_addr[q][p]] <= push_id[p];
        end
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_push
    assign push_id[p]  = i_push_id[p];
    assign push_aux[p] = 1'b0;
    assign push[0][p]  = i_push[p] && !i_push_np[p];
    assign push[1][p]  = i_push[p] && i_push_np[p];
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    ins_ibuf_list #(
        .ID_W (ADDR_W),
        .AUX_W(1)
    ) u_list (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_push         (push[q]),
        .i_push_id      (push_id),
        .i_push_aux     (push_aux),
        .i_pop          (list_pop[q]),
        .i_head_next_id (next_r[list_head[q]]),
        .i_head_next_aux(1'b0),
        .o_valid        (list_valid[q]),
        .o_head_id      (list_head[q]),
        .o_head_aux     (list_aux[q]),
        .o_link_we      (list_link_we[q]),
        .o_link_addr    (list_link_addr[q])
    );
  end

  // Load a head's first cell, posted queue first
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      want[q] = list_valid[q] && !out_valid_r[q] && !loading_r[q];
    end
    load_np     = !want[0];
    o_rd_valid  = (want != '0) && (loading_r == '0);
    o_rd_addr   = list_head[load_np];
    list_pop[0] = o_rd_valid && i_rd_grant && !load_np;
    list_pop[1] = o_rd_valid && i_rd_grant && load_np;
    pop[0]      = out_valid_r[0] && i_local_p_pop;
    pop[1]      = out_valid_r[1] && i_local_np_pop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
      loading_r   <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (list_pop[q]) begin
          loading_r[q] <= 1'b1;
        end else if (loading_r[q] && i_rd_data_valid) begin
          loading_r[q]   <= 1'b0;
          out_valid_r[q] <= 1'b1;
        end else if (pop[q]) begin
          out_valid_r[q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (list_pop[q]) begin
        out_id_r[q]   <= list_head[q];
        out_info_r[q] <= info_r[list_head[q]];
      end
      if (loading_r[q] && i_rd_data_valid) begin
        out_data_r[q] <= i_rd_data;
      end
    end
  end

  // Present the heads
  always_comb begin
    o_local_p         = '0;
    o_local_p.valid   = out_valid_r[0];
    o_local_p.cls     = out_info_r[0].cls;
    o_local_p.ur      = out_info_r[0].ur;
    o_local_p.dwords  = out_info_r[0].dwords;
    o_local_p.data    = out_data_r[0];
    o_local_np        = '0;
    o_local_np.valid  = out_valid_r[1];
    o_local_np.cls    = out_info_r[1].cls;
    o_local_np.ur     = out_info_r[1].ur;
    o_local_np.dwords = out_info_r[1].dwords;
    o_local_np.data   = out_data_r[1];
  end

  // Free the first cell and return the credits of a popped TLP
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      o_free_valid[q]   = pop[q];
      o_free_addr[q]    = out_id_r[q];
      o_credit_valid[q] = pop[q];
      o_credit_vc[q]    = out_info_r[q].vc;
      o_credit_cls[q]   = out_info_r[q].cls;
      o_credit_data[q]  = out_info_r[q].dcred;
    end
  end

`ifndef SYNTHESIS
  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(loading_r));
  a_load_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (loading_r != '0) == i_rd_data_valid);
`endif

endmodule
