-f rtl/gd_switch.f
-f dv/tb/tb.f
