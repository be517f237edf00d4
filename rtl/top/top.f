-f rtl/pkg/pkg.f
-f rtl/prim/prim.f
-f rtl/seq/seq.f
-f rtl/cfg/cfg.f
-f rtl/valid/valid.f
-f rtl/rxin/rxin.f
-f rtl/dgen/dgen.f
-f rtl/cdly/cdly.f
-f rtl/fdly/fdly.f
-f rtl/sum/sum.f
-f rtl/casc/casc.f
-f rtl/iqd/iqd.f
-f rtl/cmp/cmp.f
-f rtl/txbf/txbf.f
-f rtl/safe/safe.f
-f rtl/dma/dma.f
rtl/top/szb_top.sv
rtl/top/szb_top_reduced.sv
