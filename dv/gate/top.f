+define+MTS_NETLIST
+incdir+../top
-F ../macros/macros.f
../top/mts_tb_upset_sites.sv
../top/mts_tb_flush_probe.sv
../top/mts_tb_ram_probe.sv
../top/mts_tb_known.sv
../top/mts_tb_bounds.sv
../top/mts_tb_if.sv
../top/mts_tb_pkg.sv
../top/tb_top.sv
