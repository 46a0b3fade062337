# FRER stream table with forwarding against one operation at a time: three operations on
# two streams, bounded from reset (the table init takes the first 64 cycles)
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 85
cover: mode cover
cover: depth 85
# Reaching each cover point is the check; its VCD trace took minutes to write, so a cover
# task writes none (the witness and the testbench of each trace are still written)
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top frer_props mts_pkg.sv mts_mac_pkg.sv mts_csr_pkg.sv hsiao_ideal.sv mts_ram_pkg.sv mts_ram_1r1w.sv mts_ecc_codec.sv mts_ecc_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fakeregfile_32x46.sv mts_frer_pkg.sv mts_frer.sv mts_frer_recovery.sv frer_props.sv
# The counters never steer a decision, so their RAM is cut to free values
cutpoint c:*u_counters.rdata
prep -top frer_props

[files]
../../rtl/mts_pkg.sv
../../rtl/mts_mac_pkg.sv
../../rtl/mts_csr_pkg.sv
../hsiao/hsiao_ideal.sv
../../rtl/mts_ram_pkg.sv
../../rtl/mts_ram_1r1w.sv
../../rtl/mts_ecc_codec.sv
../../rtl/mts_ecc_ram_1r1w.sv
../../rtl/mts_frer_pkg.sv
../../rtl/mts_frer.sv
../../rtl/mts_frer_recovery.sv
../../dv/macros/fakeregfile_64x64.sv
../../dv/macros/fakeregfile_128x64.sv
../../dv/macros/fakeregfile_32x46.sv
frer_props.sv
