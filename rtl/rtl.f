// Every RTL source of the block, in compile order. Paths are relative to the repository.
+incdir+rtl/common
-f rtl/common/common.f
-f rtl/codec/codec.f
-f rtl/regs/regs.f
-f rtl/buf/buf.f
-f rtl/dma/dma.f
-f rtl/phy/phy.f
-f rtl/seq/seq.f
-f rtl/sched/sched.f
-f rtl/rec/rec.f
-f rtl/axi/axi.f
-f rtl/fe/fe.f
-f rtl/xor/xor.f

