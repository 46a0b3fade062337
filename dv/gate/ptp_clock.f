+define+MTS_NETLIST
+incdir+../../rtl
../../rtl/mts_pkg.sv
../../rtl/mts_ptp_pkg.sv
mts_ptp_clock.sv
../unit/ptp_clock/tb_ptp_clock.sv
