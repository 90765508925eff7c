[tasks]
legal
full

[options]
mode bmc
depth 20
legal: timeout 1200
full: timeout 7200

[engines]
smtbmc bitwuzla

[script]
legal: read_slang --single-unit --no-synthesis-define -D FORMAL jv_assert_formal.svh jv_pkg.sv jv_huff_build_canon.sv jv_huff_build_canon_fv.sv --top jv_huff_build_canon_fv
full: read_slang --single-unit --no-synthesis-define -D FORMAL -G KRAFT_MAX=65536 jv_assert_formal.svh jv_pkg.sv jv_huff_build_canon.sv jv_huff_build_canon_fv.sv --top jv_huff_build_canon_fv
prep -top jv_huff_build_canon_fv

[files]
jv_assert_formal.svh
../rtl/jv_assert.svh
../rtl/jv_pkg.sv
../rtl/jv_huff_build_canon.sv
jv_fv.svh
jv_huff_build_canon_fv.sv
