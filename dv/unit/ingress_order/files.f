../../../rtl/mts_pkg.sv
../../../rtl/mts_mac_pkg.sv
../../../rtl/mts_ingress_parser.sv
../../../rtl/mts_ingress.sv
../../../rtl/mts_ingress_port.sv
../ingress_streams/tb_ingress_streams.sv
tb_ingress_order.sv
