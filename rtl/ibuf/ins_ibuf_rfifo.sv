// Two-wide FIFO in RAM with a flop front
module ins_ibuf_rfifo #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 256,
    parameter  int CTL_W = 1,
    localparam int FRONT = 8,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + FRONT + 1),
    localparam int FRONT_W = $clog2(FRONT),
    localparam int FRONT_CNT_W = $clog2(FRONT + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [            1:0] i_push,
    input  logic [      WIDTH-1:0] i_data     [2],
    input  logic [            1:0] i_pop_count,
    output logic [      WIDTH-1:0] o_data     [2],
    output logic [FRONT_CNT_W-1:0] o_count,
    output logic [      CNT_W-1:0] o_total,
    output logic [      CTL_W-1:0] o_ctl      [2]
);

  localparam int BANK_DEPTH = DEPTH / 2;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);

  // Front window, the only entries the reader sees
  logic [      WIDTH-1:0] front_r       [FRONT];
  logic [    FRONT_W-1:0] front_rd_r;
  logic [FRONT_CNT_W-1:0] front_count_r;
  logic [FRONT_CNT_W-1:0] front_count_nxt;

  // RAM part
  logic [      PTR_W-1:0] ram_wr_r;
  logic [      PTR_W-1:0] ram_rd_r;
  logic [      CNT_W-1:0] ram_count_r;
  logic [      CNT_W-1:0] ram_count_nxt;
  logic [            1:0] flight_r;
  logic [            1:0] fetch;
  logic [            1:0] to_ram;
  logic [            1:0] to_front;
  logic [            1:0] bank_we;
  logic [BANK_ADDR_W-1:0] bank_waddr    [    2];
  logic [      WIDTH-1:0] bank_wdata    [    2];
  logic [            1:0] bank_re;
  logic [BANK_ADDR_W-1:0] bank_raddr    [    2];
  logic [      WIDTH-1:0] bank_rdata    [    2];
  logic                   flight_first_r;
  logic [      WIDTH-1:0] arrive        [    2];
  logic [            1:0] arrive_valid;

  // Top bits of the two head entries, kept in registers
  logic [      CTL_W-1:0] ctl_r         [    2];
  logic [      CTL_W-1:0] ctl_nxt       [    2];

  // Route pushes: straight to the front while nothing waits in RAM. The room leaves out
  // this cycle's pops, which keeps the reader's grant path off the RAM address.
  always_comb begin
    int room;
    int used;
    logic spill;
    room  = FRONT - int'(front_count_r) - int'(flight_r[0]) - int'(flight_r[1]);
    used  = 0;
    spill = (ram_count_r != '0) || (flight_r != '0);
    to_ram   = '0;
    to_front = '0;
    for (int p = 0; p < 2; p++) begin
      if (i_push[p]) begin
        if (!spill && (used < room)) begin
          to_front[p] = 1'b1;
          used = used + 1;
        end else begin
          to_ram[p] = 1'b1;
          spill = 1'b1;
        end
      end
    end
  end

  // Write spilled entries to consecutive slots, one per bank. Each bank's write and read
  // address follows from the pointers alone, so the late routing decision only reaches the
  // enables and the write data.
  always_comb begin
    logic [PTR_W-2:0] next_wr;
    logic [PTR_W-2:0] next_rd;
    logic [WIDTH-1:0] first_data;
    int               spilled;
    next_wr    = ram_wr_r[PTR_W-1:1] + (PTR_W - 1)'(ram_wr_r[0]);
    next_rd    = ram_rd_r[PTR_W-1:1] + (PTR_W - 1)'(ram_rd_r[0]);
    first_data = to_ram[0] ? i_data[0] : i_data[1];
    spilled    = int'(to_ram[0]) + int'(to_ram[1]);
    for (int b = 0; b < 2; b++) begin
      if (int'(ram_wr_r[0]) == b) begin
        bank_waddr[b] = ram_wr_r[PTR_W-1:1];
        bank_wdata[b] = first_data;
        bank_we[b]    = (spilled >= 1);
      end else begin
        bank_waddr[b] = next_wr;
        bank_wdata[b] = i_data[1];
        bank_we[b]    = (spilled == 2);
      end
      bank_raddr[b] = (int'(ram_rd_r[0]) == b) ? ram_rd_r[PTR_W-1:1] : next_rd;
    end
  end

  // Fetch up to two entries from RAM into the room left in the front
  always_comb begin
    int room;
    room = FRONT - int'(front_count_r) - int'(flight_r[0]) - int'(flight_r[1]) -
           int'(to_front[0]) - int'(to_front[1]);
    fetch   = '0;
    bank_re = '0;
    for (int f = 0; f < 2; f++) begin
      if ((int'(ram_count_r) > f) && (room > f)) begin
        fetch[f] = 1'b1;
        bank_re[ram_rd_r[0]^f[0]] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    ins_ram_2p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (bank_re[b]),
        .i_raddr(bank_raddr[b]),
        .o_rdata(bank_rdata[b]),
        .i_we   (bank_we[b]),
        .i_waddr(bank_waddr[b]),
        .i_wdata(bank_wdata[b])
    );
  end

  // Fetched entries arrive in slot order
  always_comb begin
    arrive[0]    = bank_rdata[flight_first_r];
    arrive[1]    = bank_rdata[!flight_first_r];
    arrive_valid = flight_r;
  end

  // Append arrivals, then bypassed pushes, behind the front
  always_comb begin
    ram_count_nxt   = ram_count_r + CNT_W'(to_ram[0]) + CNT_W'(to_ram[1]) - CNT_W'(fetch[0]) -
                      CNT_W'(fetch[1]);
    front_count_nxt = front_count_r - FRONT_CNT_W'(i_pop_count) + FRONT_CNT_W'(arrive_valid[0]) +
                      FRONT_CNT_W'(arrive_valid[1]) + FRONT_CNT_W'(to_front[0]) +
                      FRONT_CNT_W'(to_front[1]);
  end

  // Work out next cycle's head bits for every pop count, so that the pop only selects one.
  // The consumer's decision then starts from registers instead of the front's read mux.
  always_comb begin
    logic [CTL_W-1:0] pushed[2];
    logic [CTL_W-1:0] fresh [4];
    logic [CTL_W-1:0] window[4];
    int               arrivals;
    arrivals  = int'(arrive_valid[0]) + int'(arrive_valid[1]);
    pushed[0] = to_front[0] ? i_data[0][WIDTH-1-:CTL_W] : i_data[1][WIDTH-1-:CTL_W];
    pushed[1] = i_data[1][WIDTH-1-:CTL_W];
    for (int n = 0; n < 4; n++) begin
      if (n < arrivals) begin
        fresh[n] = arrive[n%2][WIDTH-1-:CTL_W];
      end else if (n - arrivals < 2) begin
        fresh[n] = pushed[(n-arrivals)%2];
      end else begin
        fresh[n] = '0;
      end
    end
    for (int j = 0; j < 4; j++) begin
      if (j < int'(front_count_r)) begin
        window[j] = front_r[front_rd_r+FRONT_W'(j)][WIDTH-1-:CTL_W];
      end else begin
        window[j] = fresh[(j-int'(front_count_r))%4];
      end
    end
    for (int h = 0; h < 2; h++) begin
      ctl_nxt[h] = window[(int'(i_pop_count)+h)%4];
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_r <= ctl_nxt;
  end

  always_ff @(posedge i_clk) begin
    logic [FRONT_W-1:0] at;
    at = front_rd_r + FRONT_W'(front_count_r);
    for (int a = 0; a < 2; a++) begin
      if (arrive_valid[a]) begin
        front_r[at] <= arrive[a];
        at = at + 1'b1;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (to_front[p]) begin
        front_r[at] <= i_data[p];
        at = at + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_rd_r     <= '0;
      front_count_r  <= '0;
      ram_wr_r       <= '0;
      ram_rd_r       <= '0;
      ram_count_r    <= '0;
      flight_r       <= '0;
      flight_first_r <= 1'b0;
    end else begin
      front_rd_r     <= front_rd_r + FRONT_W'(i_pop_count);
      front_count_r  <= front_count_nxt;
      ram_wr_r       <= ram_wr_r + PTR_W'(to_ram[0]) + PTR_W'(to_ram[1]);
      ram_rd_r       <= ram_rd_r + PTR_W'(fetch[0]) + PTR_W'(fetch[1]);
      ram_count_r    <= ram_count_nxt;
      flight_r       <= fetch;
      flight_first_r <= ram_rd_r[0];
    end
  end

  assign o_data[0] = front_r[front_rd_r];
  assign o_data[1] = front_r[front_rd_r+1'b1];
  assign o_count   = front_count_r;
  assign o_ctl     = ctl_r;
  assign o_total   = CNT_W'(front_count_r) + CNT_W'(flight_r[0]) + CNT_W'(flight_r[1]) + ram_count_r;

`ifndef SYNTHESIS
  a_depth_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (DEPTH & (DEPTH - 1)) == 0);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ram_count_nxt) <= DEPTH);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_pop_count) <= int'(front_count_r));
  a_front_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(front_count_nxt) <= FRONT);
  a_ctl_head0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (front_count_r != '0) |-> (ctl_r[0] == o_data[0][WIDTH-1-:CTL_W]));
  a_ctl_head1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(front_count_r) >= 2) |-> (ctl_r[1] == o_data[1][WIDTH-1-:CTL_W]));
`endif

endmodule
