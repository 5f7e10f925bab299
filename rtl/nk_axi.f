-f rtl/common.f
-f rtl/units/axi.f
