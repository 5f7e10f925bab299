-f rtl/common.f
-f rtl/units/smem.f
