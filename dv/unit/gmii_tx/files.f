+incdir+.
../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_crc32.sv
../../../rtl/mts_gmii_tx.sv
tb_gmii_tx.sv
