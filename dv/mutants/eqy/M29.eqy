[gold]
read_slang @ROOT@/rtl/pkg/gw_pkg.sv @ROOT@/rtl/if/gw_rd_req_if.sv @ROOT@/rtl/seq/gw_seq_pkg.sv gold.sv --top gw_seq_fetch
prep -top gw_seq_fetch

[gate]
read_slang @ROOT@/rtl/pkg/gw_pkg.sv @ROOT@/rtl/if/gw_rd_req_if.sv @ROOT@/rtl/seq/gw_seq_pkg.sv gate.sv --top gw_seq_fetch
prep -top gw_seq_fetch

[strategy sat]
use sat
depth 5
