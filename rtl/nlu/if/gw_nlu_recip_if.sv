interface gw_nlu_recip_if;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // slot sums of a group, slot 0 first
  logic sum_valid;
  logic sum_ready;
  logic sum_set;
  logic [SLOT_W-1:0] sum_slot;
  logic sum_last;
  logic [SUM_W-1:0] sum;

  // reciprocals in the order of the sums, never back-pressured
  logic res_valid;
  logic res_set;
  logic [SLOT_W-1:0] res_slot;
  logic res_last;
  logic [NORM_W-1:0] res_norm;
  logic [RECIP_W-1:0] res_recip;

  modport reduce(
      output sum_valid,
      input sum_ready,
      output sum_set,
      output sum_slot,
      output sum_last,
      output sum,
      input res_valid,
      input res_set,
      input res_slot,
      input res_last,
      input res_norm,
      input res_recip
  );

  modport eval(
      input sum_valid,
      output sum_ready,
      input sum_set,
      input sum_slot,
      input sum_last,
      input sum,
      output res_valid,
      output res_set,
      output res_slot,
      output res_last,
      output res_norm,
      output res_recip
  );
endinterface
