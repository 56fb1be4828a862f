gw_post_pkg.sv
gw_post_params.sv
gw_post_lane.sv
gw_post_obuf.sv
gw_post.sv
