[options]
mode prove
depth 48

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS +incdir+. tic_pkg.sv tic_coef_builder.sv tic_formal_coef_pkg.sv tic_formal_settled.sv tic_formal_builder.sv --top tic_formal_builder
hierarchy -top tic_formal_builder
cutpoint w:u_builder.prod_q
prep -top tic_formal_builder

[files]
rtl/tic_assert.svh
rtl/tic_pkg.sv
rtl/tic_coef_builder.sv
dv/formal/tic_formal_coef_pkg.sv
dv/formal/tic_formal_settled.sv
dv/formal/tic_formal_builder.sv
