// Masked two-port RAM wrapper for the reorder-buffer slot table
module ins_reseq_ram #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 128,
    parameter  bit SMALL  = 1'b0,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask
);

`ifdef INS_RAM_MACROS
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif

  // One row of fakeregfile_64x64 macros, whose bit mask takes the write mask. A table of 32
  // words asked for as SMALL goes on fakeregfile_32x46 macros below 4 kbit as well, because
  // its flops would cost more than the macro's area.
  localparam bit NARROW = SMALL && (DEPTH == 32);
  localparam int MACRO_DEPTH = NARROW ? 32 : 64;
  localparam int MACRO_WIDTH = NARROW ? 46 : 64;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int WIDE_W = COLUMNS * MACRO_WIDTH;
  localparam bit USE_MACRO = MACROS_ON && (DEPTH == MACRO_DEPTH) &&
                             (NARROW || (DEPTH * WIDTH > 4096));

  if (USE_MACRO) begin : g_macro
    logic [WIDE_W-1:0] wdata_wide;
    logic [WIDE_W-1:0] wmask_wide;
    logic [WIDE_W-1:0] rdata_wide;

    // Pad the word to whole macros, never writing the padding
    assign wdata_wide = WIDE_W'(i_wdata);
    assign wmask_wide = WIDE_W'(i_wmask);

    for (genvar c = 0; c < COLUMNS; c++) begin : g_tile
      if (NARROW) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_re),
            .wen_in   (i_we),
            .raddr_in (i_raddr),
            .waddr_in (i_waddr),
            .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata_out(rdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_re),
            .wen_in   (i_we),
            .raddr_in (i_raddr),
            .waddr_in (i_waddr),
            .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata_out(rdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign o_rdata = rdata_wide[WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write the masked bits
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
    end

    // Read, old data on a same-address write
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_raddr_in_range :
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH));
  a_waddr_in_range :
  assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH));
`endif

endmodule
