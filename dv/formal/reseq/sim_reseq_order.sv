// Random run of the release-order harness
module sim_reseq_order;

  logic       clk = 1'b0;
  logic       create;
  logic       create_src;
  logic [1:0] create_cls;
  logic       create_ro;
  logic       create_ido;
  logic       create_rid;
  logic       create_plane;
  logic       create_large;
  logic [1:0] deliver;
  logic       room_open;
  logic       copy_open;

  fv_reseq_order #(
      .ABS_W(12)
  ) u_harness (
      .i_clk         (clk),
      .i_create      (create),
      .i_create_src  (create_src),
      .i_create_cls  (create_cls),
      .i_create_ro   (create_ro),
      .i_create_ido  (create_ido),
      .i_create_rid  (create_rid),
      .i_create_plane(create_plane),
      .i_create_large(create_large),
      .i_deliver     (deliver),
      .i_room_open   (room_open),
      .i_copy_open   (copy_open)
  );

  always #1 clk = ~clk;

  // Count releases
  int released = 0;
  always @(posedge clk) begin
    released <= released + $countones(u_harness.rel_valid);
  end

  // Draw new choices between clock edges
  initial begin
    for (int cycle = 0; cycle < 20000; cycle++) begin
      @(negedge clk);
      create       = ($urandom_range(0, 3) != 0);
      create_src   = 1'($urandom_range(0, 1));
      create_cls   = 2'($urandom_range(0, 2));
      create_ro    = ($urandom_range(0, 3) == 0);
      create_ido   = ($urandom_range(0, 3) == 0);
      create_rid   = 1'($urandom_range(0, 1));
      create_plane = 1'($urandom_range(0, 1));
      create_large = ($urandom_range(0, 3) == 0);
      deliver      = 2'($urandom_range(0, 3));
`ifdef PROGRESS
      room_open = 1'b1;
      copy_open = 1'b1;
`else
      room_open = ($urandom_range(0, 3) != 0);
      copy_open = ($urandom_range(0, 3) != 0);
`endif
      if (cycle % 5000 == 0) begin
        $display("release-order harness: cycle %0d", cycle);
      end
    end
    $display("release-order harness: done, %0d TLPs released", released);
    $finish;
  end

endmodule
