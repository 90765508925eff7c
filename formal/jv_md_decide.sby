[tasks]
prove
cover
deep

[options]
prove: mode prove
prove: depth 4
prove: timeout 1800
cover: mode cover
cover: depth 45
cover: timeout 1800
deep: mode cover
deep: depth 110
deep: timeout 7200

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --single-unit -D FORMAL jv_pkg.sv jv_sym_pkg.sv jv_ram_pkg.sv jv_ram_1r1w.sv jv_md_frame.sv jv_md_decide.sv jv_md_decide_check.sv jv_fv_lanes.sv jv_md_decide_fv.sv --top jv_md_decide_fv
cover: read_slang --single-unit -D FORMAL jv_pkg.sv jv_sym_pkg.sv jv_ram_pkg.sv jv_ram_1r1w.sv jv_md_frame.sv jv_md_decide.sv jv_md_decide_check.sv jv_fv_lanes.sv jv_md_decide_fv.sv --top jv_md_decide_fv
deep: read_slang --single-unit -D FORMAL -D JV_FV_DEEP jv_pkg.sv jv_sym_pkg.sv jv_ram_pkg.sv jv_ram_1r1w.sv jv_md_frame.sv jv_md_decide.sv jv_md_decide_check.sv jv_fv_lanes.sv jv_md_decide_fv.sv --top jv_md_decide_fv
prep -top jv_md_decide_fv

[files]
../rtl/jv_assert.svh
../rtl/jv_pkg.sv
../rtl/jv_sym_pkg.sv
../rtl/jv_ram_pkg.sv
../rtl/jv_ram_1r1w.sv
../rtl/jv_md_frame.sv
../rtl/jv_md_decide.sv
jv_check.svh
jv_fv.svh
jv_fv_lanes.sv
jv_md_decide_check.sv
jv_md_decide_fv.sv
