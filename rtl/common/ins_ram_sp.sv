// Single-port RAM wrapper
module ins_ram_sp #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef INS_RAM_MACROS
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif

  // Macro kinds: fakeram7_64x256, _256x32, _256x34, _2048x39 and _128x64
  localparam int KINDS = 5;

  function automatic int kind_depth(input int kind);
    case (kind)
      0: return 64;
      1: return 256;
      2: return 256;
      3: return 2048;
      default: return 128;
    endcase
  endfunction

  function automatic int kind_width(input int kind);
    case (kind)
      0: return 256;
      1: return 32;
      2: return 34;
      3: return 39;
      default: return 64;
    endcase
  endfunction

  // Choose the kind that lays down the fewest bits, then the fewest macros
  function automatic int best_kind();
    int best;
    int best_bits;
    int best_tiles;
    best       = 0;
    best_bits  = 0;
    best_tiles = 0;
    for (int kind = 0; kind < KINDS; kind++) begin
      int tiles;
      int bits;
      tiles = ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
          ((WIDTH + kind_width(kind) - 1) / kind_width(kind));
      bits = tiles * kind_depth(kind) * kind_width(kind);
      if ((kind == 0) || (bits < best_bits) || ((bits == best_bits) && (tiles < best_tiles))) begin
        best       = kind;
        best_bits  = bits;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  localparam int KIND = best_kind();
  localparam int MACRO_DEPTH = kind_depth(KIND);
  localparam int MACRO_WIDTH = kind_width(KIND);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int ROW_SLOTS = 1 << ROW_W;
  localparam int WIDE_W = COLUMNS * MACRO_WIDTH;
  localparam bit USE_MACRO = MACROS_ON && (DEPTH * WIDTH > 4096);

  if (USE_MACRO) begin : g_macro
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] row_r;
    logic [      WIDE_W-1:0] wdata_wide;
    logic [      WIDE_W-1:0] rdata_wide [ROW_SLOTS];

    // Split the address into a row of macros and a word within them
    assign macro_addr = MACRO_ADDR_W'(i_addr);
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_row
      assign row = '0;
    end

    // Pad the word to whole macros
    assign wdata_wide = WIDE_W'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row_tiles
      logic row_ce;
      assign row_ce = i_ce && (row == ROW_W'(r));
      for (genvar c = 0; c < COLUMNS; c++) begin : g_tile
        if (KIND == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 2) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 3) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Read zero from row slots past the last row
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_no_row
      assign rdata_wide[r] = '0;
    end

    // Remember the row read, which answers next cycle
    if (ROWS > 1) begin : g_row_select
      always_ff @(posedge i_clk) begin
        if (i_ce && !i_we) begin
          row_r <= row;
        end
      end
    end else begin : g_one_row
      assign row_r = '0;
    end

    assign o_rdata = rdata_wide[row_r][WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge i_clk) i_ce |-> (int'(i_addr) < DEPTH));
`endif

endmodule
