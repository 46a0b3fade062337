# Lookup at two ports and two sets: every grant answered six cycles later and in order, proved
# by induction, and with the tracked key's entry as the FDB commands left it, bounded from reset
[tasks]
latency
bmc
cover

[options]
latency: mode prove
latency: depth 8
bmc: mode bmc
bmc: depth 21
cover: mode cover
cover: depth 21
# Reaching each cover point is the check; its VCD trace took minutes to write, so a cover
# task writes none (the witness and the testbench of each trace are still written)
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
# The package fixes 128 sets and a 60-bit key. The unit is written in FdbSets, FdbSetW, MacW and
# VidW alone, so we read it with a package copy of 2 sets and a 12-bit key (8 address and 4 VID
# bits), which keeps the init walk, the RAMs and the compares small.
!sed -e 's/FdbSets = 128;/FdbSets = 2;/' -e 's/FdbSetW = 7;/FdbSetW = 1;/' -e 's/MacW = 48;/MacW = 8;/' -e 's/VidW = 12;/VidW = 4;/' mts_pkg.sv > mts_pkg_small.sv
latency: read_slang -D SYNTHESIS -D LATENCY_ONLY -G NUM_PORTS=2 --top lookup_props mts_pkg_small.sv mts_lookup_pkg.sv hsiao_ideal.sv mts_ram_pkg.sv mts_ram_sp.sv mts_ecc_codec.sv mts_ecc_ram_sp.sv mts_lookup.sv lookup_props.sv
~latency: read_slang -D SYNTHESIS -G NUM_PORTS=2 --top lookup_props mts_pkg_small.sv mts_lookup_pkg.sv hsiao_ideal.sv mts_ram_pkg.sv mts_ram_sp.sv mts_ecc_codec.sv mts_ecc_ram_sp.sv mts_lookup.sv lookup_props.sv
prep -top lookup_props

[files]
../../rtl/mts_pkg.sv
../../rtl/mts_lookup_pkg.sv
../hsiao/hsiao_ideal.sv
../../rtl/mts_ram_pkg.sv
../../rtl/mts_ecc_codec.sv
../../rtl/mts_ram_sp.sv
../../rtl/mts_ecc_ram_sp.sv
../../rtl/mts_lookup.sv
lookup_props.sv
