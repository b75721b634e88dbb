-f rtl/gd_switch_net.f
-f dv/net/tb_net.f
