[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
prove: timeout 600
cover: mode cover
cover: depth 12
cover: timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -D FORMAL jv_pkg.sv jv_md_refmap.sv jv_md_answer_check.sv jv_md_refmap_check.sv jv_md_refmap_fv.sv --top jv_md_refmap_fv
prep -top jv_md_refmap_fv

[files]
../rtl/jv_assert.svh
../rtl/jv_pkg.sv
../rtl/jv_md_refmap.sv
jv_check.svh
jv_fv.svh
jv_md_answer_check.sv
jv_md_refmap_check.sv
jv_md_refmap_fv.sv
