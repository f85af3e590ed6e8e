// Every RTL source of the block, in compile order. Paths are relative to the repository.
+incdir+rtl/common
-f rtl/common/common.f
