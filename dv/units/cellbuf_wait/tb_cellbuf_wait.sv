// Waiting cell buffer test harness
module tb_cellbuf_wait #(
    parameter  int BANKS      = 8,
    parameter  int BANK_DEPTH = 64,
    parameter  int WRITES     = 4,
    parameter  int READS      = 4,
    parameter  int FREES      = 4,
    parameter  int DATA_W     = 256,
    localparam int ADDR_W     = $clog2(BANKS * BANK_DEPTH),
    localparam int COUNT_W    = $clog2(BANKS * BANK_DEPTH + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic [       WRITES-1:0] i_wr_valid,
    input  logic [WRITES*DATA_W-1:0] i_wr_data,
    output logic [       WRITES-1:0] o_wr_taken,
    output logic [WRITES*ADDR_W-1:0] o_wr_addr,
    input  logic [        READS-1:0] i_rd_valid,
    input  logic [ READS*ADDR_W-1:0] i_rd_addr,
    output logic [        READS-1:0] o_rd_grant,
    output logic [        READS-1:0] o_rd_data_valid,
    output logic [ READS*DATA_W-1:0] o_rd_data,
    input  logic [        FREES-1:0] i_free_valid,
    input  logic [ FREES*ADDR_W-1:0] i_free_addr,
    output logic [      COUNT_W-1:0] o_free_cells
);

  logic [DATA_W-1:0] wr_data  [WRITES];
  logic [ADDR_W-1:0] wr_addr  [WRITES];
  logic [ADDR_W-1:0] rd_addr  [ READS];
  logic [DATA_W-1:0] rd_data  [ READS];
  logic [ADDR_W-1:0] free_addr[ FREES];

  // Flatten the array ports
  for (genvar w = 0; w < WRITES; w++) begin : g_write
    assign wr_data[w]                  = i_wr_data[w*DATA_W+:DATA_W];
    assign o_wr_addr[w*ADDR_W+:ADDR_W] = wr_addr[w];
  end
  for (genvar r = 0; r < READS; r++) begin : g_read
    assign rd_addr[r]                  = i_rd_addr[r*ADDR_W+:ADDR_W];
    assign o_rd_data[r*DATA_W+:DATA_W] = rd_data[r];
  end
  for (genvar f = 0; f < FREES; f++) begin : g_free
    assign free_addr[f] = i_free_addr[f*ADDR_W+:ADDR_W];
  end

  ins_cellbuf_wait #(
      .BANKS     (BANKS),
      .BANK_DEPTH(BANK_DEPTH),
      .WRITES    (WRITES),
      .READS     (READS),
      .FREES     (FREES),
      .DATA_W    (DATA_W)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (i_wr_valid),
      .i_wr_data      (wr_data),
      .o_wr_taken     (o_wr_taken),
      .o_wr_addr      (wr_addr),
      .i_rd_valid     (i_rd_valid),
      .i_rd_addr      (rd_addr),
      .o_rd_grant     (o_rd_grant),
      .o_rd_data_valid(o_rd_data_valid),
      .o_rd_data      (rd_data),
      .i_free_valid   (i_free_valid),
      .i_free_addr    (free_addr),
      .o_free_cells   (o_free_cells)
  );

endmodule
