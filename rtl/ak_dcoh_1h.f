rtl/pkg/ak_pkg.sv
-f rtl/common.f
-f rtl/if/if.f
-f rtl/buffer/buffer.f
-f rtl/mem/mem.f
-f rtl/amo/amo.f
-f rtl/bias/bias.f
-f rtl/tracker/tracker.f
-f rtl/filter/filter.f
-f rtl/snoop/snoop.f
-f rtl/ingress/ingress.f
-f rtl/egress/egress.f
-f rtl/regs/regs.f
-f rtl/accel/accel.f
rtl/core/ak_dcoh_lanes.sv
rtl/core/ak_dcoh_core.sv
rtl/top/ak_dcoh_1h.sv
