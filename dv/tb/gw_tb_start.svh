  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // the bus starts in reset so that the first edge already sees rst_n low
  initial begin
    apb.rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    axi.arready = 1'b0;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.rvalid = 1'b0;
    axi.bvalid = 1'b0;
    env = new(apb, axi);
    env.run();
  end

  always @(posedge clk) if (env != null) env.step();
