// Two-port RAM wrapper, one read and one write
module ins_ram_2p #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

`ifdef INS_RAM_MACROS
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif

  // Macro kinds: fakeregfile_128x64, _64x64 and _32x46
  localparam int KINDS = 3;

  function automatic int kind_depth(input int kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int kind_width(input int kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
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
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [       ROW_W-1:0] read_row;
    logic [       ROW_W-1:0] read_row_r;
    logic [       ROW_W-1:0] write_row;
    logic [      WIDE_W-1:0] wdata_wide;
    logic [      WIDE_W-1:0] rdata_wide  [ROW_SLOTS];

    // Split the addresses into a row of macros and a word within them
    assign macro_raddr = MACRO_ADDR_W'(i_raddr);
    assign macro_waddr = MACRO_ADDR_W'(i_waddr);
    if (ROWS > 1) begin : g_rows
      assign read_row  = ROW_W'(i_raddr >> MACRO_ADDR_W);
      assign write_row = ROW_W'(i_waddr >> MACRO_ADDR_W);
    end else begin : g_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Pad the word to whole macros
    assign wdata_wide = WIDE_W'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row_tiles
      logic row_re;
      logic row_we;
      assign row_re = i_re && (read_row == ROW_W'(r));
      assign row_we = i_we && (write_row == ROW_W'(r));
      for (genvar c = 0; c < COLUMNS; c++) begin : g_tile
        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1),
              .rdata_out(rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1),
              .rdata_out(rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1),
              .rdata_out(rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH])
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
        if (i_re) begin
          read_row_r <= read_row;
        end
      end
    end else begin : g_one_row
      assign read_row_r = '0;
    end

    assign o_rdata = rdata_wide[read_row_r][WIDTH-1:0];
  end else begin : g_flops
    localparam int SLOTS = 1 << ADDR_W;
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] mem_view[SLOTS];
    logic [WIDTH-1:0] rdata_r;

    // Read through a view padded with zeros to a power of two, so that no address reads
    // past the end of a depth that is not one
    for (genvar i = 0; i < SLOTS; i++) begin : g_view
      if (i < DEPTH) begin : g_word
        assign mem_view[i] = mem_r[i];
      end else begin : g_pad
        assign mem_view[i] = '0;
      end
    end

    // Write
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    // Read, old data on a same-address write
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_view[i_raddr];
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
