primitive gw_gate_dff_zero (q, clk, d);
  output q;
  input clk, d;
  reg q;

  initial q = 1'b0;

  table
    // clk d : q : q+
    (01) 0 : ? : 0;
    (01) 1 : ? : 1;
    (01) x : ? : x;
    (?0) ? : ? : -;
    (1x) ? : ? : -;
    (x1) ? : ? : -;
    (0x) ? : ? : -;
    ? (??) : ? : -;
  endtable
endprimitive
