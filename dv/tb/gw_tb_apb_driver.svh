class gw_tb_apb_driver;
  virtual gw_tb_apb_if vif;
  gw_tb_rng rng;
  int normal_waits_max = 0;
  int push_waits_max = 64;
  int last_waits;
  longint accesses;

  function new(virtual gw_tb_apb_if apb, gw_tb_rng random);
    vif = apb;
    rng = random;
  endfunction

  // idle bus lines carry noise so that nothing decodes without psel
  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= rng.coin();
    vif.paddr <= 12'(rng.next());
    vif.pwdata <= rng.next();
    vif.pstrb <= 4'(rng.next());
    vif.pprot <= 3'(rng.next());
  endfunction

  // called right after a clock edge, returns right after the edge that completes the access
  task access(input bit write, input bit [11:0] address, input bit [31:0] data,
              input bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    int waits;
    int limit = address[11:2] == 10'h01c && write ? push_waits_max : normal_waits_max;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= {address[11:2], 2'(rng.next())};
    vif.pwdata <= write ? data : rng.next();
    vif.pstrb <= write ? strobe : 4'h0;
    vif.pprot <= 3'(rng.next());
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready) break;
      waits++;
      if (waits > limit) begin
        gw_tb_log::error($sformatf("APB %s of %03h got no pready within %0d wait cycles",
                                   write ? "write" : "read", address, limit));
        break;
      end
    end
    last_waits = waits;
    accesses++;
    read_data = vif.prdata;
    error = vif.pslverr;
    if (error && !(write && address[11:2] == 10'h01c))
      gw_tb_log::error($sformatf("pslverr on %s of %03h", write ? "write" : "read", address));
    idle();
  endtask

  task read(input bit [11:0] address, output bit [31:0] data);
    bit error;
    access(0, address, 0, 0, data, error);
  endtask

  task write(input bit [11:0] address, input bit [31:0] data, input bit [3:0] strobe = 4'hf);
    bit [31:0] ignored;
    bit error;
    access(1, address, data, strobe, ignored, error);
  endtask

  task push(output bit refused);
    bit [31:0] ignored;
    access(1, 12'h070, rng.next(), 4'hf, ignored, refused);
  endtask

  task expect_read(input bit [11:0] address, input bit [31:0] value, input string name,
                   input bit [31:0] mask = 32'hffff_ffff);
    bit [31:0] data;
    read(address, data);
    if ((data & mask) != (value & mask))
      gw_tb_log::error($sformatf("%s (%03h) reads %08h, expected %08h under mask %08h", name,
                                 address, data, value, mask));
  endtask
endclass
