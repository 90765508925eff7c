[tasks]
check
prove
cover

[options]
check: mode bmc
check: depth 40
check: timeout 2400
prove: mode bmc
prove: depth 48
prove: timeout 4800
cover: mode cover
cover: depth 48
cover: timeout 3600

[engines]
smtbmc bitwuzla

[script]
check: read_slang --single-unit --no-synthesis-define -D FORMAL jv_assert_formal.svh jv_pkg.sv jv_sym_pkg.sv jv_md_guard.sv jv_fv_lanes.sv jv_md_guard_fv.sv --top jv_md_guard_fv
prove: read_slang --single-unit --no-synthesis-define -D FORMAL -D JV_FV_DEEP jv_assert_formal.svh jv_pkg.sv jv_sym_pkg.sv jv_md_guard.sv jv_fv_lanes.sv jv_md_guard_fv.sv --top jv_md_guard_fv
cover: read_slang --single-unit --no-synthesis-define -D FORMAL -D JV_FV_DEEP jv_assert_formal.svh jv_pkg.sv jv_sym_pkg.sv jv_md_guard.sv jv_fv_lanes.sv jv_md_guard_fv.sv --top jv_md_guard_fv
prep -top jv_md_guard_fv

[files]
jv_assert_formal.svh
../rtl/jv_assert.svh
../rtl/jv_pkg.sv
../rtl/jv_sym_pkg.sv
../rtl/jv_md_guard.sv
jv_fv.svh
jv_fv_lanes.sv
jv_md_guard_fv.sv
