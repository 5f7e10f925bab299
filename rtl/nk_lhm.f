-f rtl/common.f
-f rtl/units/lhm.f
