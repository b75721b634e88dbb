+incdir+dv/tb
--timescale 1ns/1ps
dv/tb/gd_tb_pkg.sv
dv/tb/gd_tb_harness.sv
dv/tb/tb_top.sv
