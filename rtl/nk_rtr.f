-f rtl/common.f
-f rtl/units/rtr.f
