-F pkg/pkg.f
-F if/if.f
-F lib/lib.f
-F csr/csr.f
-F dma/dma.f
-F act_buf/act_buf.f
-F wgt/wgt.f
-F mult_bank/mult_bank.f
-F pe_array/pe_array.f
-F acc_buf/acc_buf.f
-F post/post.f
-F seq/seq.f
-F top/top.f
