+define+GD_NET_SWITCHES=64
-f dv/net/tb_net.f
