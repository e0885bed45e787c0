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

  localparam int QUEUES = 2;
  localparam int DEPTH = 256;

  typedef struct packed {
    logic [ADDR_W-1:0] id;
    local_info_t       info;
  } local_entry_t;

  localparam int ENTRY_W = $bits(local_entry_t);

  // Queues in RAM
  logic         [        1:0] push        [QUEUES];
  logic         [ENTRY_W-1:0] push_entry  [     2];
  logic         [ENTRY_W-1:0] queue_out   [QUEUES];
  local_entry_t               queue_head  [QUEUES];
  logic         [QUEUES-1:0]  list_valid;
  logic         [ADDR_W-1:0]  list_head   [QUEUES];
  logic         [QUEUES-1:0]  list_pop;
  logic         [QUEUES-1:0]  list_pop_r;

  // Output stage per queue
  logic         [QUEUES-1:0]  out_valid_r;
  logic         [QUEUES-1:0]  loading_r;
  logic         [ADDR_W-1:0]  out_id_r    [QUEUES];
  local_info_t                out_info_r  [QUEUES];
  logic         [CELL_W-1:0]  out_data_r  [QUEUES];
  logic         [QUEUES-1:0]  want;
  logic                       load_np;
  logic         [QUEUES-1:0]  pop;

  // Queue each TLP with its first cell and record
  for (genvar p = 0; p < 2; p++) begin : g_push
    local_entry_t entry;
    assign entry.id         = i_push_id[p];
    assign entry.info.cls   = i_push_desc[p].cls;
    assign entry.info.ur    = (i_push_desc[p].action == ACT_UR);
    assign entry.info.dwords = i_push_desc[p].dwords;
    assign entry.info.vc    = i_push_desc[p].vc;
    assign entry.info.dcred = i_push_desc[p].data_credits;
    assign push_entry[p]    = entry;
    assign push[0][p]       = i_push[p] && !i_push_np[p];
    assign push[1][p]       = i_push[p] && i_push_np[p];
  end

  // Store a cycle's pushes as one word, so each queue needs one RAM write a cycle and its
  // table is large enough for a macro
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    ins_ibuf_pair_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (push[q]),
        .i_data (push_entry),
        .i_pop  (list_pop_r[q]),
        .o_valid(list_valid[q]),
        .o_data (queue_out[q])
    );

    assign queue_head[q] = local_entry_t'(queue_out[q]);
    assign list_head[q]  = queue_head[q].id;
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

  // Apply the pop a cycle after the grant, which keeps the read grant off the queue
  // pointers. The loading flag holds the queue meanwhile.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
      loading_r   <= '0;
      list_pop_r  <= '0;
    end else begin
      list_pop_r  <= list_pop;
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
        out_info_r[q] <= queue_head[q].info;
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
