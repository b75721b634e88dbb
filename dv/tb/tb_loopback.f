+incdir+dv/tb
--timescale 1ns/1ps
rtl/gd_pkg.sv
dv/tb/gd_tb_pkg.sv
dv/tb/tb_loopback.sv
