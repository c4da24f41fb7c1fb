-f rtl/macros.f
-f rtl/common_chk.f
-f rtl/buffer/buffer_chk.f
-f rtl/mem/mem_chk.f
-f rtl/amo/amo_chk.f
-f rtl/bias/bias_chk.f
-f rtl/tracker/tracker_chk.f
-f rtl/filter/filter_chk.f
-f rtl/snoop/snoop_chk.f
-f rtl/ingress/ingress_chk.f
-f rtl/egress/egress_chk.f
-f rtl/regs/regs_chk.f
-f rtl/accel/accel_chk.f
