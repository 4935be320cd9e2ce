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
-F ctq/ctq.f
-F wdt/wdt.f
-F emu/emu.f
-F intc/intc.f
-F dbg/dbg.f
-F top/top.f
