-F ../pkg/pkg.f
-F ../if/if.f
-F ../lib/lib.f
-F ../dma/dma.f
-F pkg/pkg.f
-F if/if.f
-F csr/csr.f
-F seq/seq.f
-F eval/eval.f
-F table/table.f
-F reduce/reduce.f
-F out/out.f
-F top/top.f
