gw_post.sv
