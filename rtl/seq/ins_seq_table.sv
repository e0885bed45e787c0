// Tag table with a copy per write lane
module ins_seq_table #(
    parameter  int WIDTH     = 32,
    parameter  int NUM_READS = 2,
    parameter  int TAG_W     = 10,
    localparam int DEPTH     = 1 << TAG_W
) (
    input logic i_clk,

    // Lane l writes only its own copy
    input logic [      1:0] i_we,
    input logic [TAG_W-1:0] i_waddr[2],
    input logic [WIDTH-1:0] i_wdata[2],

    // Reads name the copy, which may come late in the cycle, data one cycle later
    input  logic [NUM_READS-1:0] i_re,
    input  logic [NUM_READS-1:0] i_rcopy,
    input  logic [    TAG_W-1:0] i_raddr[NUM_READS],
    output logic [    WIDTH-1:0] o_rdata[NUM_READS]
);

  logic [WIDTH-1:0] rdata[2][NUM_READS];
  logic [NUM_READS-1:0] rcopy_r;

  // Replicate each copy once per read port
  for (genvar c = 0; c < 2; c++) begin : g_copy
    for (genvar r = 0; r < NUM_READS; r++) begin : g_read
      ins_ram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_re   (i_re[r]),
          .i_raddr(i_raddr[r]),
          .o_rdata(rdata[c][r]),
          .i_we   (i_we[c]),
          .i_waddr(i_waddr[c]),
          .i_wdata(i_wdata[c])
      );
    end
  end

  // Select the copy that was read
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_READS; r++) begin
      if (i_re[r]) begin
        rcopy_r[r] <= i_rcopy[r];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_READS; r++) begin
      o_rdata[r] = rcopy_r[r] ? rdata[1][r] : rdata[0][r];
    end
  end

endmodule
