[tasks]
prove
wide
cover

[options]
prove: mode prove
prove: depth 8
prove: timeout 1200
wide: mode prove
wide: depth 8
wide: timeout 1200
cover: mode cover
cover: depth 16
cover: timeout 600

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --single-unit -D FORMAL -G COLS=4 jv_pkg.sv jv_md_band.sv jv_md_answer_check.sv jv_md_band_check.sv jv_md_band_fv.sv --top jv_md_band_fv
wide: read_slang --single-unit -D FORMAL -G COLS=6 jv_pkg.sv jv_md_band.sv jv_md_answer_check.sv jv_md_band_check.sv jv_md_band_fv.sv --top jv_md_band_fv
cover: read_slang --single-unit -D FORMAL -G COLS=4 jv_pkg.sv jv_md_band.sv jv_md_answer_check.sv jv_md_band_check.sv jv_md_band_fv.sv --top jv_md_band_fv
prep -top jv_md_band_fv

[files]
../rtl/jv_assert.svh
../rtl/jv_pkg.sv
../rtl/jv_md_band.sv
jv_check.svh
jv_fv.svh
jv_md_answer_check.sv
jv_md_band_check.sv
jv_md_band_fv.sv
