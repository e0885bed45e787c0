// Tag table with a copy per write lane
module ins_seq_table #(
    parameter  int WIDTH     = 32,
    parameter  int NUM_READS = 2,
    parameter  int TAG_W     = 10,
    parameter  bit FIND_COPY = 1'b0,
    parameter  bit BYPASS    = 1'b0,
    localparam int DEPTH     = 1 << TAG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lane l writes only its own copy, a cycle after the write is presented
    input logic [      1:0] i_we,
    input logic [TAG_W-1:0] i_waddr[2],
    input logic [WIDTH-1:0] i_wdata[2],

    // Reads name the copy unless the table finds it, data one cycle later
    input  logic [NUM_READS-1:0] i_re,
    // Not used when the table finds the copy
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NUM_READS-1:0] i_rcopy,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [    TAG_W-1:0] i_raddr[NUM_READS],
    output logic [    WIDTH-1:0] o_rdata[NUM_READS]
);

  logic [WIDTH-1:0] rdata      [        2] [NUM_READS];
  logic [      1:0] we_r;
  logic [TAG_W-1:0] waddr_r    [        2];
  logic [      1:0] ram_we_r   [NUM_READS];
  logic [TAG_W-1:0] ram_waddr_r[NUM_READS] [        2];
  logic [WIDTH-1:0] ram_wdata_r[NUM_READS] [        2];

  // Register the writes, which keeps the enqueue path off the macro pins. Each replica has
  // its own write register, because one register driving every macro of a copy is too slow.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we_r <= '0;
      for (int r = 0; r < NUM_READS; r++) begin
        ram_we_r[r] <= '0;
      end
    end else begin
      we_r <= i_we;
      for (int r = 0; r < NUM_READS; r++) begin
        ram_we_r[r] <= i_we;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      if (i_we[c]) begin
        waddr_r[c] <= i_waddr[c];
        for (int r = 0; r < NUM_READS; r++) begin
          ram_waddr_r[r][c] <= i_waddr[c];
          ram_wdata_r[r][c] <= i_wdata[c];
        end
      end
    end
  end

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
          .i_we   (ram_we_r[r][c]),
          .i_waddr(ram_waddr_r[r][c]),
          .i_wdata(ram_wdata_r[r][c])
      );
    end
  end

  // Select the copy that was read. A table that finds the copy looks it up in the cycle of
  // the data, from the registered address, to keep the lookup off the late read address.
  if (FIND_COPY) begin : g_find
    logic [    DEPTH-1:0] copy_r;
    logic [    TAG_W-1:0] raddr_r    [NUM_READS];
    logic [NUM_READS-1:0] copy_found;
    logic [          1:0] we_d_r;
    logic [    TAG_W-1:0] waddr_d_r  [        2];

    always_ff @(posedge i_clk) begin
      for (int c = 0; c < 2; c++) begin
        if (we_r[c]) begin
          copy_r[waddr_r[c]] <= 1'(c);
        end
      end
      for (int r = 0; r < NUM_READS; r++) begin
        if (i_re[r]) begin
          raddr_r[r] <= i_raddr[r];
        end
      end
    end

    // Look the copy up as a choice among parts of the table, which the synthesis maps
    // to a shallower tree than one wide multiplexer
    localparam int PARTS = 16;
    localparam int PART_BITS = $clog2(PARTS);
    localparam int PART_W = TAG_W - PART_BITS;

    always_comb begin
      for (int r = 0; r < NUM_READS; r++) begin
        logic [PARTS-1:0] part;
        for (int q = 0; q < PARTS; q++) begin
          part[q] = copy_r[{PART_BITS'(q), raddr_r[r][PART_W-1:0]}];
        end
        copy_found[r] = part[raddr_r[r][TAG_W-1-:PART_BITS]];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        we_d_r <= '0;
      end else begin
        we_d_r <= we_r;
      end
      waddr_d_r <= waddr_r;
    end

    // A read in the cycle of a write to its address takes the write data, because the RAM
    // returns the old word then
    if (BYPASS) begin : g_bypass
      logic [WIDTH-1:0] wdata_r  [2];
      logic [WIDTH-1:0] wdata_d_r[2];

      always_ff @(posedge i_clk) begin
        for (int c = 0; c < 2; c++) begin
          if (i_we[c]) begin
            wdata_r[c] <= i_wdata[c];
          end
        end
        wdata_d_r <= wdata_r;
      end

      always_comb begin
        for (int r = 0; r < NUM_READS; r++) begin
          if (we_d_r[0] && waddr_d_r[0] == raddr_r[r]) begin
            o_rdata[r] = wdata_d_r[0];
          end else if (we_d_r[1] && waddr_d_r[1] == raddr_r[r]) begin
            o_rdata[r] = wdata_d_r[1];
          end else begin
            o_rdata[r] = copy_found[r] ? rdata[1][r] : rdata[0][r];
          end
        end
      end
    end else begin : g_no_bypass
      always_comb begin
        for (int r = 0; r < NUM_READS; r++) begin
          o_rdata[r] = copy_found[r] ? rdata[1][r] : rdata[0][r];
        end
      end
    end
  end else begin : g_given
    logic [NUM_READS-1:0] rcopy_r;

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
  end

`ifndef SYNTHESIS
  a_lanes_distinct_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (we_r[0] && we_r[1]) |-> (waddr_r[0] != waddr_r[1]));
`endif

endmodule
