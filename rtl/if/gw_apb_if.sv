interface gw_apb_if;
  import gw_pkg::*;

  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  modport completer(
      input paddr,
      input psel,
      input penable,
      input pwrite,
      input pwdata,
      input pstrb,
      input pprot,
      output prdata,
      output pready,
      output pslverr
  );

  modport requester(
      output paddr,
      output psel,
      output penable,
      output pwrite,
      output pwdata,
      output pstrb,
      output pprot,
      input prdata,
      input pready,
      input pslverr
  );

  modport monitor(
      input paddr,
      input psel,
      input penable,
      input pwrite,
      input pwdata,
      input pstrb,
      input pprot,
      input prdata,
      input pready,
      input pslverr
  );
endinterface
