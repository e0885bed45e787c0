// Round-robin arbiter
module ins_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_valid
);

  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  function automatic logic [N-1:0] lowest(input logic [N-1:0] vec);
    return vec & (~vec + 1'b1);
  endfunction

  // Prefer requests above the last winner
  assign masked_req   = i_req & mask_r;
  assign masked_grant = lowest(masked_req);
  assign plain_grant  = lowest(i_req);
  assign o_grant      = (masked_req != '0) ? masked_grant : plain_grant;
  assign o_valid      = (i_req != '0);

  always_comb begin
    o_grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i]) begin
        o_grant_idx = IDX_W'(i);
      end
    end
  end

  // Mask off the winner and everything below it
  always_comb begin
    mask_nxt = mask_r;
    if (i_advance && o_valid) begin
      mask_nxt = ~((o_grant << 1) - 1'b1) & ~o_grant;
      if (o_grant[N-1]) begin
        mask_nxt = '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else begin
      mask_r <= mask_nxt;
    end
  end

`ifndef SYNTHESIS
  a_onehot_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_is_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
`endif

endmodule
