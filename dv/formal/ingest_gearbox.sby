[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS +incdir+. tic_pkg.sv tic_sync2.sv tic_framer.sv tic_ingest.sv tic_gearbox_model.sv tic_formal_ingest.sv --top tic_formal_ingest
prep -top tic_formal_ingest

[files]
rtl/tic_assert.svh
rtl/tic_pkg.sv
rtl/lib/tic_sync2.sv
rtl/tic_framer.sv
rtl/tic_ingest.sv
dv/formal/tic_gearbox_model.sv
dv/formal/tic_formal_ingest.sv
