bind gw_csr gw_csr_order_chk u_gw_csr_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_valid(desc.desc_valid),
    .desc_ready(desc.desc_ready),
    .desc_layer(desc.desc.layer),
    .done_valid(desc.done_valid),
    .done_layer(desc.done.layer)
);
