-f rtl/common.f
-f rtl/units/core.f
