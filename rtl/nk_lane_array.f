-f rtl/common.f
-f rtl/units/lane_array.f
