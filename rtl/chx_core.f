-f rtl/core/front.f
-f rtl/core/tracker.f
-f rtl/core/snpaxi.f
rtl/core/chx_slice_core.v
