-f rtl/gd_switch_small.f
-f dv/tb/tb.f
