# Cell manager at 16 cells: exclusive ownership of a tracked cell and one zero count per
# admitted frame, bounded from reset (the init walk takes the first 16 cycles)
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 42
cover: mode cover
cover: depth 42
# Reaching each cover point is the check; its VCD trace took minutes to write, so a cover
# task writes none (the witness and the testbench of each trace are still written)
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
# The package fixes 1,024 cells. The unit is written in NumCells and CellW alone, so we read
# it with a package copy of 16 cells of 4 bits, which keeps the init walk and the RAMs small.
!sed -e 's/NumCells = 1024;/NumCells = 16;/' -e 's/CellW = 10;/CellW = 4;/' mts_pkg.sv > mts_pkg_16.sv
read_slang -D SYNTHESIS --top cell_mgr_props mts_pkg_16.sv hsiao_ideal.sv mts_ram_pkg.sv mts_ram_sp.sv mts_ram_1r1w.sv mts_ecc_codec.sv mts_ecc_ram_sp.sv mts_ecc_ram_1r1w.sv mts_tmr_vote.sv mts_tmr_copy.sv mts_tmr_reg.sv mts_cell_count_ram.sv mts_cell_flush.sv mts_cell_pool.sv mts_cell_release.sv mts_cell_mgr.sv cell_mgr_props.sv
prep -top cell_mgr_props

[files]
../../rtl/mts_pkg.sv
../hsiao/hsiao_ideal.sv
../../rtl/mts_ram_pkg.sv
../../rtl/mts_ram_sp.sv
../../rtl/mts_ram_1r1w.sv
../../rtl/mts_ecc_codec.sv
../../rtl/mts_ecc_ram_sp.sv
../../rtl/mts_ecc_ram_1r1w.sv
../../rtl/mts_tmr_vote.sv
../../rtl/mts_tmr_copy.sv
../../rtl/mts_tmr_reg.sv
../../rtl/mts_cell_count_ram.sv
../../rtl/mts_cell_flush.sv
../../rtl/mts_cell_pool.sv
../../rtl/mts_cell_release.sv
../../rtl/mts_cell_mgr.sv
cell_mgr_props.sv
