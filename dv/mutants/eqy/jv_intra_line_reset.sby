[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS jv_ram_pkg.sv jv_pkg.sv jv_ram_1p.sv jv_intra_pkg.sv jv_intra_pred.sv jv_intra_neighbors.sv jv_intra_sad.sv jv_intra_line.sv jv_intra.sv jv_intra_line_reset_check.sv --top jv_intra
prep -top jv_intra

[files]
../../../rtl/jv_assert.svh
../../../rtl/jv_ram_pkg.sv
../../../rtl/jv_pkg.sv
../../../rtl/jv_ram_1p.sv
../../../rtl/jv_intra_pkg.sv
../../../rtl/jv_intra_pred.sv
../../../rtl/jv_intra_neighbors.sv
../../../rtl/jv_intra_sad.sv
../../../rtl/jv_intra_line.sv
../../../rtl/jv_intra.sv
jv_intra_line_reset_check.sv
