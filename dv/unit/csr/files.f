+incdir+../../../rtl
../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_lookup_pkg.sv
../../../rtl/mts_gcl_pkg.sv
../../../rtl/mts_csr_pkg.sv
../../../rtl/mts_csr_counters.sv
../../../rtl/mts_csr_inject.sv
../../../rtl/mts_csr_read.sv
../../../rtl/mts_csr_tables.sv
../../../rtl/mts_csr.sv
tb_csr.sv
+incdir+.
