[options]
mode bmc
depth 60

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS +incdir+. tic_pkg.sv tic_coef_builder.sv tic_coef.sv tic_formal_coef_pkg.sv tic_formal_coef_rules.sv tic_formal_coef_unit.sv tic_formal_build_state.sv tic_formal_coef_build.sv --top tic_formal_coef_build
hierarchy -top tic_formal_coef_build
cutpoint w:u_unit.u_coef.good_q w:u_unit.u_coef.u_builder.prod_q
prep -top tic_formal_coef_build

[files]
rtl/tic_assert.svh
rtl/tic_pkg.sv
rtl/tic_coef_builder.sv
rtl/tic_coef.sv
dv/formal/tic_formal_coef_pkg.sv
dv/formal/tic_formal_coef_rules.sv
dv/formal/tic_formal_coef_unit.sv
dv/formal/tic_formal_build_state.sv
dv/formal/tic_formal_coef_build.sv
