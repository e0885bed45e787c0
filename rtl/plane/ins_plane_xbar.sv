// Plane cell crossbar
module ins_plane_xbar
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS,
    localparam int IDX_W    = $clog2(NUM_PORTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input cell_t                 i_cell[NUM_PORTS],
    input logic  [NUM_PORTS-1:0] i_take,
    input logic  [    IDX_W-1:0] i_dst [NUM_PORTS],

    output cell_t o_cell[NUM_PORTS],
    output logic  o_busy
);

  cell_t                 in_cell_r   [NUM_PORTS];
  logic  [NUM_PORTS-1:0] in_valid_r;
  logic  [    IDX_W-1:0] in_dst_r    [NUM_PORTS];
  logic  [NUM_PORTS-1:0] out_valid_r;
  cell_t                 out_cell_r  [NUM_PORTS];
  logic  [NUM_PORTS-1:0] select      [NUM_PORTS];
  cell_t                 out_cell_nxt[NUM_PORTS];

  // Register taken cells with their output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
    end else begin
      in_valid_r <= i_take;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (i_take[i]) begin
        in_cell_r[i] <= i_cell[i];
        in_dst_r[i]  <= i_dst[i];
      end
    end
  end

  // Steer each input to its output
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      out_cell_nxt[e] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        select[e][i] = in_valid_r[i] && (in_dst_r[i] == IDX_W'(e));
        out_cell_nxt[e] = out_cell_nxt[e] | (select[e][i] ? in_cell_r[i] : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
    end else begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        out_valid_r[e] <= (select[e] != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      if (select[e] != '0) begin
        out_cell_r[e] <= out_cell_nxt[e];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      o_cell[e]       = out_cell_r[e];
      o_cell[e].valid = out_valid_r[e];
    end
  end

  assign o_busy = (in_valid_r != '0) || (out_valid_r != '0);

`ifndef SYNTHESIS
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_check
    a_one_cell_per_output :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(select[e]));
  end
`endif

endmodule
