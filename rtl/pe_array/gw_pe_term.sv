module gw_pe_term
  import gw_pkg::*;
#(
    parameter int PART_W = 16
) (
    input logic [CODE_W-1:0] code,
    input logic [MULTIPLES-1:0][MULT_W-1:0] multiples,
    output logic [1:0][PART_W-1:0] part,
    output logic [1:0] negate
);

  for (genvar h = 0; h < 2; h++) begin : g_half
    /* verilator lint_off UNUSEDSIGNAL */
    // the reserved bit is judged in gw_wgt
    wterm_t term;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [MULT_W-1:0] selected;
    logic signed [PART_W-1:0] shifted;
    logic [PART_W-1:0] flipped;

    assign term = wterm_t'(code[h*TERM_W+:TERM_W]);

    // magnitude picks an odd multiple, illegal values give zero
    always_comb begin
      case (term.mag)
        3'd1: selected = multiples[0];
        3'd3: selected = multiples[1];
        3'd5: selected = multiples[2];
        3'd7: selected = multiples[3];
        default: selected = '0;
      endcase
    end

    always_comb begin
      case (term.exp)
        3'd0: shifted = PART_W'(selected);
        3'd1: shifted = PART_W'(selected) <<< 1;
        3'd2: shifted = PART_W'(selected) <<< 2;
        3'd3: shifted = PART_W'(selected) <<< 3;
        3'd4: shifted = PART_W'(selected) <<< 4;
        default: shifted = '0;
      endcase
    end

    // one's complement here, the +1 enters the tree as a separate bit
    assign flipped   = shifted ^ {PART_W{term.sign}};
    assign negate[h] = term.sign;

    // offset by 2^(PART_W-1) so the row is unsigned, the lane removes the offsets
    assign part[h]   = {~flipped[PART_W-1], flipped[PART_W-2:0]};
  end

endmodule
