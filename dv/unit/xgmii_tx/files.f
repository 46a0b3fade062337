+incdir+../gmii_tx
../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_crc32.sv
../../../rtl/mts_xgmii_tx.sv
tb_xgmii_tx.sv
