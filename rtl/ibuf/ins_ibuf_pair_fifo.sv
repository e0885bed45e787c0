// FIFO in RAM with one word per push cycle
module ins_ibuf_pair_fifo #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 256,
    localparam int FRONT = 4,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + 1),
    localparam int FRONT_W = $clog2(FRONT),
    localparam int FRONT_CNT_W = $clog2(FRONT + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [      1:0] i_push,
    input  logic [WIDTH-1:0] i_data [2],
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  // A RAM word holds the one or two entries pushed in a cycle
  typedef struct packed {
    logic             two;
    logic [WIDTH-1:0] second;
    logic [WIDTH-1:0] first;
  } word_t;

  localparam int WORD_W = $bits(word_t);

  // Front window in flops
  logic  [      WIDTH-1:0] front_r        [FRONT];
  logic  [    FRONT_W-1:0] front_rd_r;
  logic  [FRONT_CNT_W-1:0] front_count_r;
  logic  [FRONT_CNT_W-1:0] front_count_nxt;

  // RAM part, counted in words. The pointers carry a wrap bit, so the RAM is empty when
  // they are equal and no counter waits for this cycle's push.
  logic  [        PTR_W:0] ram_wr_r;
  logic  [        PTR_W:0] ram_rd_r;
  logic                    ram_empty;
  logic                    flight_r;
  logic                    fetch;
  logic  [            1:0] to_ram;
  logic  [            1:0] to_front;
  word_t                   write_word;
  logic  [     WORD_W-1:0] read_data;
  word_t                   read_word;
  logic  [            1:0] arrive_valid;

  // Route pushes straight to the front while nothing waits in RAM. A word in flight may
  // bring two entries, and this cycle's pop is left out of the room to keep the consumer's
  // pop off the RAM controls.
  always_comb begin
    int   room;
    int   used;
    logic spill;
    room     = FRONT - int'(front_count_r) - (flight_r ? 2 : 0);
    used     = 0;
    spill    = !ram_empty || flight_r;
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

  // Pack the spilled entries of this cycle into one word
  always_comb begin
    write_word.first  = to_ram[0] ? i_data[0] : i_data[1];
    write_word.second = i_data[1];
    write_word.two    = to_ram[0] && to_ram[1];
  end

  // Fetch a word when the front has room for two entries
  always_comb begin
    int room;
    room  = FRONT - int'(front_count_r) - (flight_r ? 2 : 0) - int'(to_front[0]) -
            int'(to_front[1]);
    fetch = !ram_empty && (room >= 2);
  end

  ins_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (fetch),
      .i_raddr(ram_rd_r[PTR_W-1:0]),
      .o_rdata(read_data),
      .i_we   (to_ram != '0),
      .i_waddr(ram_wr_r[PTR_W-1:0]),
      .i_wdata(write_word)
  );

  assign read_word       = word_t'(read_data);
  assign arrive_valid[0] = flight_r;
  assign arrive_valid[1] = flight_r && read_word.two;

  // Append arrivals, then bypassed pushes, behind the front
  always_comb begin
    front_count_nxt = front_count_r - FRONT_CNT_W'(i_pop) + FRONT_CNT_W'(arrive_valid[0]) +
                      FRONT_CNT_W'(arrive_valid[1]) + FRONT_CNT_W'(to_front[0]) +
                      FRONT_CNT_W'(to_front[1]);
  end

  always_ff @(posedge i_clk) begin
    logic [FRONT_W-1:0] at;
    at = front_rd_r + FRONT_W'(front_count_r);
    if (arrive_valid[0]) begin
      front_r[at] <= read_word.first;
      at = at + 1'b1;
    end
    if (arrive_valid[1]) begin
      front_r[at] <= read_word.second;
      at = at + 1'b1;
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
      front_rd_r    <= '0;
      front_count_r <= '0;
      ram_wr_r      <= '0;
      ram_rd_r      <= '0;
      flight_r      <= 1'b0;
    end else begin
      front_rd_r    <= front_rd_r + FRONT_W'(i_pop);
      front_count_r <= front_count_nxt;
      ram_wr_r      <= ram_wr_r + (PTR_W + 1)'(to_ram != '0);
      ram_rd_r      <= ram_rd_r + (PTR_W + 1)'(fetch);
      flight_r      <= fetch;
    end
  end

  assign ram_empty = (ram_wr_r == ram_rd_r);
  assign o_valid   = (front_count_r != '0);
  assign o_data    = front_r[front_rd_r];

`ifndef SYNTHESIS
  a_depth_power_of_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (DEPTH & (DEPTH - 1)) == 0);
  a_front_power_of_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (FRONT & (FRONT - 1)) == 0);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (to_ram != '0) |-> (int'(CNT_W'(ram_wr_r - ram_rd_r)) < DEPTH || fetch));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (front_count_r != '0));
  a_front_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(front_count_nxt) <= FRONT);
`endif

endmodule
