// Output class queues and posted counts
module ins_tx_queues
  import ins_pkg::*;
  import ins_tx_pkg::*;
#(
    localparam int LANES = CELLS_PER_BEAT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and link state
    input logic i_upstream,
    input logic i_link_fall,

    // Written cells in arrival order
    input tx_ret_t i_ret[LANES],

    // Heads for the scheduler
    output logic     [NUM_QUEUES-1:0] o_head_valid,
    output tx_desc_t                  o_head        [NUM_QUEUES],
    output logic     [NUM_QUEUES-1:0] o_head_met,
    output logic     [NUM_QUEUES-1:0] o_head_stale,
    output logic     [NUM_QUEUES-1:0] o_second_valid,
    output tx_desc_t                  o_second      [NUM_QUEUES],
    output logic     [NUM_QUEUES-1:0] o_second_met,
    input  logic     [           1:0] i_desc_pops   [NUM_QUEUES],

    // Cell addresses for the output stage
    input  logic [   QUEUE_W-1:0] i_fetch_queue,
    input  logic [           2:0] i_fetch_count,
    output logic [TXQ_ADDR_W-1:0] o_fetch_addr [LANES]
);

  // Header facts and posted tag carried from a TLP's first cell
  typedef struct packed {
    logic [POST_TAG_W-1:0] posted_tag;
    tx_hdr_info_t          info;
  } tx_carry_t;

  logic      [   QUEUE_W-1:0] lane_queue [     LANES];
  tx_carry_t                  lane_carry [     LANES];
  tx_carry_t                  carry_r    [NUM_QUEUES];
  tx_carry_t                  carry_nxt  [NUM_QUEUES];
  tx_desc_t                   lane_desc  [     LANES];
  logic      [     LANES-1:0] lane_stale;
  logic      [     LANES-1:0] addr_push  [NUM_QUEUES];
  logic      [     LANES-1:0] desc_push  [NUM_QUEUES];
  logic      [           2:0] addr_pop   [NUM_QUEUES];
  logic      [TXQ_ADDR_W-1:0] head_addr  [NUM_QUEUES] [LANES];
  logic      [POST_TAG_W-1:0] posted_left_r[NUM_VCS];
  logic      [           1:0] posted_pops_r[NUM_VCS];
  // The descriptor counts are checked by the queues themselves
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [TXQ_DESC_CNT_W-1:0] desc_count [NUM_QUEUES];
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int ring_of(input int cls);
    return (cls == POSTED) ? CAP_P : (cls == NON_POSTED) ? CAP_NP : CAP_CPL;
  endfunction

  // Carry each first cell's facts to the later cells of its queue
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      carry_nxt[q] = carry_r[q];
    end
    for (int l = 0; l < LANES; l++) begin
      lane_queue[l] = QUEUE_W'(i_ret[l].meta.vc * NUM_CLASSES + i_ret[l].meta.cls);
      lane_carry[l] = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (lane_queue[l] == QUEUE_W'(unsigned'(q))) begin
          if (i_ret[l].valid && i_ret[l].first) begin
            carry_nxt[q] = '{posted_tag: i_ret[l].posted_tag, info: i_ret[l].info};
          end
          lane_carry[l] = carry_nxt[q];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        carry_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        carry_r[q] <= carry_nxt[q];
      end
    end
  end

  // Describe each TLP at its last cell
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      // The destination, sequence, barrier and pool fields are not needed here
      /* verilator lint_off UNUSEDSIGNAL */
      cell_meta_t meta;
      /* verilator lint_on UNUSEDSIGNAL */
      meta = i_ret[l].meta;
      lane_desc[l] = '{
          src: meta.src,
          ro: meta.ro,
          ncells: meta.ncells,
          dwords: meta.dwords,
          data_credits: lane_carry[l].info.data_credits,
          posted_tag: lane_carry[l].posted_tag,
          intx: i_upstream && (meta.cls == CLS_P) && lane_carry[l].info.intx,
          intx_pin: lane_carry[l].info.intx_pin,
          intx_assert: lane_carry[l].info.intx_assert,
          pme_ack: i_upstream && (meta.cls == CLS_P) && lane_carry[l].info.pme_ack
      };
      lane_stale[l] = i_ret[l].stale;
    end
  end

  // Sort lanes into queues
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int l = 0; l < LANES; l++) begin
        addr_push[q][l] = i_ret[l].valid && (lane_queue[l] == QUEUE_W'(unsigned'(q)));
        desc_push[q][l] = addr_push[q][l] && i_ret[l].last;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    localparam int CLS = q % NUM_CLASSES;
    localparam int VC = q / NUM_CLASSES;
    logic [TXQ_ADDR_W-1:0] ret_addr[LANES];
    tx_desc_t              queue_desc[LANES];
    for (genvar l = 0; l < LANES; l++) begin : g_addr
      assign ret_addr[l] = i_ret[l].addr;

      // Store no message fields outside the posted queue, and no source in the completion
      // queue, since nothing reads them there
      always_comb begin
        queue_desc[l] = lane_desc[l];
        if (CLS != POSTED) begin
          queue_desc[l].intx        = 1'b0;
          queue_desc[l].intx_pin    = '0;
          queue_desc[l].intx_assert = 1'b0;
          queue_desc[l].pme_ack     = 1'b0;
        end
        if (CLS == COMPLETION) begin
          queue_desc[l].src = '0;
        end
      end
    end
    ins_tx_queue #(
        .RING_DEPTH(ring_of(CLS)),
        .DESC_DEPTH(TXQ_DESC_DEPTH),
        .ORDERED   (CLS != POSTED),
        .RO_EXEMPT (CLS == COMPLETION)
    ) u_queue (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_addr_push   (addr_push[q]),
        .i_addr        (ret_addr),
        .i_desc_push   (desc_push[q]),
        .i_desc        (queue_desc),
        .o_head_valid  (o_head_valid[q]),
        .o_head        (o_head[q]),
        .o_head_met    (o_head_met[q]),
        .o_head_stale  (o_head_stale[q]),
        .o_second_valid(o_second_valid[q]),
        .o_second      (o_second[q]),
        .o_second_met  (o_second_met[q]),
        .i_desc_pops   (i_desc_pops[q]),
        .o_head_addr   (head_addr[q]),
        .i_addr_pop    (addr_pop[q]),
        .i_posted_left (posted_left_r[VC]),
        .i_link_fall   (i_link_fall),
        .i_desc_stale  (lane_stale),
        .o_desc_count  (desc_count[q])
    );
  end

  // Count posted TLPs that have left, per VC. The count takes its pops a cycle late, which
  // only holds NP and CPL TLPs back, to keep the pick off its adder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        posted_pops_r[v] <= '0;
        posted_left_r[v] <= '0;
      end
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        posted_pops_r[v] <= i_desc_pops[v*NUM_CLASSES+POSTED];
        posted_left_r[v] <= posted_left_r[v] + POST_TAG_W'(posted_pops_r[v]);
      end
    end
  end

  // Hand out the fetched queue's next cell addresses
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      addr_pop[q] = (i_fetch_queue == QUEUE_W'(unsigned'(q))) ? i_fetch_count : 3'd0;
    end
    for (int l = 0; l < LANES; l++) begin
      o_fetch_addr[l] = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_fetch_queue == QUEUE_W'(unsigned'(q))) begin
          o_fetch_addr[l] = head_addr[q][l];
        end
      end
    end
  end

endmodule
