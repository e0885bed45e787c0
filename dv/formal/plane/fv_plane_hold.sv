// Plane claim hold proof harness
module fv_plane_hold
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int AGE_LIMIT = 3,
    parameter int MAX_CELLS = 2,
    localparam int IDX_W    = $clog2(NUM_PORTS),
    localparam int HOLD     = 2 * NUM_PORTS * MAX_CELLS + 3
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [NUM_PORTS-1:0] i_push     [NUM_PORTS],
    input logic [ NCELLS_W-1:0] i_push_cells[NUM_PORTS][NUM_PORTS]
);

  logic                 first_r = 1'b1;

  // Ready FIFO heads, as the ingress buffers show them
  logic [NUM_PORTS-1:0] req_r        [NUM_PORTS];
  logic [ NCELLS_W-1:0] req_cells_r  [NUM_PORTS] [NUM_PORTS];

  // Granted TLPs per input, oldest first, and cells sent of the oldest
  logic [    IDX_W-1:0] queue_dst_r  [NUM_PORTS] [2];
  logic [ NCELLS_W-1:0] queue_cells_r[NUM_PORTS] [2];
  logic [          1:0] queue_count_r[NUM_PORTS];
  logic [ NCELLS_W-1:0] sent_r       [NUM_PORTS];

  cell_t                cell_in      [NUM_PORTS];
  cell_t                cell_out     [NUM_PORTS];
  logic [NUM_PORTS-1:0] grant;
  logic [   PORT_W-1:0] grant_dst    [NUM_PORTS];
  logic [NUM_PORTS-1:0] ready;
  logic [NUM_PORTS-1:0] credit;
  logic [   WAIT_W-1:0] waiting      [NUM_PORTS];
  logic                 idle;

  // Cycles each claim has been held
  logic [          7:0] hold_r       [NUM_PORTS];

  ins_plane #(
      .NUM_PORTS(NUM_PORTS),
      .AGE_LIMIT(AGE_LIMIT)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (1'b1),
      .i_req       (req_r),
      .i_req_cells (req_cells_r),
      .o_grant     (grant),
      .o_grant_dst (grant_dst),
      .i_cell      (cell_in),
      .o_cell_ready(ready),
      .o_cell      (cell_out),
      .i_out_credit(credit),
      .o_waiting   (waiting),
      .o_idle      (idle)
  );

  always @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always @(*) begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        assume (i_push_cells[i][e] != '0 && 32'(i_push_cells[i][e]) <= MAX_CELLS);
      end
    end
  end

  // Present the next cell of the oldest granted TLP in every cycle, and pass every output
  // cell on at once, which returns its credit
  always @(*) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      cell_in[i]             = '0;
      cell_in[i].valid       = (queue_count_r[i] != '0);
      cell_in[i].first       = (sent_r[i] == '0);
      cell_in[i].last        = (sent_r[i] + 1'b1 == queue_cells_r[i][0]);
      cell_in[i].meta.dst    = PORT_W'(queue_dst_r[i][0]);
      cell_in[i].meta.ncells = queue_cells_r[i][0];
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      credit[e] = cell_out[e].valid;
    end
  end

  // Keep each head until it is granted; a new head may appear at any time after that
  always @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        if (!i_rst_n) begin
          req_r[i][e]       <= 1'b0;
          req_cells_r[i][e] <= NCELLS_W'(1);
        end else if (!req_r[i][e] || (grant[i] && grant_dst[i] == PORT_W'(e))) begin
          req_r[i][e]       <= i_push[i][e];
          req_cells_r[i][e] <= i_push_cells[i][e];
        end
      end
    end
  end

  // Follow the granted TLPs of every input as its reader does
  always @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!i_rst_n) begin
        queue_count_r[i] <= '0;
        sent_r[i]        <= '0;
        for (int s = 0; s < 2; s++) begin
          queue_dst_r[i][s]   <= '0;
          queue_cells_r[i][s] <= NCELLS_W'(1);
        end
      end else begin
        logic [1:0] count;
        count = queue_count_r[i];
        if (ready[i] && cell_in[i].valid) begin
          if (cell_in[i].last) begin
            queue_dst_r[i][0]   <= queue_dst_r[i][1];
            queue_cells_r[i][0] <= queue_cells_r[i][1];
            sent_r[i]           <= '0;
            count               = count - 1'b1;
          end else begin
            sent_r[i] <= sent_r[i] + 1'b1;
          end
        end
        if (grant[i]) begin
          queue_dst_r[i][count[0]]   <= grant_dst[i][IDX_W-1:0];
          queue_cells_r[i][count[0]] <= req_cells_r[i][grant_dst[i][IDX_W-1:0]];
          count                      = count + 1'b1;
        end
        queue_count_r[i] <= count;
      end
    end
  end

  // Count the cycles of every claim
  always @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!i_rst_n || !u_dut.u_claim.in_claim_r[i]) begin
        hold_r[i] <= '0;
      end else if (hold_r[i] != '1) begin
        hold_r[i] <= hold_r[i] + 1'b1;
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        // A claim is granted within the hold bound
        assert (32'(hold_r[i]) <= HOLD);

        // Grants respect the claims and the queue limit
        if (grant[i]) begin
          assert (u_dut.claim_mask[i][grant_dst[i][IDX_W-1:0]]);
          assert (queue_count_r[i] < 2'd2 || (ready[i] && cell_in[i].last));
        end

        // The reader follows the plane's own queue
        assert (queue_count_r[i] == 2'(u_dut.in_count_r[i]));
      end
    end
  end

endmodule
