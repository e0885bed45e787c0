// Cell buffer placement proof harness
module fv_cellbuf
  import ins_pkg::*;
#(
  parameter int  BANKS      = 4,
  parameter int  BANK_DEPTH = 4,
  parameter int  WRITES     = 2,
  parameter int  FREES      = 2,
  parameter bit  LANE_BANKS = 1'b0,
  localparam int ADDR_W     = $clog2(BANKS) + $clog2(BANK_DEPTH),
  localparam int CELLS      = BANKS * BANK_DEPTH,
  localparam int COUNT_W    = $clog2(CELLS + 1),
  localparam int MARGIN     = (WRITES - 1) * BANK_DEPTH + BANKS - WRITES + 2
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic [WRITES-1:0] i_wr_valid,
  input logic [FREES-1:0]  i_free_valid,
  input logic [ADDR_W-1:0] i_free_addr  [FREES]
);

  logic [ADDR_W-1:0]  wr_addr [WRITES];
  logic [0:0]         wr_data [WRITES];
  logic [0:0]         rd_addr_unused;
  logic [0:0]         rd_data [1];
  logic [ADDR_W-1:0]  rd_addr [1];
  logic [0:0]         rd_grant;
  logic [0:0]         rd_data_valid;
  logic [COUNT_W-1:0] free_cells;
  logic [CELLS-1:0]   used_r;
  logic [CELLS-1:0]   used_nxt;
  logic               started_r = 1'b0;
  int                 writes;
  int                 frees;
  int                 used_count;

  assign rd_addr[0] = '0;
  for (genvar w = 0; w < WRITES; w++) begin : g_data
    assign wr_data[w] = 1'b0;
  end

  ins_cellbuf #(
    .BANKS     (BANKS),
    .BANK_DEPTH(BANK_DEPTH),
    .WRITES    (WRITES),
    .READS     (1),
    .FREES     (FREES),
    .DATA_W    (1),
    .LANE_BANKS(LANE_BANKS)
  ) u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_wr_valid     (i_wr_valid),
    .i_wr_data      (wr_data),
    .o_wr_addr      (wr_addr),
    .i_rd_valid     (1'b0),
    .i_rd_addr      (rd_addr),
    .o_rd_grant     (rd_grant),
    .o_rd_data_valid(rd_data_valid),
    .o_rd_data      (rd_data),
    .i_free_valid   (i_free_valid),
    .i_free_addr    (i_free_addr),
    .o_free_cells   (free_cells)
  );

  // Track used cells from the outside
  always_comb begin
    used_nxt   = used_r;
    writes     = 0;
    frees      = 0;
    used_count = 0;
    for (int c = 0; c < CELLS; c++) begin
      used_count = used_count + int'(used_r[c]);
    end
    for (int w = 0; w < WRITES; w++) begin
      if (i_wr_valid[w]) begin
        used_nxt[wr_addr[w]] = 1'b1;
        writes = writes + 1;
      end
    end
    for (int f = 0; f < FREES; f++) begin
      if (i_free_valid[f]) begin
        used_nxt[i_free_addr[f]] = 1'b0;
        frees = frees + 1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_nxt;
    end
  end

  // Start in reset, free only used cells once, and keep the margin
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    for (int f = 0; f < FREES; f++) begin
      if (i_free_valid[f]) begin
        assume (used_r[i_free_addr[f]]);
      end
      for (int g = f + 1; g < FREES; g++) begin
        if (i_free_valid[f] && i_free_valid[g]) begin
          assume (i_free_addr[f] != i_free_addr[g]);
        end
      end
    end
    assume (CELLS - used_count - writes + frees >= MARGIN);
  end

  // Every write gets a cell that is free, on its own bank
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (int'(free_cells) == CELLS - used_count);
      for (int w = 0; w < WRITES; w++) begin
        if (i_wr_valid[w]) begin
          assert (!used_r[wr_addr[w]]);
        end
        for (int v = w + 1; v < WRITES; v++) begin
          if (i_wr_valid[w] && i_wr_valid[v]) begin
            assert (wr_addr[w][ADDR_W-1:ADDR_W-$clog2(BANKS)] != wr_addr[v][ADDR_W-1:ADDR_W-$clog2(BANKS)]);
          end
        end
      end
    end
  end

endmodule
