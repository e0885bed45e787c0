// Plane claim proof harness
module fv_plane_claim
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int AGE_LIMIT = 3,
    localparam int IDX_W    = $clog2(NUM_PORTS)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_PORTS-1:0] i_req      [NUM_PORTS],
    input logic [NUM_PORTS-1:0] i_grant,
    input logic [    IDX_W-1:0] i_grant_dst[NUM_PORTS]
);

  logic [NUM_PORTS-1:0] mask        [NUM_PORTS];
  logic                 first_r = 1'b1;

  // Previous cycle, for the transition properties
  logic [NUM_PORTS-1:0] frame_prev  [NUM_PORTS];
  logic [NUM_PORTS-1:0] served_prev [NUM_PORTS];
  logic [NUM_PORTS-1:0] claim_prev;
  logic [    IDX_W-1:0] dst_prev    [NUM_PORTS];
  logic                 empty_prev;
  logic                 idle_prev;
  logic                 free_prev;
  logic                 rst_prev;
  logic                 commit_prev;
  logic [    IDX_W-1:0] commit_src_prev;
  logic [    IDX_W-1:0] commit_dst_prev;
  logic                 row_prev;
  logic                 pick_prev;
  logic [NUM_PORTS-1:0] held;

  ins_plane_claim #(
      .NUM_PORTS(NUM_PORTS),
      .AGE_LIMIT(AGE_LIMIT)
  ) u_claim (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_grant    (i_grant),
      .i_grant_dst(i_grant_dst),
      .o_mask     (mask)
  );

  // Start in reset, and grant only requested pairs that the mask allows, as the plane does
  always @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always @(*) begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      assume (32'(i_grant_dst[i]) < NUM_PORTS);
      if (i_grant[i]) begin
        assume (i_req[i][i_grant_dst[i]]);
        assume (mask[i][i_grant_dst[i]]);
      end
    end
  end

  // Outputs held by claimed inputs
  always @(*) begin
    held = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (u_claim.in_claim_r[i]) begin
        held[u_claim.in_dst_r[i]] = 1'b1;
      end
    end
  end

  // Sample the state of the cycle
  always @(posedge i_clk) begin
    rst_prev        <= i_rst_n;
    empty_prev      <= u_claim.frame_empty;
    claim_prev      <= u_claim.in_claim_r;
    idle_prev       <= !u_claim.row_valid_r && !u_claim.pick_valid_r;
    free_prev       <= (u_claim.free_inputs != '0);
    commit_prev     <= u_claim.commit;
    commit_src_prev <= u_claim.pick_src_r;
    commit_dst_prev <= u_claim.pick_dst_r;
    row_prev        <= u_claim.row_valid_r;
    pick_prev       <= u_claim.pick_valid_r;
    for (int i = 0; i < NUM_PORTS; i++) begin
      frame_prev[i]  <= u_claim.frame_r[i];
      served_prev[i] <= u_claim.served[i];
      dst_prev[i]    <= u_claim.in_dst_r[i];
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !first_r && rst_prev) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        // Claims form a matching of frame members, and members are aged
        if (u_claim.in_claim_r[i]) begin
          assert (u_claim.frame_r[i][u_claim.in_dst_r[i]]);
          assert (u_claim.out_claim_r[u_claim.in_dst_r[i]]);
          assert (mask[i] == (NUM_PORTS'(1) << u_claim.in_dst_r[i]));
          for (int k = 0; k < NUM_PORTS; k++) begin
            if (k != i && u_claim.in_claim_r[k]) begin
              assert (u_claim.in_dst_r[k] != u_claim.in_dst_r[i]);
            end
          end
        end else begin
          assert (mask[i] == ~u_claim.out_claim_r);
        end
        for (int e = 0; e < NUM_PORTS; e++) begin
          if (u_claim.frame_r[i][e]) begin
            assert (32'(u_claim.age_r[i][e]) == AGE_LIMIT);
          end

          // Members join only while the frame is empty, and leave only when served
          if (u_claim.frame_r[i][e] && !frame_prev[i][e]) begin
            assert (empty_prev);
          end
          if (frame_prev[i][e] && !u_claim.frame_r[i][e]) begin
            assert (served_prev[i][e]);
          end
        end

        // A claim keeps its output until its pair is served
        if (claim_prev[i] && u_claim.in_claim_r[i]) begin
          assert (u_claim.in_dst_r[i] == dst_prev[i]);
        end
        if (claim_prev[i] && !u_claim.in_claim_r[i]) begin
          assert (served_prev[i][dst_prev[i]]);
        end
      end
      for (int e = 0; e < NUM_PORTS; e++) begin
        if (u_claim.out_claim_r[e]) begin
          assert (held[e]);
        end
      end

      // The picker starts whenever a member is free, finishes in two cycles, and a commit
      // takes its claim
      if (idle_prev && free_prev) begin
        assert (u_claim.row_valid_r);
      end
      if (row_prev) begin
        assert (u_claim.pick_valid_r && !u_claim.row_valid_r);
      end
      if (pick_prev) begin
        assert (!u_claim.row_valid_r && !u_claim.pick_valid_r);
      end
      if (commit_prev) begin
        assert (u_claim.in_claim_r[commit_src_prev] && u_claim.in_dst_r[commit_src_prev] == commit_dst_prev);
      end

      // Picks in flight hold only unclaimed ports
      if (u_claim.row_valid_r) begin
        assert (u_claim.row_r != '0);
        assert (!u_claim.in_claim_r[u_claim.row_src_r]);
        assert ((u_claim.row_r & u_claim.out_claim_r) == '0);
      end
      if (u_claim.pick_valid_r) begin
        assert (!u_claim.in_claim_r[u_claim.pick_src_r]);
        assert (!u_claim.out_claim_r[u_claim.pick_dst_r]);
      end
    end
  end

endmodule
