+incdir+common
-F pkg/pkg.f
-F common/common.f
-F periph/periph.f
-F hrc/hrc.f
-F tcm/tcm.f
-F bus/bus.f
-F ctrl/ctrl.f
-F cmp/cmp.f
-F icache/icache.f
-F lsu/lsu.f
-F top/top.f
