../../../rtl/mts_pkg.sv
../../../rtl/mts_admission.sv
tb_admission.sv
../../bind/mts_admission_sva.sv
