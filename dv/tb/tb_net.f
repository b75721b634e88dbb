-f rtl/gd_switch_net.f
-f dv/tb/tb.f
