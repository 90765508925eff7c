[options]
mode bmc
depth 16
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit --no-synthesis-define -D FORMAL jv_assert_formal.svh jv_pkg.sv jv_pack_bits.sv jv_pack_bits_fv.sv --top jv_pack_bits_fv
prep -top jv_pack_bits_fv

[files]
jv_assert_formal.svh
../rtl/jv_assert.svh
../rtl/jv_pkg.sv
../rtl/jv_pack_bits.sv
jv_fv.svh
jv_pack_bits_fv.sv
