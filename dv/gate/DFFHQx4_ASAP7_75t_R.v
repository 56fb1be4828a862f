// the only flop type in the netlist, starting at zero instead of unknown
module DFFHQx4_ASAP7_75t_R (
    output Q,
    input D,
    input CLK
);

  gw_gate_dff_zero u_state (Q, CLK, D);

endmodule
