// Banked single-port cell buffer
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

  // Writes: an address is allocated in the same cycle
  input  logic [WRITES-1:0]  i_wr_valid,
  input  logic [DATA_W-1:0]  i_wr_data     [WRITES],
  output logic [ADDR_W-1:0]  o_wr_addr     [WRITES],

  // Reads: granted when the bank is free, data one cycle later
  input  logic [READS-1:0]   i_rd_valid,
  input  logic [ADDR_W-1:0]  i_rd_addr     [READS],
  output logic [READS-1:0]   o_rd_grant,
  output logic [READS-1:0]   o_rd_data_valid,
  output logic [DATA_W-1:0]  o_rd_data     [READS],

  // Freed cells return to their bank
  input  logic [FREES-1:0]   i_free_valid,
  input  logic [ADDR_W-1:0]  i_free_addr   [FREES],

  // Free space
  output logic [COUNT_W-1:0] o_free_cells
);

endmodule
