-F common.f
-F macros/macros.f
-F tcd/tcd.f
-F lrx/lrx.f
-F bxa/bxa.f
-F tpg/tpg.f
-F tet/tet.f
-F clu/clu.f
-F met/met.f
-F srp/srp.f
-F ttx/ttx.f
-F l1b/l1b.f
-F rin/rin.f
-F evb/evb.f
-F cal/cal.f
-F csr/csr.f
-F ldq/ldq.f
top/gt_top.sv
