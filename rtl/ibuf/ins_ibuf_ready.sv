// Tag store and ready lists per plane and egress
module ins_ibuf_ready
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS  = MAX_PORTS,
    parameter  int NUM_PLANES = MAX_PLANES,
    localparam int ADDR_W     = IBUF_ADDR_W,
    localparam int TAGS       = 1 << DESC_TAG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tag records from the enqueue stage
    input logic [   NUM_SEGS-1:0] i_tag_we,
    input logic [ DESC_TAG_W-1:0] i_tag      [NUM_SEGS],
    input logic [     ADDR_W-1:0] i_tag_id   [NUM_SEGS],
    input logic [TLP_DCRED_W-1:0] i_tag_dcred[NUM_SEGS],
    input logic [   NUM_SEGS-1:0] i_tag_bcast,

    // Reserved and bound TLPs from ins_seq
    input ready_push_t i_ready[NUM_SEGS],

    // Plane requests and grants
    output logic [ NUM_PORTS-1:0] o_plane_req      [NUM_PLANES],
    output logic [  NCELLS_W-1:0] o_plane_req_cells[NUM_PLANES][NUM_PORTS],
    input  logic [NUM_PLANES-1:0] i_plane_grant,
    input  logic [    PORT_W-1:0] i_plane_grant_dst[NUM_PLANES],

    // Granted TLP per plane, valid in the grant cycle
    output logic       [ DESC_TAG_W-1:0] o_grant_tag  [NUM_PLANES],
    output cell_meta_t                   o_grant_meta [NUM_PLANES],
    output logic       [     ADDR_W-1:0] o_grant_id   [NUM_PLANES],
    output logic       [TLP_DCRED_W-1:0] o_grant_dcred[NUM_PLANES],
    output logic       [ NUM_PLANES-1:0] o_grant_bcast,

    // Every ready list of a plane is empty
    output logic [NUM_PLANES-1:0] o_lists_empty
);


  // Tag store, in flops because every plane reads it and two pushes write it each cycle
  logic       [      TAGS-1:0][     ADDR_W-1:0] tag_id_r;
  logic       [      TAGS-1:0][TLP_DCRED_W-1:0] tag_dcred_r;
  logic       [      TAGS-1:0]                  tag_bcast_r;
  cell_meta_t [      TAGS-1:0]                  tag_meta_r;
  logic       [      TAGS-1:0][ DESC_TAG_W-1:0] link_tag_r;
  logic       [      TAGS-1:0][   NCELLS_W-1:0] link_cells_r;

  // List state
  logic       [ NUM_PORTS-1:0]                  list_valid    [NUM_PLANES];
  logic       [DESC_TAG_W-1:0]                  list_head     [NUM_PLANES] [NUM_PORTS];
  logic       [  NCELLS_W-1:0]                  list_cells    [NUM_PLANES] [NUM_PORTS];
  logic       [           1:0]                  list_link_we  [NUM_PLANES] [NUM_PORTS];
  logic       [DESC_TAG_W-1:0]                  list_link_addr[NUM_PLANES] [NUM_PORTS] [2];
  logic       [DESC_TAG_W-1:0]                  push_tag      [         2];
  logic       [  NCELLS_W-1:0]                  push_cells    [         2];
  logic       [DESC_TAG_W-1:0]                  grant_tag     [NUM_PLANES];
  logic       [           1:0]                  link_we;
  logic       [DESC_TAG_W-1:0]                  link_addr     [         2];

  // Write tag records
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEGS; p++) begin
      if (i_tag_we[p]) begin
        tag_id_r[i_tag[p]]    <= i_tag_id[p];
        tag_dcred_r[i_tag[p]] <= i_tag_dcred[p];
        tag_bcast_r[i_tag[p]] <= i_tag_bcast[p];
      end
      if (i_ready[p].valid) begin
        tag_meta_r[i_ready[p].tag] <= i_ready[p].meta;
      end
    end
  end

  for (genvar p = 0; p < NUM_SEGS; p++) begin : g_push
    assign push_tag[p]   = i_ready[p].tag;
    assign push_cells[p] = i_ready[p].meta.ncells;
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
          .AUX_W(NCELLS_W)
      ) u_list (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_push         (push),
          .i_push_id      (push_tag),
          .i_push_aux     (push_cells),
          .i_pop          (pop),
          .i_head_next_id (link_tag_r[grant_tag[k]]),
          .i_head_next_aux(link_cells_r[grant_tag[k]]),
          .o_valid        (list_valid[k][e]),
          .o_head_id      (list_head[k][e]),
          .o_head_aux     (list_cells[k][e]),
          .o_link_we      (list_link_we[k][e]),
          .o_link_addr    (list_link_addr[k][e])
      );
    end
  end

  // Gather the link writes with an OR, since at most one list writes per push lane
  always_comb begin
    link_we = '0;
    link_addr[0] = '0;
    link_addr[1] = '0;
    for (int k = 0; k < NUM_PLANES; k++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        for (int p = 0; p < NUM_SEGS; p++) begin
          link_we[p] = link_we[p] | list_link_we[k][e][p];
          link_addr[p] = link_addr[p] | ({DESC_TAG_W{list_link_we[k][e][p]}} & list_link_addr[k][e][p]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_SEGS; p++) begin
      if (link_we[p]) begin
        link_tag_r[link_addr[p]]   <= push_tag[p];
        link_cells_r[link_addr[p]] <= push_cells[p];
      end
    end
  end

  // Read the granted head
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      grant_tag[k]     = list_head[k][int'(i_plane_grant_dst[k])];
      o_grant_tag[k]   = grant_tag[k];
      o_grant_meta[k]  = tag_meta_r[grant_tag[k]];
      o_grant_id[k]    = tag_id_r[grant_tag[k]];
      o_grant_dcred[k] = tag_dcred_r[grant_tag[k]];
      o_grant_bcast[k] = tag_bcast_r[grant_tag[k]];
      o_plane_req[k]   = list_valid[k];
      o_lists_empty[k] = (list_valid[k] == '0);
      for (int e = 0; e < NUM_PORTS; e++) begin
        o_plane_req_cells[k][e] = list_cells[k][e];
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
  end
`endif

endmodule
