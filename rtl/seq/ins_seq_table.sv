// Tag table in two banks by tag parity
module ins_seq_table #(
    parameter  int WIDTH      = 32,
    parameter  int RAM_W      = WIDTH,
    parameter  int TAGS       = 384,
    parameter  int TAG_W      = 9,
    parameter  int COPIES     = 1,
    parameter  int WAIT_DEPTH = 4,
    localparam int BANK_DEPTH = (TAGS + 1) / 2,
    localparam int INDEX_W    = TAG_W - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Writes, lane 0 first, landing a cycle after they are presented or later if they wait
    input logic [      1:0] i_we,
    input logic [TAG_W-1:0] i_waddr[2],
    input logic [WIDTH-1:0] i_wdata[2],

    // Reads, data one cycle later. With one copy the two reads must name different banks.
    input  logic [      1:0] i_re,
    input  logic [TAG_W-1:0] i_raddr[2],
    output logic [WIDTH-1:0] o_rdata[2]
);

  localparam int COUNT_W = $clog2(WAIT_DEPTH + 1);

  // Read j uses copy j when there are two
  function automatic int copy_of(input int j);
    return (COPIES > 1) ? j : 0;
  endfunction

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [WIDTH-1:0]   data;
  } pending_t;

  pending_t                   queue_r     [2] [WAIT_DEPTH];
  logic     [    COUNT_W-1:0] count_r     [2];
  logic     [      RAM_W-1:0] ram_rdata   [COPIES] [2];
  logic     [            1:0] bank_re     [COPIES];
  logic     [    INDEX_W-1:0] bank_raddr  [COPIES] [2];
  logic     [            1:0] rd_bank_r;
  logic     [            1:0] fwd_hit_r;
  logic     [      WIDTH-1:0] fwd_data_r  [2];
  logic     [            1:0] fwd_hit;
  logic     [      WIDTH-1:0] fwd_data    [2];

  logic [1:0] wbank;
  logic [1:0] rbank;
  logic [INDEX_W-1:0] windex[2];
  logic [INDEX_W-1:0] rindex[2];

  // Split each tag into its bank and its word in the bank
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      wbank[l]  = i_waddr[l][0];
      windex[l] = i_waddr[l][TAG_W-1:1];
      rbank[l]  = i_raddr[l][0];
      rindex[l] = i_raddr[l][TAG_W-1:1];
    end
  end

  // Queue every write at its bank, lane 0 first. The head of each queue is written in the
  // cycle after it is queued, so a write waits only when the other lane took its bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < 2; b++) begin
        count_r[b] <= '0;
      end
    end else begin
      for (int b = 0; b < 2; b++) begin
        pending_t                next    [WAIT_DEPTH];
        logic     [COUNT_W-1:0] fill;
        next = queue_r[b];
        fill = count_r[b];
        if (fill != '0) begin
          for (int q = 0; q < WAIT_DEPTH - 1; q++) begin
            next[q] = next[q+1];
          end
          fill = fill - 1'b1;
        end
        for (int l = 0; l < 2; l++) begin
          if (i_we[l] && wbank[l] == 1'(b)) begin
            for (int q = 0; q < WAIT_DEPTH; q++) begin
              if (COUNT_W'(q) == fill) begin
                next[q] = '{index: windex[l], data: i_wdata[l]};
              end
            end
            fill = fill + 1'b1;
          end
        end
        queue_r[b] <= next;
        count_r[b] <= fill;
      end
    end
  end

  // Route each read to its bank, on its own copy when there are two
  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      bank_re[c] = '0;
      for (int b = 0; b < 2; b++) begin
        bank_raddr[c][b] = '0;
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (i_re[j]) begin
        bank_re[copy_of(j)][rbank[j]]    = 1'b1;
        bank_raddr[copy_of(j)][rbank[j]] = rindex[j];
      end
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic [RAM_W-1:0] ram_wdata;
      assign ram_wdata = RAM_W'(queue_r[b][0].data);
      ins_ram_2p #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(RAM_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_re   (bank_re[c][b]),
          .i_raddr(bank_raddr[c][b]),
          .o_rdata(ram_rdata[c][b]),
          .i_we   (count_r[b] != '0),
          .i_waddr(queue_r[b][0].index),
          .i_wdata(ram_wdata)
      );
    end
  end

  // Take a read forward from the newest write still queued at its bank, because the RAM
  // holds the word only once the write has landed
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      logic b;
      b = rbank[j];
      fwd_hit[j]  = 1'b0;
      fwd_data[j] = queue_r[b][0].data;
      for (int q = 0; q < WAIT_DEPTH; q++) begin
        if (COUNT_W'(q) < count_r[b] && queue_r[b][q].index == rindex[j]) begin
          fwd_hit[j]  = 1'b1;
          fwd_data[j] = queue_r[b][q].data;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      if (i_re[j]) begin
        rd_bank_r[j]  <= rbank[j];
        fwd_hit_r[j]  <= fwd_hit[j];
        fwd_data_r[j] <= fwd_data[j];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      o_rdata[j] = fwd_hit_r[j] ? fwd_data_r[j] : WIDTH'(ram_rdata[copy_of(j)][rd_bank_r[j]]);
    end
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < 2; b++) begin : g_check
    a_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(count_r[b]) - int'(count_r[b] != '0) +
      int'(i_we[0] && wbank[0] == 1'(b)) + int'(i_we[1] && wbank[1] == 1'(b)) <= WAIT_DEPTH);
  end
  a_lanes_distinct_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_we[0] && i_we[1]) |-> (i_waddr[0] != i_waddr[1]));
  if (COPIES == 1) begin : g_one_copy
    a_reads_distinct_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_re[0] && i_re[1]) |-> (rbank[0] != rbank[1]));
  end
  a_tag_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((!i_we[0] || int'(i_waddr[0]) < TAGS) && (!i_we[1] || int'(i_waddr[1]) < TAGS) &&
     (!i_re[0] || int'(i_raddr[0]) < TAGS) && (!i_re[1] || int'(i_raddr[1]) < TAGS)));
`endif

endmodule
