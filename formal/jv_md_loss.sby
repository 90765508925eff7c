[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
bmc: timeout 1800
cover: mode cover
cover: depth 32
cover: timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -D FORMAL -G ROWS=6 jv_pkg.sv jv_ram_pkg.sv jv_ram_1r1w.sv jv_fifo.sv jv_md_loss.sv jv_md_loss_check.sv jv_md_loss_fv.sv --top jv_md_loss_fv
prep -top jv_md_loss_fv

[files]
../rtl/jv_assert.svh
../rtl/jv_pkg.sv
../rtl/jv_ram_pkg.sv
../rtl/jv_ram_1r1w.sv
../rtl/jv_fifo.sv
../rtl/jv_md_loss.sv
jv_check.svh
jv_fv.svh
jv_md_loss_check.sv
jv_md_loss_fv.sv
