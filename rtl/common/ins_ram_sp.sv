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

  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 256;
  localparam int MACRO_ADDR_W = 6;
`ifdef INS_RAM_MACROS
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS_ON && (DEPTH * WIDTH > 4096) && (WIDTH == MACRO_WIDTH) &&
                             (DEPTH % MACRO_DEPTH == 0);

  if (USE_MACRO) begin : g_macro
    localparam int NUM_MACROS = DEPTH / MACRO_DEPTH;
    localparam int SEL_W = (NUM_MACROS > 1) ? $clog2(NUM_MACROS) : 1;
    logic [WIDTH-1:0] rdata [NUM_MACROS];
    logic [SEL_W-1:0] sel_r;

    // Split the address over stacked macros
    for (genvar m = 0; m < NUM_MACROS; m++) begin : g_bank
      logic hit;
      if (NUM_MACROS > 1) begin : g_dec
        assign hit = (i_addr[ADDR_W-1:MACRO_ADDR_W] == SEL_W'(m));
      end else begin : g_one
        assign hit = 1'b1;
      end
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce && hit),
          .we_in  (i_we),
          .addr_in(i_addr[MACRO_ADDR_W-1:0]),
          .wd_in  (i_wdata),
          .rd_out (rdata[m])
      );
    end

    // Remember which macro answers next cycle
    if (NUM_MACROS > 1) begin : g_sel
      always_ff @(posedge i_clk) begin
        if (i_ce) begin
          sel_r <= i_addr[ADDR_W-1:MACRO_ADDR_W];
        end
      end
    end else begin : g_nosel
      assign sel_r = '0;
    end

    assign o_rdata = rdata[sel_r];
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
