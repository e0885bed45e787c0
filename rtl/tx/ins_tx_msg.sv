// INTx collapse and PME_TO_Ack rounds
module ins_tx_msg
  import ins_pkg::*;
  import ins_tx_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Link state and PME_TO_Ack settings, registered
    input logic                 i_link_up,
    input logic                 i_link_fall,
    input logic [NUM_PORTS-1:0] i_ports_up,
    input logic [NUM_PORTS-1:0] i_downstream,
    input logic [    RID_W-1:0] i_bridge_id,

    // PME_Turn_Off broadcast on the upstream port, registered
    input logic                 i_pme_turn_off,
    input logic [NUM_PORTS-1:0] i_pme_turn_off_mask,

    // Posted queue heads
    input logic     [NUM_QUEUES-1:0] i_head_valid,
    input tx_desc_t                  i_head      [NUM_QUEUES],

    // Drop and edit flags per queue head
    output logic [NUM_QUEUES-1:0] o_intx_drop,
    output logic [NUM_QUEUES-1:0] o_intx_change,
    output logic [NUM_QUEUES-1:0] o_pme_drop,
    output logic [           1:0] o_intx_out_pin[NUM_VCS],

    // Queue TLP leaving, with its head
    input logic       i_take,
    input tlp_class_e i_take_cls,
    // Only the source and message fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input tx_desc_t   i_take_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       i_take_pme,

    // The round's own PME_TO_Ack into the free local slot
    input  logic              i_slot_busy,
    output logic              o_pme_load,
    output logic [CELL_W-1:0] o_pme_tlp
);

  localparam int INTX_PINS = 4;
  localparam int SOURCE_W = $clog2(NUM_PORTS);

  // INTx virtual wires per source port and pin
  logic [NUM_PORTS*INTX_PINS-1:0] wire_r;
  logic [          INTX_PINS-1:0] wire_collapsed;

  // PME_TO_Ack rounds
  logic [          NUM_PORTS-1:0] pme_acked_r;
  logic [          NUM_PORTS-1:0] pme_acked;
  logic [          NUM_PORTS-1:0] pme_members_r;
  logic [          NUM_PORTS-1:0] pme_members;
  logic                           pme_open_r;
  logic                           pme_open;
  logic                           pme_taken_r;
  logic [             PORT_W-1:0] pme_src_r;
  logic                           pme_round_done;
  logic                           pme_owed_r;

  // Collapse INTx wires after the swizzle by the source device number
  function automatic logic [INTX_PINS-1:0] collapse(input logic [NUM_PORTS*INTX_PINS-1:0] wires);
    logic [INTX_PINS-1:0] pins;
    pins = '0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int n = 0; n < INTX_PINS; n++) begin
        pins[(n+s)%INTX_PINS] = pins[(n+s)%INTX_PINS] | wires[s*INTX_PINS+n];
      end
    end
    return pins;
  endfunction

  always_comb begin
    wire_collapsed = collapse(wire_r);
    o_intx_drop    = '0;
    o_intx_change  = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      logic [NUM_PORTS*INTX_PINS-1:0] wires;
      logic [INTX_PINS-1:0] collapsed_nxt;
      /* verilator lint_off UNUSEDSIGNAL */
      tx_desc_t head;
      /* verilator lint_on UNUSEDSIGNAL */
      head  = i_head[v*NUM_CLASSES+POSTED];
      wires = wire_r;
      if (int'(head.src) < NUM_PORTS) begin
        wires[{head.src[SOURCE_W-1:0], head.intx_pin}] = head.intx_assert;
      end
      collapsed_nxt = collapse(wires);
      o_intx_out_pin[v] = head.intx_pin + head.src[1:0];
      o_intx_change[v*NUM_CLASSES+POSTED] = i_head_valid[v*NUM_CLASSES+POSTED] && head.intx &&
        (wire_collapsed[o_intx_out_pin[v]] != collapsed_nxt[o_intx_out_pin[v]]);
      o_intx_drop[v*NUM_CLASSES+POSTED] = i_head_valid[v*NUM_CLASSES+POSTED] && head.intx &&
        !o_intx_change[v*NUM_CLASSES+POSTED];
    end
  end

  // Drop every forwarded PME_TO_Ack; the round's own one is generated below
  always_comb begin
    o_pme_drop = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      o_pme_drop[v*NUM_CLASSES+POSTED] = i_head_valid[v*NUM_CLASSES+POSTED] &&
                                         i_head[v*NUM_CLASSES+POSTED].pme_ack;
    end
  end

  // Record the wire an INTx message leaves with. A message taken in the cycle of a link
  // fall is discarded, so it leaves the wire as it was.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wire_r <= '0;
    end else if (i_take && !i_link_fall && (i_take_cls == CLS_P) && i_take_head.intx &&
                 (int'(i_take_head.src) < NUM_PORTS)) begin
      wire_r[{i_take_head.src[SOURCE_W-1:0], i_take_head.intx_pin}] <= i_take_head.intx_assert;
    end
  end

  // Note each forwarded PME_TO_Ack as it leaves the queue, a cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pme_taken_r <= 1'b0;
      pme_src_r   <= '0;
    end else begin
      pme_taken_r <= i_take && i_take_pme;
      pme_src_r   <= i_take_head.src;
    end
  end

  // Open a round on a PME_Turn_Off, with the ports its copies went to whose link is still up.
  // A second one while a round is open adds its ports to that round, and the answers already
  // taken stand, so the round ends with one acknowledgement for both. A port whose link comes
  // up later never received the PME_Turn_Off and is not a member, and a member whose link
  // goes down leaves the round.
  always_comb begin
    pme_members = pme_open_r ? pme_members_r : '0;
    if (i_pme_turn_off) begin
      pme_members = pme_members | i_pme_turn_off_mask;
    end
    pme_members = pme_members & i_ports_up & i_downstream;
    pme_acked   = pme_acked_r;
    if (pme_taken_r && (int'(pme_src_r) < NUM_PORTS)) begin
      pme_acked[pme_src_r[SOURCE_W-1:0]] = 1'b1;
    end
    pme_acked      = pme_acked & pme_members;
    pme_open       = pme_open_r || i_pme_turn_off;
    pme_round_done = pme_open && (pme_acked != '0) && ((pme_members & ~pme_acked) == '0);
  end

  // A round whose members have all gone down ends without a message
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_fall) begin
      pme_acked_r   <= '0;
      pme_members_r <= '0;
      pme_open_r    <= 1'b0;
      pme_owed_r    <= 1'b0;
    end else begin
      pme_acked_r   <= pme_round_done ? '0 : pme_acked;
      pme_members_r <= pme_members;
      pme_open_r    <= pme_open && !pme_round_done && (pme_members != '0);
      if (pme_round_done) begin
        pme_owed_r <= 1'b1;
      end else if (o_pme_load) begin
        pme_owed_r <= 1'b0;
      end
    end
  end

  // Send the round's PME_TO_Ack from the upstream bridge through the local slot
  assign o_pme_load = pme_owed_r && !i_slot_busy && i_link_up;
  assign o_pme_tlp = CELL_W'({
    64'h0,
    i_bridge_id,
    8'h00,
    MSG_PME_TO_ACK,
    3'b001,
    TYPE_MSG_GATHER,
    24'h0
  });

`ifndef SYNTHESIS
  a_round_on_turn_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!pme_open_r && !i_pme_turn_off) |=> !pme_open_r);

  a_acked_members :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pme_open_r |-> ((pme_acked_r & ~pme_members_r) == '0));
`endif

endmodule
