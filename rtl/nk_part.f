-f rtl/common.f
-f rtl/units/part.f
