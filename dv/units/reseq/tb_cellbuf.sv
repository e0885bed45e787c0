// Behavioural cell buffer for the unit testbench
module ins_cellbuf
  import ins_pkg::*;
#(
  parameter int BANKS      = 8,
  parameter int BANK_DEPTH = 128,
  parameter int WRITES     = 4,
  parameter int READS      = 4,
  parameter int FREES      = 4,
  parameter int DATA_W     = CELL_W,
  localparam int BANK_W    = $clog2(BANKS),
  localparam int INDEX_W   = $clog2(BANK_DEPTH),
  localparam int ADDR_W    = BANK_W + INDEX_W,
  localparam int COUNT_W   = $clog2(BANKS * BANK_DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [WRITES-1:0]  i_wr_valid,
  input  logic [DATA_W-1:0]  i_wr_data     [WRITES],
  output logic [ADDR_W-1:0]  o_wr_addr     [WRITES],
  input  logic [READS-1:0]   i_rd_valid,
  input  logic [ADDR_W-1:0]  i_rd_addr     [READS],
  output logic [READS-1:0]   o_rd_grant,
  output logic [READS-1:0]   o_rd_data_valid,
  output logic [DATA_W-1:0]  o_rd_data     [READS],
  input  logic [FREES-1:0]   i_free_valid,
  input  logic [ADDR_W-1:0]  i_free_addr   [FREES],
  output logic [COUNT_W-1:0] o_free_cells
);

  logic [BANK_DEPTH-1:0] free_map_r [BANKS];
  logic [DATA_W-1:0]     mem_r [BANKS*BANK_DEPTH];
  logic [BANKS-1:0]      write_bank;
  logic [READS-1:0]      grant_r;
  logic [DATA_W-1:0]     data_r [READS];
  logic [BANKS-1:0]      wr_fail;

  // Place writes in the banks with the most free cells
  always_comb begin
    logic [BANKS-1:0] used;
    used = '0;
    wr_fail = '0;
    for (int w = 0; w < WRITES; w++) begin
      int best;
      int best_count;
      best = -1;
      best_count = 0;
      o_wr_addr[w] = '0;
      if (i_wr_valid[w]) begin
        for (int b = 0; b < BANKS; b++) begin
          if (!used[b] && $countones(free_map_r[b]) > best_count) begin
            best = b;
            best_count = $countones(free_map_r[b]);
          end
        end
        if (best < 0) begin
          wr_fail[w] = 1'b1;
        end else begin
          used[best] = 1'b1;
          for (int i = BANK_DEPTH - 1; i >= 0; i--) begin
            if (free_map_r[best][i]) begin
              o_wr_addr[w] = ADDR_W'(best * BANK_DEPTH + i);
            end
          end
        end
      end
    end
    write_bank = used;
  end

  // Grant reads to banks left free by writes and earlier reads
  always_comb begin
    logic [BANKS-1:0] busy;
    busy = write_bank;
    for (int r = 0; r < READS; r++) begin
      int b;
      b = int'(i_rd_addr[r]) / BANK_DEPTH;
      o_rd_grant[r] = i_rd_valid[r] && !busy[b];
      if (o_rd_grant[r]) begin
        busy[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < READS; r++) begin
      data_r[r] <= mem_r[i_rd_addr[r]];
    end
    for (int w = 0; w < WRITES; w++) begin
      if (i_wr_valid[w]) begin
        mem_r[o_wr_addr[w]] <= i_wr_data[w];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= '0;
      for (int b = 0; b < BANKS; b++) begin
        free_map_r[b] <= '1;
      end
    end else begin
      grant_r <= o_rd_grant;
      for (int w = 0; w < WRITES; w++) begin
        if (i_wr_valid[w] && !wr_fail[w]) begin
          free_map_r[int'(o_wr_addr[w]) / BANK_DEPTH][int'(o_wr_addr[w]) % BANK_DEPTH] <= 1'b0;
        end
      end
      for (int f = 0; f < FREES; f++) begin
        if (i_free_valid[f]) begin
          free_map_r[int'(i_free_addr[f]) / BANK_DEPTH][int'(i_free_addr[f]) % BANK_DEPTH] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    int total;
    total = 0;
    for (int b = 0; b < BANKS; b++) begin
      total = total + $countones(free_map_r[b]);
    end
    o_free_cells = COUNT_W'(total);
  end

  assign o_rd_data_valid = grant_r;
  assign o_rd_data       = data_r;

  a_write_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fail == '0);
  for (genvar f = 0; f < FREES; f++) begin : g_free
    a_free_was_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid[f] |-> !free_map_r[int'(i_free_addr[f]) / BANK_DEPTH][int'(i_free_addr[f]) % BANK_DEPTH]);
  end

endmodule
