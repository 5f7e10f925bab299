-f rtl/common.f
-f rtl/units/core.f
-f rtl/units/vec.f
-f rtl/units/lane_array.f
-f rtl/units/smem.f
-f rtl/units/ni.f
-f rtl/units/rtr.f
-f rtl/units/axi.f
-f rtl/units/part.f
-f rtl/units/lhm.f
rtl/top/nk_tile.v
rtl/top/nk_cluster.v
