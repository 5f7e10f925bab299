-f rtl/common.f
-f rtl/units/ni.f
