// Aged request claims
module ins_plane_claim
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS,
    parameter int AGE_LIMIT = 63,
    localparam int AGE_W    = $clog2(AGE_LIMIT + 1),
    localparam int IDX_W    = $clog2(NUM_PORTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_PORTS-1:0] i_req      [NUM_PORTS],
    input logic [NUM_PORTS-1:0] i_grant,
    input logic [    IDX_W-1:0] i_grant_dst[NUM_PORTS],

    // Request mask, rows per input
    output logic [NUM_PORTS-1:0] o_mask[NUM_PORTS]
);

  logic [    AGE_W-1:0] age_r         [NUM_PORTS] [NUM_PORTS];
  logic [NUM_PORTS-1:0] aged          [NUM_PORTS];
  logic [NUM_PORTS-1:0] aged_inputs;

  logic                 claim_valid_r;
  logic [    IDX_W-1:0] claim_src_r;
  logic [    IDX_W-1:0] claim_dst_r;
  logic                 claim_done;
  logic [NUM_PORTS-1:0] pick_src;
  logic [NUM_PORTS-1:0] pick_dst;
  logic [    IDX_W-1:0] src_ptr_r;
  logic [    IDX_W-1:0] dst_ptr_r     [NUM_PORTS];
  logic [    IDX_W-1:0] src_index;
  logic [    IDX_W-1:0] dst_index;

  function automatic logic [NUM_PORTS-1:0] lowest(input logic [NUM_PORTS-1:0] vec);
    return vec & (~vec + 1'b1);
  endfunction

  function automatic logic [NUM_PORTS-1:0] rr_pick(input logic [NUM_PORTS-1:0] vec,
                                                   input logic [IDX_W-1:0] ptr);
    logic [NUM_PORTS-1:0] upper;
    upper = vec & ~((NUM_PORTS'(1) << ptr) - 1'b1);
    return (upper != '0) ? lowest(upper) : lowest(vec);
  endfunction

  function automatic logic [IDX_W-1:0] index_of(input logic [NUM_PORTS-1:0] onehot);
    logic [IDX_W-1:0] index;
    index = '0;
    for (int b = 0; b < NUM_PORTS; b++) begin
      if (onehot[b]) begin
        index = index | IDX_W'(b);
      end
    end
    return index;
  endfunction

  function automatic logic [IDX_W-1:0] next_index(input logic [IDX_W-1:0] index);
    return (index == IDX_W'(NUM_PORTS - 1)) ? '0 : index + 1'b1;
  endfunction

  // Age every request that is not granted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int e = 0; e < NUM_PORTS; e++) begin
          age_r[i][e] <= '0;
        end
      end
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int e = 0; e < NUM_PORTS; e++) begin
          if (!i_req[i][e] || (i_grant[i] && i_grant_dst[i] == IDX_W'(e))) begin
            age_r[i][e] <= '0;
          end else if (age_r[i][e] != AGE_W'(AGE_LIMIT)) begin
            age_r[i][e] <= age_r[i][e] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        aged[i][e] = (age_r[i][e] == AGE_W'(AGE_LIMIT));
      end
      aged_inputs[i] = (aged[i] != '0);
    end
  end

  // Pick the next claim round-robin over inputs, then over that input's outputs
  always_comb begin
    pick_src  = rr_pick(aged_inputs, src_ptr_r);
    src_index = index_of(pick_src);
    pick_dst  = rr_pick(aged[src_index], dst_ptr_r[src_index]);
    dst_index = index_of(pick_dst);
  end

  // A claim ends when its pair is granted or its request goes away
  assign claim_done = claim_valid_r &&
                      ((i_grant[claim_src_r] && i_grant_dst[claim_src_r] == claim_dst_r) ||
                       !i_req[claim_src_r][claim_dst_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_valid_r <= 1'b0;
      claim_src_r   <= '0;
      claim_dst_r   <= '0;
      src_ptr_r     <= '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        dst_ptr_r[i] <= '0;
      end
    end else if (claim_done) begin
      claim_valid_r <= 1'b0;
    end else if (!claim_valid_r && aged_inputs != '0) begin
      claim_valid_r        <= 1'b1;
      claim_src_r          <= src_index;
      claim_dst_r          <= dst_index;
      src_ptr_r            <= next_index(src_index);
      dst_ptr_r[src_index] <= next_index(dst_index);
    end
  end

  // Hold the claimed input and output for each other
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_mask[i] = '1;
      if (claim_valid_r) begin
        if (IDX_W'(i) == claim_src_r) begin
          o_mask[i] = NUM_PORTS'(1) << claim_dst_r;
        end else begin
          o_mask[i] = ~(NUM_PORTS'(1) << claim_dst_r);
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_claim_is_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim_valid_r && !claim_done |-> i_req[claim_src_r][claim_dst_r]);
`endif

endmodule
