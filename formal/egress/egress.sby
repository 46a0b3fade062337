# Transmission selection at two classes: the fit rule and strict priority at every commit,
# bounded from reset
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 21
cover: mode cover
cover: depth 21

[engines]
smtbmc bitwuzla

[script]
# The selection is written in NumTc and TcW alone, so we read it with a package copy of two
# classes, which cuts the fit pipelines to a quarter.
!sed -e 's/NumTc = 8;/NumTc = 2;/' -e 's/TcW = 3;/TcW = 1;/' mts_pkg.sv > mts_pkg_small.sv
read_slang -D SYNTHESIS --top egress_props mts_pkg_small.sv mts_egress_select.sv egress_props.sv
prep -top egress_props

[files]
../../rtl/mts_pkg.sv
../../rtl/mts_egress_select.sv
egress_props.sv
