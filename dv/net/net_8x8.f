-f rtl/gd_switch_net.f
-f dv/net/tb_net_8x8.f
