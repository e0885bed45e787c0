// Error log queue
module ins_mgmt_log
  import ins_pkg::*;
#(
    parameter int DEPTH      = 16,
    parameter int COUNT_W    = $clog2(DEPTH + 1),
    parameter int OVERFLOW_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entries and lost errors from ins_cfg
    input err_log_t i_err_log,

    // Register access
    input  logic                  i_pop,
    input  logic                  i_clear_overflow,
    output logic                  o_empty,
    output logic [   COUNT_W-1:0] o_count,
    output logic [    PORT_W-1:0] o_head_port,
    output logic [           2:0] o_head_kind,
    output logic [     HDR_W-1:0] o_head_hdr,
    output logic [OVERFLOW_W-1:0] o_overflow,

    // Events
    output logic o_logged,
    output logic o_lost
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int ENTRY_W = PORT_W + 3 + HDR_W;
  localparam int LOST_SUM_W = ERR_LOST_W + 2;

  logic [   COUNT_W-1:0] count_r;
  logic [   COUNT_W-1:0] room;
  logic [     PTR_W-1:0] rd_ptr_r;
  logic [     PTR_W-1:0] wr_ptr_r;
  logic [   ENTRY_W-1:0] entry_r      [DEPTH];
  logic [  NUM_SEGS-1:0] write;
  logic [     PTR_W-1:0] write_ptr    [NUM_SEGS];
  logic [   ENTRY_W-1:0] write_entry  [NUM_SEGS];
  logic [LOST_SUM_W-1:0] lost_count;
  logic [  OVERFLOW_W:0] overflow_sum;
  logic [OVERFLOW_W-1:0] overflow_r;

  // Find room, counting a pop in the same cycle
  assign o_empty = count_r == '0;
  assign o_count = count_r;
  assign room = COUNT_W'(DEPTH) - count_r + COUNT_W'(i_pop);

  // Write up to one entry per lane, lane 0 first, and count those that find no room
  always_comb begin
    logic [COUNT_W-1:0] taken;
    taken      = '0;
    lost_count = LOST_SUM_W'(i_err_log.lost);
    for (int s = 0; s < NUM_SEGS; s++) begin
      write[s]       = i_err_log.entry[s].valid && (taken < room);
      write_ptr[s]   = wr_ptr_r + PTR_W'(taken);
      write_entry[s] = {i_err_log.entry[s].port, i_err_log.entry[s].kind, i_err_log.entry[s].hdr};
      if (write[s]) begin
        taken = taken + 1'b1;
      end else if (i_err_log.entry[s].valid) begin
        lost_count = lost_count + 1'b1;
      end
    end
  end

  assign o_logged = write != '0;
  assign o_lost   = lost_count != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_r + PTR_W'(i_pop);
      wr_ptr_r <= wr_ptr_r + PTR_W'($countones(write));
      count_r  <= count_r + COUNT_W'($countones(write)) - COUNT_W'(i_pop);
    end
  end

  // Keep the entries in flops, because the log is 2,160 bits, below the size that goes
  // into a RAM, and takes two writes a cycle
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SEGS; s++) begin
      if (write[s]) begin
        entry_r[write_ptr[s]] <= write_entry[s];
      end
    end
  end

  assign {o_head_port, o_head_kind, o_head_hdr} = entry_r[rd_ptr_r];

  // Count lost errors, saturating
  assign overflow_sum = (OVERFLOW_W + 1)'(overflow_r) + (OVERFLOW_W + 1)'(lost_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= '0;
    end else if (i_clear_overflow) begin
      overflow_r <= '0;
    end else if (o_lost) begin
      overflow_r <= overflow_sum[OVERFLOW_W] ? '1 : overflow_sum[OVERFLOW_W-1:0];
    end
  end

  assign o_overflow = overflow_r;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_no_loss_when_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (room >= COUNT_W'(NUM_SEGS)) |-> (write == {i_err_log.entry[1].valid,
                                                i_err_log.entry[0].valid}));
`endif

endmodule
