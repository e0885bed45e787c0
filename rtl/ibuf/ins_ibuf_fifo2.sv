// Two-wide flop FIFO
module ins_ibuf_fifo2 #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 32,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [      1:0] i_push,
    input  logic [WIDTH-1:0] i_data     [2],
    input  logic [      1:0] i_pop_count,
    output logic [WIDTH-1:0] o_data     [2],
    output logic [CNT_W-1:0] o_count
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0]            rd_ptr_r;
  logic [PTR_W-1:0]            wr_ptr_r;
  logic [CNT_W-1:0]            count_r;
  logic [      1:0]            push_count;

  // Step a pointer around a depth that need not be a power of two
  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr, input logic [1:0] step);
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr} + (PTR_W + 1)'(step);
    if (sum >= (PTR_W + 1)'(DEPTH)) begin
      sum = sum - (PTR_W + 1)'(DEPTH);
    end
    return sum[PTR_W-1:0];
  endfunction

  // Pack pushes from the write pointer
  assign push_count = 2'(i_push[0]) + 2'(i_push[1]);

  always_ff @(posedge i_clk) begin
    if (i_push[0]) begin
      mem_r[wr_ptr_r] <= i_data[0];
    end
    if (i_push[1]) begin
      mem_r[advance(wr_ptr_r, 2'(i_push[0]))] <= i_data[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= advance(rd_ptr_r, i_pop_count);
      wr_ptr_r <= advance(wr_ptr_r, push_count);
      count_r  <= count_r + CNT_W'(push_count) - CNT_W'(i_pop_count);
    end
  end

  assign o_data[0] = mem_r[rd_ptr_r];
  assign o_data[1] = mem_r[advance(rd_ptr_r, 2'd1)];
  assign o_count   = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(count_r) + int'(push_count) - int'(i_pop_count) <= DEPTH);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_pop_count) <= int'(count_r));
`endif

endmodule
