# Admission at three ports: a tracked record settled exactly once, its reference count equal to
# the copies it enqueues, and no record owed once idle, bounded from reset
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 13
# Reaching each cover point is the check; its VCD trace took minutes to write, so a cover
# task writes none (the witness and the testbench of each trace are still written)
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
# The unit passes cell numbers, lengths, sequence numbers and timestamps through untouched, so
# we read it with a package copy that makes them 4 bits wide.
!sed -e 's/NumCells = 1024;/NumCells = 16;/' -e 's/CellW = 10;/CellW = 4;/' -e 's/LenW = 11;/LenW = 4;/' -e 's/SeqW = 16;/SeqW = 4;/' -e 's/ResStampW = 48;/ResStampW = 4;/' -e 's/TimeNsW = 64;/TimeNsW = 4;/' -e 's/StampFracW = 16;/StampFracW = 4;/' mts_pkg.sv > mts_pkg_small.sv
read_slang -D SYNTHESIS --top admission_props mts_pkg_small.sv mts_admission.sv admission_props.sv
prep -top admission_props

[files]
../../rtl/mts_pkg.sv
../../rtl/mts_admission.sv
admission_props.sv
