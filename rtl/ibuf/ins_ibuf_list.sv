// Ready list with its links in RAM
module ins_ibuf_list #(
    parameter int ID_W  = 10,
    parameter int AUX_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // Appends, lane 0 first
    input logic [      1:0] i_push,
    input logic [ ID_W-1:0] i_push_id [2],
    input logic [AUX_W-1:0] i_push_aux[2],

    // Removal of the head
    input logic i_pop,

    // Link read of the last entry held in flops, answered next cycle
    output logic            o_fetch_want,
    output logic            o_fetch_on_pop,
    output logic [ID_W-1:0] o_link_raddr,
    input  logic            i_fetch_go,
    input  logic [ID_W-1:0] i_link_id,
    input  logic [AUX_W-1:0] i_link_aux,

    // Head
    output logic             o_valid,
    output logic             o_busy,
    output logic [ ID_W-1:0] o_head_id,
    output logic [AUX_W-1:0] o_head_aux,

    // Link writes: link[o_link_waddr[l]] = {i_push_id[l], i_push_aux[l]}
    output logic [     1:0] o_link_we,
    output logic [ID_W-1:0] o_link_waddr[2]
);

  localparam int ENTRY_W = ID_W + AUX_W;

  // The head and its successor sit in flops, the rest of the list only in links
  logic               head_valid_r;
  logic [ENTRY_W-1:0] head_r;
  logic               next_valid_r;
  logic [ENTRY_W-1:0] next_r;
  logic               fetch_r;
  logic               all_held_r;
  logic [   ID_W-1:0] tail_r;
  logic               head_valid_nxt;
  logic [ENTRY_W-1:0] head_nxt;
  logic               next_valid_nxt;
  logic [ENTRY_W-1:0] next_nxt;
  logic               all_held_nxt;
  logic               nonempty;
  logic [ENTRY_W-1:0] fetched;
  logic [ENTRY_W-1:0] pushed       [2];

  assign nonempty = head_valid_r || fetch_r || !all_held_r;
  assign fetched  = {i_link_id, i_link_aux};
  assign pushed[0] = {i_push_id[0], i_push_aux[0]};
  assign pushed[1] = {i_push_id[1], i_push_aux[1]};

  // Chain appends behind the tail
  assign o_link_we[0]    = i_push[0] && nonempty;
  assign o_link_waddr[0] = tail_r;
  assign o_link_we[1]    = i_push[1] && (i_push[0] || nonempty);
  assign o_link_waddr[1] = i_push[0] ? i_push_id[0] : tail_r;

  // Fetch the successor of the last entry in flops while links hold more. A fetched entry
  // that must be fetched from at once waits a cycle, because a link read cannot follow
  // another in one cycle.
  assign o_fetch_want   = head_valid_r && !next_valid_r && !fetch_r && !all_held_r;
  assign o_fetch_on_pop = head_valid_r && !fetch_r && !all_held_r;
  assign o_link_raddr   = next_valid_r ? next_r[ENTRY_W-1:AUX_W] : head_r[ENTRY_W-1:AUX_W];

  // Shift the entries in flops up past a pop, then append a fetched or pushed entry
  always_comb begin
    logic [ENTRY_W-1:0] queue[4];
    int                 count;
    count = 0;
    for (int n = 0; n < 4; n++) begin
      queue[n] = '0;
    end
    if (head_valid_r && !i_pop) begin
      queue[count] = head_r;
      count = count + 1;
    end
    if (next_valid_r) begin
      queue[count] = next_r;
      count = count + 1;
    end
    if (fetch_r) begin
      queue[count] = fetched;
      count = count + 1;
    end
    if (all_held_r) begin
      for (int p = 0; p < 2; p++) begin
        if (i_push[p]) begin
          queue[count] = pushed[p];
          count = count + 1;
        end
      end
    end
    head_valid_nxt = (count > 0);
    head_nxt       = queue[0];
    next_valid_nxt = (count > 1);
    next_nxt       = queue[1];
    if (fetch_r) begin
      all_held_nxt = (i_link_id == tail_r) && (i_push == '0);
    end else begin
      all_held_nxt = all_held_r && (count <= 2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      next_valid_r <= 1'b0;
      fetch_r      <= 1'b0;
      all_held_r   <= 1'b1;
      tail_r       <= '0;
    end else begin
      head_valid_r <= head_valid_nxt;
      next_valid_r <= next_valid_nxt;
      fetch_r      <= i_fetch_go;
      all_held_r   <= all_held_nxt;
      if (i_push != '0) begin
        tail_r <= i_push[1] ? i_push_id[1] : i_push_id[0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    next_r <= next_nxt;
  end

  assign o_valid    = head_valid_r;
  assign o_busy     = nonempty;
  assign o_head_id  = head_r[ENTRY_W-1:AUX_W];
  assign o_head_aux = head_r[AUX_W-1:0];

`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> head_valid_r);
  a_push_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push == 2'b11) |-> (i_push_id[0] != i_push_id[1]));
  a_fetch_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_go |-> (i_pop ? o_fetch_on_pop : o_fetch_want));
  a_fetch_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_r |-> !next_valid_r);
  a_next_has_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    next_valid_r |-> head_valid_r);
`endif

endmodule
