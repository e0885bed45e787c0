// Ready lists per plane and egress
module ins_ibuf_ready
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS  = MAX_PORTS,
    parameter  int NUM_PLANES = MAX_PLANES,
    localparam int TAGS       = IBUF_TAGS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Reserved and bound TLPs from ins_seq
    input ready_push_t i_ready[NUM_SEGS],

    // Plane requests and grants
    output logic [ NUM_PORTS-1:0] o_plane_req      [NUM_PLANES],
    output logic [  NCELLS_W-1:0] o_plane_req_cells[NUM_PLANES][NUM_PORTS],
    input  logic [NUM_PLANES-1:0] i_plane_grant,
    input  logic [    PORT_W-1:0] i_plane_grant_dst[NUM_PLANES],

    // Granted tag per plane and the push lane that holds its metadata
    output logic [DESC_TAG_W-1:0] o_grant_tag [NUM_PLANES],
    output logic [NUM_PLANES-1:0] o_grant_lane,
    output logic [  NCELLS_W-1:0] o_grant_cells[NUM_PLANES],

    // Head of the list each plane granted last
    output logic [NUM_PLANES-1:0] o_spec_valid,
    output logic [    PORT_W-1:0] o_spec_dst  [NUM_PLANES],
    output logic [DESC_TAG_W-1:0] o_spec_tag  [NUM_PLANES],
    output logic [NUM_PLANES-1:0] o_spec_lane,

    // Every ready list of a plane is empty
    output logic [NUM_PLANES-1:0] o_lists_empty
);

  localparam int AUX_W = NCELLS_W + 1;
  localparam int LINK_W = DESC_TAG_W + AUX_W;

  // Links are stored 47 bits wide, so that the RAM wrapper lays each bank on three 128-word
  // macros instead of twelve 32-word ones. The read address, which follows the late grant,
  // then drives a quarter of the macro pins.
  localparam int LINK_RAM_W = 47;
  localparam int QUARTERS = 4;
  localparam int QUARTER_W = DESC_TAG_W - 2;

  // Link store banks per plane and push lane, and the lane that wrote each link
  logic [      TAGS-1:0]             link_lane_r;
  logic [  NUM_SEGS-1:0]             link_we       [NUM_PLANES];
  logic [DESC_TAG_W-1:0]             link_waddr    [NUM_PLANES] [NUM_SEGS];
  logic                              link_re       [NUM_PLANES];
  logic [DESC_TAG_W-1:0]             link_raddr    [NUM_PLANES];
  logic [LINK_RAM_W-1:0]             link_rdata    [NUM_PLANES] [NUM_SEGS];
  logic [  NUM_SEGS-1:0]             pend_we_r     [NUM_PLANES];
  logic [DESC_TAG_W-1:0]             pend_waddr_r  [NUM_PLANES] [NUM_SEGS];
  logic [  QUARTERS-1:0]             lane_we_r     [NUM_PLANES] [NUM_SEGS];
  logic [QUARTER_W-1:0]              lane_waddr_r  [NUM_PLANES] [NUM_SEGS] [QUARTERS];
  logic [    LINK_W-1:0]             pend_data_r   [  NUM_SEGS];
  logic [DESC_TAG_W-1:0]             read_addr_r   [NUM_PLANES];
  logic [  NUM_SEGS-1:0]             landed_we_r   [NUM_PLANES];
  logic [DESC_TAG_W-1:0]             landed_waddr_r[NUM_PLANES] [NUM_SEGS];
  logic [    LINK_W-1:0]             landed_data_r [  NUM_SEGS];
  logic [NUM_PLANES-1:0]             forward;
  logic [    LINK_W-1:0]             forward_data  [NUM_PLANES];
  logic [    PORT_W-1:0]             last_dst_r    [NUM_PLANES];
  logic [DESC_TAG_W-1:0]             link_id       [NUM_PLANES];
  logic [     AUX_W-1:0]             link_aux      [NUM_PLANES];

  // List state
  logic [ NUM_PORTS-1:0]             list_valid    [NUM_PLANES];
  logic [ NUM_PORTS-1:0]             list_busy     [NUM_PLANES];
  logic [DESC_TAG_W-1:0]             list_head     [NUM_PLANES] [NUM_PORTS];
  logic [     AUX_W-1:0]             list_aux      [NUM_PLANES] [NUM_PORTS];
  logic [ NUM_PORTS-1:0]             list_want     [NUM_PLANES];
  logic [ NUM_PORTS-1:0]             list_on_pop   [NUM_PLANES];
  logic [ NUM_PORTS-1:0]             list_go       [NUM_PLANES];
  logic [DESC_TAG_W-1:0]             list_raddr    [NUM_PLANES] [NUM_PORTS];
  logic [           1:0]             list_link_we  [NUM_PLANES] [NUM_PORTS];
  logic [DESC_TAG_W-1:0]             list_link_addr[NUM_PLANES] [NUM_PORTS] [2];
  logic [DESC_TAG_W-1:0]             push_tag      [         2];
  logic [     AUX_W-1:0]             push_aux      [         2];

  for (genvar p = 0; p < NUM_SEGS; p++) begin : g_push
    assign push_tag[p] = i_ready[p].tag;
    assign push_aux[p] = {i_ready[p].meta.ncells, 1'(p)};
  end

  // One list per plane and egress
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane
    for (genvar e = 0; e < NUM_PORTS; e++) begin : g_egress
      logic [1:0] push;
      logic       pop;
      for (genvar p = 0; p < NUM_SEGS; p++) begin : g_match
        assign push[p] = i_ready[p].valid && (int'(i_ready[p].plane) == k) &&
                         (int'(i_ready[p].meta.dst) == e);
      end
      assign pop = i_plane_grant[k] && (int'(i_plane_grant_dst[k]) == e);

      ins_ibuf_list #(
          .ID_W (DESC_TAG_W),
          .AUX_W(AUX_W)
      ) u_list (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_push      (push),
          .i_push_id   (push_tag),
          .i_push_aux  (push_aux),
          .i_pop       (pop),
          .o_fetch_want(list_want[k][e]),
          .o_fetch_on_pop(list_on_pop[k][e]),
          .o_link_raddr(list_raddr[k][e]),
          .i_fetch_go  (list_go[k][e]),
          .i_link_id   (link_id[k]),
          .i_link_aux  (link_aux[k]),
          .o_valid     (list_valid[k][e]),
          .o_busy      (list_busy[k][e]),
          .o_head_id   (list_head[k][e]),
          .o_head_aux  (list_aux[k][e]),
          .o_link_we   (list_link_we[k][e]),
          .o_link_waddr(list_link_addr[k][e])
      );
    end

    // Give the plane's one link read to the granted list, else to the lowest list waiting
    always_comb begin
      logic [NUM_PORTS-1:0] popped;
      popped      = NUM_PORTS'(i_plane_grant[k]) << i_plane_grant_dst[k];
      list_go[k]  = popped & list_on_pop[k];
      if (list_go[k] == '0) begin
        list_go[k] = list_want[k] & (~list_want[k] + 1'b1);
      end
    end

    // Gather the plane's link writes and its one link read with an OR
    always_comb begin
      link_we[k]  = '0;
      link_re[k]  = 1'b0;
      link_raddr[k] = '0;
      for (int p = 0; p < NUM_SEGS; p++) begin
        link_waddr[k][p] = '0;
      end
      for (int e = 0; e < NUM_PORTS; e++) begin
        for (int p = 0; p < NUM_SEGS; p++) begin
          link_we[k][p]    = link_we[k][p] | list_link_we[k][e][p];
          link_waddr[k][p] = link_waddr[k][p] |
                             ({DESC_TAG_W{list_link_we[k][e][p]}} & list_link_addr[k][e][p]);
        end
        link_re[k]    = link_re[k] | list_go[k][e];
        link_raddr[k] = link_raddr[k] | ({DESC_TAG_W{list_go[k][e]}} & list_raddr[k][e]);
      end
    end

    for (genvar p = 0; p < NUM_SEGS; p++) begin : g_lane
      ins_ram_2p #(
          .DEPTH(TAGS),
          .WIDTH(LINK_RAM_W)
      ) u_links (
          .i_clk  (i_clk),
          .i_re   (link_re[k]),
          .i_raddr(ibuf_tag_fold(link_raddr[k])),
          .o_rdata(link_rdata[k][p]),
          .i_we   (pend_we_r[k][p]),
          .i_waddr(ibuf_tag_fold(pend_waddr_r[k][p])),
          .i_wdata(LINK_RAM_W'(pend_data_r[p]))
      );
    end

    // Take the link from the bank its lane wrote, or from a write that was still held in
    // the read cycle. The match is made a cycle after the read, from registers alone, so the
    // late grant only reaches the read address.
    always_comb begin
      forward[k]      = 1'b0;
      forward_data[k] = landed_data_r[0];
      for (int p = 0; p < NUM_SEGS; p++) begin
        if (landed_we_r[k][p] && (landed_waddr_r[k][p] == read_addr_r[k])) begin
          forward[k]      = 1'b1;
          forward_data[k] = landed_data_r[p];
        end
      end
    end

    assign {link_id[k], link_aux[k]} = forward[k] ? forward_data[k] :
                                       LINK_W'(link_rdata[k][link_lane_r[read_addr_r[k]]]);
  end

  // Hold link writes for a cycle before they reach the banks and the lane bits, because
  // their addresses fan out to every tag. The lane bits take the address in four quarters,
  // each zero outside its quarter, so that no one register drives all of them. A link is never read in the cycle it is written,
  // so only a write pending in the read cycle must be forwarded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        pend_we_r[k] <= '0;
        for (int p = 0; p < NUM_SEGS; p++) begin
          lane_we_r[k][p] <= '0;
        end
      end
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        pend_we_r[k] <= link_we[k];
        for (int p = 0; p < NUM_SEGS; p++) begin
          for (int q = 0; q < QUARTERS; q++) begin
            lane_we_r[k][p][q] <= link_we[k][p] &&
                                  (int'(link_waddr[k][p][DESC_TAG_W-1:QUARTER_W]) == q);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEGS; p++) begin
      pend_data_r[p] <= {push_tag[p], push_aux[p]};
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      for (int p = 0; p < NUM_SEGS; p++) begin
        pend_waddr_r[k][p] <= link_waddr[k][p];
        for (int q = 0; q < QUARTERS; q++) begin
          if (int'(link_waddr[k][p][DESC_TAG_W-1:QUARTER_W]) == q) begin
            lane_waddr_r[k][p][q] <= link_waddr[k][p][QUARTER_W-1:0];
          end else begin
            lane_waddr_r[k][p][q] <= '0;
          end
          if (lane_we_r[k][p][q] && (q * (1 << QUARTER_W) < TAGS)) begin
            link_lane_r[q*(1<<QUARTER_W)+int'(lane_waddr_r[k][p][q])] <= 1'(p);
          end
        end
      end
    end
  end

  // Keep the held writes of the read cycle for the match in the next one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        landed_we_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        landed_we_r[k] <= pend_we_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    landed_data_r <= pend_data_r;
    for (int k = 0; k < NUM_PLANES; k++) begin
      read_addr_r[k]    <= link_raddr[k];
      landed_waddr_r[k] <= pend_waddr_r[k];
    end
  end

  // Remember the list each plane granted last
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        last_dst_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (i_plane_grant[k]) begin
          last_dst_r[k] <= i_plane_grant_dst[k];
        end
      end
    end
  end

  // Offer the head of the list each plane granted last. Nothing here depends on the grants
  // or pushes of the cycle, which arrive late.
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      o_spec_valid[k] = list_valid[k][int'(last_dst_r[k])];
      o_spec_dst[k]   = last_dst_r[k];
      o_spec_tag[k]   = list_head[k][int'(last_dst_r[k])];
      o_spec_lane[k]  = list_aux[k][int'(last_dst_r[k])][0];
    end
  end

  // Show the heads, take the granted one
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      o_grant_tag[k]   = list_head[k][int'(i_plane_grant_dst[k])];
      o_grant_lane[k]  = list_aux[k][int'(i_plane_grant_dst[k])][0];
      o_grant_cells[k] = list_aux[k][int'(i_plane_grant_dst[k])][AUX_W-1:1];
      o_plane_req[k]   = list_valid[k];
      o_lists_empty[k] = (list_busy[k] == '0);
      for (int e = 0; e < NUM_PORTS; e++) begin
        o_plane_req_cells[k][e] = list_aux[k][e][AUX_W-1:1];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_SEGS; p++) begin : g_push_checks
    a_push_plane_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ready[p].valid |-> (int'(i_ready[p].plane) < NUM_PLANES));
    a_push_dst_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ready[p].valid |-> (int'(i_ready[p].meta.dst) < NUM_PORTS));
  end
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_grant_checks
    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_plane_grant[k] |-> list_valid[k][int'(i_plane_grant_dst[k])]);
    for (genvar p = 0; p < NUM_SEGS; p++) begin : g_link_checks
      a_link_read_after_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (link_re[k] && link_we[k][p]) |-> (link_waddr[k][p] != link_raddr[k]));
    end
    a_one_link_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(list_go[k]));
  end
`endif

endmodule
