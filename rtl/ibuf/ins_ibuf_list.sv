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

    // Link read of the popped head, answered next cycle
    output logic             o_link_re,
    output logic [ ID_W-1:0] o_link_raddr,
    input  logic [ ID_W-1:0] i_link_id,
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

  logic             valid_r;
  logic             valid_nxt;
  logic             refill_r;
  logic             refill_nxt;
  logic [ ID_W-1:0] head_r;
  logic [ ID_W-1:0] head_nxt;
  logic [AUX_W-1:0] head_aux_r;
  logic [AUX_W-1:0] head_aux_nxt;
  logic [ ID_W-1:0] tail_r;
  logic [ ID_W-1:0] tail_nxt;
  logic [ ID_W-1:0] first_id;
  logic [AUX_W-1:0] first_aux;
  logic             nonempty;
  logic             single;

  assign nonempty = valid_r || refill_r;
  assign single   = valid_r && (head_r == tail_r);

  // Chain appends behind the tail
  assign o_link_we[0]    = i_push[0] && nonempty;
  assign o_link_waddr[0] = tail_r;
  assign o_link_we[1]    = i_push[1] && (i_push[0] || nonempty);
  assign o_link_waddr[1] = i_push[0] ? i_push_id[0] : tail_r;

  assign first_id  = i_push[0] ? i_push_id[0] : i_push_id[1];
  assign first_aux = i_push[0] ? i_push_aux[0] : i_push_aux[1];

  // Fetch the next head after a pop; the list shows empty for that cycle
  assign o_link_re    = i_pop && !single;
  assign o_link_raddr = head_r;

  always_comb begin
    valid_nxt    = valid_r;
    refill_nxt   = 1'b0;
    head_nxt     = head_r;
    head_aux_nxt = head_aux_r;
    tail_nxt     = tail_r;
    if (refill_r) begin
      valid_nxt    = 1'b1;
      head_nxt     = i_link_id;
      head_aux_nxt = i_link_aux;
    end else if (i_pop && !single) begin
      valid_nxt  = 1'b0;
      refill_nxt = 1'b1;
    end else if ((i_pop && single) || !valid_r) begin
      valid_nxt    = (i_push != '0);
      head_nxt     = first_id;
      head_aux_nxt = first_aux;
    end
    if (i_push != '0) begin
      tail_nxt = i_push[1] ? i_push_id[1] : i_push_id[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= 1'b0;
      refill_r   <= 1'b0;
      head_r     <= '0;
      head_aux_r <= '0;
      tail_r     <= '0;
    end else begin
      valid_r    <= valid_nxt;
      refill_r   <= refill_nxt;
      head_r     <= head_nxt;
      head_aux_r <= head_aux_nxt;
      tail_r     <= tail_nxt;
    end
  end

  assign o_valid    = valid_r;
  assign o_busy     = nonempty;
  assign o_head_id  = head_r;
  assign o_head_aux = head_aux_r;

`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> valid_r);
  a_push_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push == 2'b11) |-> (i_push_id[0] != i_push_id[1]));
`endif

endmodule
