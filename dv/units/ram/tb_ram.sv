// RAM wrapper test harness, several shapes on macros
module tb_ram #(
    localparam int SP_COUNT  = 8,
    localparam int TP_COUNT  = 7,
    localparam int ADDR_MAX  = 12,
    localparam int WIDTH_MAX = 300
) (
    input logic i_clk,

    // One-port RAMs
    input  logic [          SP_COUNT-1:0] i_sp_ce,
    input  logic [          SP_COUNT-1:0] i_sp_we,
    input  logic [ SP_COUNT*ADDR_MAX-1:0] i_sp_addr,
    input  logic [SP_COUNT*WIDTH_MAX-1:0] i_sp_wdata,
    output logic [SP_COUNT*WIDTH_MAX-1:0] o_sp_rdata,

    // Two-port RAMs
    input  logic [          TP_COUNT-1:0] i_tp_re,
    input  logic [ TP_COUNT*ADDR_MAX-1:0] i_tp_raddr,
    output logic [TP_COUNT*WIDTH_MAX-1:0] o_tp_rdata,
    input  logic [          TP_COUNT-1:0] i_tp_we,
    input  logic [ TP_COUNT*ADDR_MAX-1:0] i_tp_waddr,
    input  logic [TP_COUNT*WIDTH_MAX-1:0] i_tp_wdata
);

  // Shapes, depth and width; the test lists the same ones
  localparam int SP_DEPTH[SP_COUNT] = '{64, 200, 1000, 4096, 300, 16, 130, 128};
  localparam int SP_WIDTH[SP_COUNT] = '{256, 70, 34, 39, 64, 8, 300, 32};
  localparam int TP_DEPTH[TP_COUNT] = '{128, 100, 64, 96, 20, 200, 64};
  localparam int TP_WIDTH[TP_COUNT] = '{64, 100, 128, 46, 20, 50, 64};

  for (genvar i = 0; i < SP_COUNT; i++) begin : g_sp
    localparam int DEPTH = SP_DEPTH[i];
    localparam int WIDTH = SP_WIDTH[i];
    localparam int ADDR_W = $clog2(DEPTH);
    logic [WIDTH-1:0] rdata;

    ins_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (i_sp_ce[i]),
        .i_we   (i_sp_we[i]),
        .i_addr (i_sp_addr[i*ADDR_MAX+:ADDR_W]),
        .i_wdata(i_sp_wdata[i*WIDTH_MAX+:WIDTH]),
        .o_rdata(rdata)
    );

    assign o_sp_rdata[i*WIDTH_MAX+:WIDTH_MAX] = WIDTH_MAX'(rdata);
  end

  for (genvar i = 0; i < TP_COUNT; i++) begin : g_tp
    localparam int DEPTH = TP_DEPTH[i];
    localparam int WIDTH = TP_WIDTH[i];
    localparam int ADDR_W = $clog2(DEPTH);
    logic [WIDTH-1:0] rdata;

    ins_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (i_tp_re[i]),
        .i_raddr(i_tp_raddr[i*ADDR_MAX+:ADDR_W]),
        .o_rdata(rdata),
        .i_we   (i_tp_we[i]),
        .i_waddr(i_tp_waddr[i*ADDR_MAX+:ADDR_W]),
        .i_wdata(i_tp_wdata[i*WIDTH_MAX+:WIDTH])
    );

    assign o_tp_rdata[i*WIDTH_MAX+:WIDTH_MAX] = WIDTH_MAX'(rdata);
  end

endmodule
