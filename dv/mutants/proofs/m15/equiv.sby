[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS gold/tls_pkg.sv gold/tls_xbar_downsize.sv --top tls_xbar_downsize
rename tls_xbar_downsize gold_ds
read_slang -D SYNTHESIS gate/tls_pkg.sv gate/tls_xbar_downsize.sv --top tls_xbar_downsize
rename tls_xbar_downsize gate_ds
read_slang miter.sv --top miter
prep -top miter
async2sync

[files]
gold/tls_pkg.sv gold/tls_pkg.sv
gold/tls_xbar_downsize.sv gold/tls_xbar_downsize.sv
gate/tls_pkg.sv gate/tls_pkg.sv
gate/tls_xbar_downsize.sv gate/tls_xbar_downsize.sv
miter.sv
