+incdir+dv/tb
--timescale 1ns/1ps
dv/tb/gd_tb_pkg.sv
dv/tb/gd_tb_harness.sv
dv/net/gd_net_pkg.sv
dv/net/gd_net_grant_tap.sv
dv/net/tb_net.sv
