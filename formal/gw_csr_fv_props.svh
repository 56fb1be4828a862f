`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

`ifdef GW_FV_REACH
  cover property (@(posedge clk) rst_n && reach);
`else
  assert property (@(posedge clk) !rst_n || counts_ok);
  assert property (@(posedge clk) !rst_n || order_ok);
  assert property (@(posedge clk) !rst_n || !desc_take || handoff_ok);
  assert property (@(posedge clk) !rst_n || !stalled || stable_ok);
  assert property (@(posedge clk) !rst_n || !desc.done_valid || record_ok);
  assert property (@(posedge clk) !rst_n || head_ok);
`ifdef GW_FV_APB_READS
  assert property (@(posedge clk) !rst_n || !read_done || apb.paddr != REG_STATUS || status_ok);
  assert property (@(posedge clk) !rst_n || !read_done || apb.paddr != REG_REC_INFO || info_ok);
`endif
`endif
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // traffic seen, so that a quiet run is noticed
  int pushes;
  int records;
  int info_reads;

  always_ff @(posedge clk) begin
    pushes <= pushes + 32'(push_accept);
    records <= records + 32'(record_pop);
    info_reads <= info_reads + 32'(read_done && apb.paddr == REG_REC_INFO && apb.prdata[31]);
  end

  final begin
    $display("pushes %0d, records popped %0d, records read %0d", pushes, records, info_reads);
  end

  assert property (counts_ok);
  assert property (order_ok);
  assert property (desc_take |-> handoff_ok);
  assert property (desc.done_valid |-> record_ok);
  assert property (head_ok);
  assert property (read_done && apb.paddr == REG_STATUS |-> status_ok);
  assert property (read_done && apb.paddr == REG_REC_INFO |-> info_ok);
`endif
