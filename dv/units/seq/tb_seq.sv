// Sequencing unit harness
module tb_seq
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = 4,
    parameter int NUM_PLANES = 2,
    parameter int TBL_W      = 28,
    parameter int TBL_SLOTS  = 6,
    localparam int TBL_SLOT_W = $clog2(TBL_SLOTS)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic [                      PORT_W-1:0] i_port_id,
    input  logic [  NUM_SEGS*$bits(voq_desc_t)-1:0] i_enq_flat,
    output logic [ NUM_PORTS*$bits(resv_req_t)-1:0] o_req_flat,
    input  logic [ NUM_PORTS*$bits(resv_rsp_t)-1:0] i_rsp_flat,
    output logic [   NUM_SEGS*$bits(bal_req_t)-1:0] o_bal_req_flat,
    input  logic [   NUM_SEGS*$bits(bal_rsp_t)-1:0] i_bal_rsp_flat,
    output logic [NUM_SEGS*$bits(ready_push_t)-1:0] o_ready_flat,
    output logic [                  NUM_PLANES-1:0] o_bind_pending,

    // Link writes that waited for their bank, and link reads taken from a queued write
    output logic [31:0] o_order_waits,
    output logic [31:0] o_order_forwards,
    output logic [31:0] o_skip_waits,
    output logic [31:0] o_skip_forwards,
    output logic [31:0] o_info_forwards,

    // A tag table with slots alone, with one copy and with a copy per read
    input  logic [             1:0] i_tbl_we,
    input  logic [2*DESC_TAG_W-1:0] i_tbl_waddr_flat,
    input  logic [     2*TBL_W-1:0] i_tbl_wdata_flat,
    input  logic [             1:0] i_tbl_wturn,
    input  logic [2*TBL_SLOT_W-1:0] i_tbl_wslot_flat,
    input  logic [             1:0] i_tbl_wbank,
    input  logic [             1:0] i_tbl_drop,
    input  logic [2*TBL_SLOT_W-1:0] i_tbl_drop_slot_flat,
    input  logic [2*DESC_TAG_W-1:0] i_tbl_drop_addr_flat,
    input  logic [             1:0] i_tbl_re_one,
    input  logic [2*DESC_TAG_W-1:0] i_tbl_raddr_one_flat,
    input  logic [2*TBL_SLOT_W-1:0] i_tbl_rslot_one_flat,
    output logic [     2*TBL_W-1:0] o_tbl_rdata_one_flat,
    input  logic [             1:0] i_tbl_re_two,
    input  logic [2*DESC_TAG_W-1:0] i_tbl_raddr_two_flat,
    input  logic [2*TBL_SLOT_W-1:0] i_tbl_rslot_two_flat,
    output logic [     2*TBL_W-1:0] o_tbl_rdata_two_flat
);

  voq_desc_t   enq    [ NUM_SEGS];
  resv_req_t   req    [NUM_PORTS];
  resv_rsp_t   rsp    [NUM_PORTS];
  bal_req_t    bal_req[ NUM_SEGS];
  bal_rsp_t    bal_rsp[ NUM_SEGS];
  ready_push_t ready  [ NUM_SEGS];

  // Flatten the unpacked ports for the testbench
  for (genvar l = 0; l < NUM_SEGS; l++) begin : g_lane
    assign enq[l] = i_enq_flat[l*$bits(voq_desc_t)+:$bits(voq_desc_t)];
    assign bal_rsp[l] = i_bal_rsp_flat[l*$bits(bal_rsp_t)+:$bits(bal_rsp_t)];
    assign o_bal_req_flat[l*$bits(bal_req_t)+:$bits(bal_req_t)] = bal_req[l];
    assign o_ready_flat[l*$bits(ready_push_t)+:$bits(ready_push_t)] = ready[l];
  end

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_egress
    assign rsp[e] = i_rsp_flat[e*$bits(resv_rsp_t)+:$bits(resv_rsp_t)];
    assign o_req_flat[e*$bits(resv_req_t)+:$bits(resv_req_t)] = req[e];
  end

  ins_seq #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_id     (i_port_id),
      .i_enq         (enq),
      .o_resv_req    (req),
      .i_resv_rsp    (rsp),
      .o_bal_req     (bal_req),
      .i_bal_rsp     (bal_rsp),
      .o_ready       (ready),
      .o_bind_pending(o_bind_pending)
  );

  logic [DESC_TAG_W-1:0] tbl_waddr    [2];
  logic [     TBL_W-1:0] tbl_wdata    [2];
  logic [DESC_TAG_W-1:0] tbl_raddr_one[2];
  logic [     TBL_W-1:0] tbl_rdata_one[2];
  logic [DESC_TAG_W-1:0] tbl_raddr_two[2];
  logic [     TBL_W-1:0] tbl_rdata_two[2];
  logic [TBL_SLOT_W-1:0] tbl_wslot    [2];
  logic [TBL_SLOT_W-1:0] tbl_drop_slot[2];
  logic [DESC_TAG_W-1:0] tbl_drop_addr[2];
  logic [TBL_SLOT_W-1:0] tbl_rslot_one[2];
  logic [TBL_SLOT_W-1:0] tbl_rslot_two[2];

  for (genvar l = 0; l < 2; l++) begin : g_table_lane
    assign tbl_waddr[l] = i_tbl_waddr_flat[l*DESC_TAG_W+:DESC_TAG_W];
    assign tbl_wdata[l] = i_tbl_wdata_flat[l*TBL_W+:TBL_W];
    assign tbl_raddr_one[l] = i_tbl_raddr_one_flat[l*DESC_TAG_W+:DESC_TAG_W];
    assign tbl_raddr_two[l] = i_tbl_raddr_two_flat[l*DESC_TAG_W+:DESC_TAG_W];
    assign o_tbl_rdata_one_flat[l*TBL_W+:TBL_W] = tbl_rdata_one[l];
    assign o_tbl_rdata_two_flat[l*TBL_W+:TBL_W] = tbl_rdata_two[l];
    assign tbl_wslot[l] = i_tbl_wslot_flat[l*TBL_SLOT_W+:TBL_SLOT_W];
    assign tbl_drop_slot[l] = i_tbl_drop_slot_flat[l*TBL_SLOT_W+:TBL_SLOT_W];
    assign tbl_drop_addr[l] = i_tbl_drop_addr_flat[l*DESC_TAG_W+:DESC_TAG_W];
    assign tbl_rslot_one[l] = i_tbl_rslot_one_flat[l*TBL_SLOT_W+:TBL_SLOT_W];
    assign tbl_rslot_two[l] = i_tbl_rslot_two_flat[l*TBL_SLOT_W+:TBL_SLOT_W];
  end

  ins_seq_table #(
      .WIDTH     (TBL_W),
      .RAM_W     (47),
      .TAGS      (IBUF_TAGS),
      .TAG_W     (DESC_TAG_W),
      .COPIES    (1),
      .SLOTS     (TBL_SLOTS)
  ) u_table_one (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_we       (i_tbl_we),
      .i_waddr    (tbl_waddr),
      .i_wdata    (tbl_wdata),
      .i_wturn    (i_tbl_wturn),
      .i_wslot    (tbl_wslot),
      .i_wbank    (i_tbl_wbank),
      .i_drop     (i_tbl_drop),
      .i_drop_slot(tbl_drop_slot),
      .i_drop_addr(tbl_drop_addr),
      .i_re       (i_tbl_re_one),
      .i_raddr    (tbl_raddr_one),
      .i_rslot    (tbl_rslot_one),
      .o_rdata    (tbl_rdata_one)
  );

  ins_seq_table #(
      .WIDTH     (TBL_W),
      .TAGS      (IBUF_TAGS),
      .TAG_W     (DESC_TAG_W),
      .COPIES    (2),
      .SLOTS     (TBL_SLOTS)
  ) u_table_two (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_we       (i_tbl_we),
      .i_waddr    (tbl_waddr),
      .i_wdata    (tbl_wdata),
      .i_wturn    (i_tbl_wturn),
      .i_wslot    (tbl_wslot),
      .i_wbank    (i_tbl_wbank),
      .i_drop     (i_tbl_drop),
      .i_drop_slot(tbl_drop_slot),
      .i_drop_addr(tbl_drop_addr),
      .i_re       (i_tbl_re_two),
      .i_raddr    (tbl_raddr_two),
      .i_rslot    (tbl_rslot_two),
      .o_rdata    (tbl_rdata_two)
  );

  // Hold the checks off until an edge that samples i_rst_n low has cleared the control state,
  // which Verilator starts from random values. The write stage of a table is one of them, and it
  // would otherwise write a RAM at a random word in the first cycle.
  logic [1:0] start_edges = '0;

  initial $assertoff;

  always @(posedge i_clk) begin
    if (start_edges != 2'd3) begin
      start_edges <= start_edges + 2'd1;
    end
    if (start_edges == 2'd1) begin
      $asserton;
    end
  end

  // Count link writes held in their stream's slot, and reads taken from a slot or a write
  // not yet landed
  function automatic logic [31:0] count_of(input logic [1:0] bits);
    return 32'(bits[0]) + 32'(bits[1]);
  endfunction

  logic [1:0] order_wait;
  logic [1:0] skip_wait;
  logic [1:0] order_forward;
  logic [1:0] skip_forward;
  logic [1:0] info_forward;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      order_wait[b]    = u_dut.u_order.i_we[b] && u_dut.u_order.i_waddr[b][0] != u_dut.u_order.i_wbank[b];
      skip_wait[b]     = u_dut.u_skip.i_we[b] && u_dut.u_skip.i_waddr[b][0] != u_dut.u_skip.i_wbank[b];
      order_forward[b] = (u_dut.u_order.fwd_hit[b] || u_dut.u_order.held_hit[b]) && u_dut.u_order.i_re[b];
      skip_forward[b]  = (u_dut.u_skip.fwd_hit[b] || u_dut.u_skip.held_hit[b]) && u_dut.u_skip.i_re[b];
      info_forward[b]  = u_dut.u_bind.u_info.fwd_hit[b] && u_dut.u_bind.u_info.i_re[b];
    end
  end

  // Track the most link writes held at once in each table
  int order_held;
  int skip_held;
  int order_deepest;
  int skip_deepest;

  always_comb begin
    order_held = 0;
    skip_held  = 0;
    for (int s = 0; s < $size(u_dut.u_order.held_r); s++) begin
      order_held += int'(u_dut.u_order.held_r[s].valid);
    end
    for (int s = 0; s < $size(u_dut.u_skip.held_r); s++) begin
      skip_held += int'(u_dut.u_skip.held_r[s].valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_deepest <= 0;
      skip_deepest  <= 0;
    end else begin
      if (order_held > order_deepest) order_deepest <= order_held;
      if (skip_held > skip_deepest) skip_deepest <= skip_held;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_order_waits    <= '0;
      o_order_forwards <= '0;
      o_skip_waits     <= '0;
      o_skip_forwards  <= '0;
      o_info_forwards  <= '0;
    end else begin
      o_order_waits    <= o_order_waits + count_of(order_wait);
      o_order_forwards <= o_order_forwards + count_of(order_forward);
      o_skip_waits     <= o_skip_waits + count_of(skip_wait);
      o_skip_forwards  <= o_skip_forwards + count_of(skip_forward);
      o_info_forwards  <= o_info_forwards + count_of(info_forward);
    end
  end

endmodule
