../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_ingress_parser.sv
../../../rtl/mts_ingress.sv
../ingress_link_last/tb_ingress_link_last.sv
tb_ingress_flush_link_last.sv
