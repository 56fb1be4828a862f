gw_seq_pkg.sv
gw_seq_band.sv
gw_seq_range.sv
gw_seq_plan_shape.sv
gw_seq_plan_block.sv
gw_seq_plan_run.sv
gw_seq_plan.sv
gw_seq_hazard.sv
gw_seq_act.sv
gw_seq_fetch.sv
gw_seq_compute.sv
gw_seq_write.sv
gw_seq_track.sv
gw_seq.sv
