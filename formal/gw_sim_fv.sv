module gw_sim_fv;

  localparam int PICK_W = 512;
  localparam int WORDS = PICK_W / 32;

  logic clk;
  logic rst_n;
  logic [PICK_W-1:0] pick;
  int cycles;
  int seed;

  `GW_FV_TOP #(
      .PICK_W(PICK_W)
  ) u_harness (
      .clk(clk),
      .rst_n(rst_n),
      .pick_in(pick)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // random choices, with a reset now and then in mid-traffic
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n = 1'b0;
    pick  = '0;
    repeat (3) @(posedge clk);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      for (int w = 0; w < WORDS; w++) begin
        pick[32*w+:32] = $urandom;
      end
      rst_n = (c % 5000) > 2;
    end
    $display("formal harness simulation done, %0d cycles", cycles);
    $finish;
  end

endmodule
