# Queue manager at two ports and depth 2, the smallest ring: FIFO order of a tagged
# descriptor and the depth limit, bounded from reset (the ring init takes the first 32 cycles)
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 45
# Reaching each cover point is the check; its VCD trace took minutes to write, so a cover
# task writes none (the witness and the testbench of each trace are still written)
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -G NUM_PORTS=2 -G QUEUE_DEPTH=2 --top queue_mgr_props mts_pkg.sv hsiao_ideal.sv mts_ram_pkg.sv mts_ram_sp.sv mts_ecc_codec.sv mts_ecc_ram_sp.sv mts_tmr_vote.sv mts_tmr_copy.sv mts_tmr_reg.sv mts_queue_heads.sv mts_queue_mgr.sv queue_mgr_props.sv
prep -top queue_mgr_props

[files]
../../rtl/mts_pkg.sv
../hsiao/hsiao_ideal.sv
../../rtl/mts_ram_pkg.sv
../../rtl/mts_ram_sp.sv
../../rtl/mts_ecc_codec.sv
../../rtl/mts_ecc_ram_sp.sv
../../rtl/mts_tmr_vote.sv
../../rtl/mts_tmr_copy.sv
../../rtl/mts_tmr_reg.sv
../../rtl/mts_hsiao_table.svh
../../rtl/mts_queue_heads.sv
../../rtl/mts_queue_mgr.sv
queue_mgr_props.sv
