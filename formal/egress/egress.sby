# Transmission selection: the fit rule and strict priority at every commit, bounded from reset,
# through two commits at two classes and through the first commit at four
[tasks]
bmc
cover
four

[options]
bmc: mode bmc
bmc: depth 21
cover: mode cover
cover: depth 21
four: mode bmc
four: depth 14
# Reaching each cover point is the check; its VCD trace took minutes to write, so a cover
# task writes none (the witness and the testbench of each trace are still written)
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
# The selection is written in NumTc and TcW alone, so we read it with a package copy of two
# classes, which cuts the fit pipelines to a quarter. The task four runs four classes up to the
# first commit, which still takes every priority choice among them.
~four: !sed -e 's/NumTc = 8;/NumTc = 2;/' -e 's/TcW = 3;/TcW = 1;/' mts_pkg.sv > mts_pkg_small.sv
four: !sed -e 's/NumTc = 8;/NumTc = 4;/' -e 's/TcW = 3;/TcW = 2;/' mts_pkg.sv > mts_pkg_small.sv
read_slang -D SYNTHESIS --top egress_props mts_pkg_small.sv mts_mac_pkg.sv mts_tmr_vote.sv mts_tmr_copy.sv mts_tmr_reg.sv mts_egress_countdown.sv mts_egress_projection.sv mts_egress_select.sv egress_props.sv
prep -top egress_props

[files]
../../rtl/mts_pkg.sv
../../rtl/mts_mac_pkg.sv
../../rtl/mts_tmr_vote.sv
../../rtl/mts_tmr_copy.sv
../../rtl/mts_tmr_reg.sv
../../rtl/mts_egress_countdown.sv
../../rtl/mts_egress_projection.sv
../../rtl/mts_egress_select.sv
egress_props.sv
