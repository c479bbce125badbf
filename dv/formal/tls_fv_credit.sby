[tasks]
rx
rxbound
partner
partner_out
partner_cycle

[options]
timeout 300
rx: mode prove
rx: depth 7
rxbound: mode prove
rxbound: depth 7
partner: mode bmc
partner: depth 7
partner_out: mode bmc
partner_out: depth 6
partner_cycle: mode cover
partner_cycle: depth 8

[engines]
rx: smtbmc bitwuzla
rxbound: smtbmc bitwuzla
partner: abc bmc3
partner_out: abc bmc3
partner_cycle: smtbmc yices

[script]
rx: read_slang -D SYNTHESIS -D FORMAL -D FV_RX tls_pkg.sv tls_credit_rx.sv tls_credit_partner.sv tls_fv_credit.sv --top tls_fv_credit
rxbound: read_slang -D SYNTHESIS -D FORMAL -D FV_RX_BOUND tls_pkg.sv tls_credit_rx.sv tls_credit_partner.sv tls_fv_credit.sv --top tls_fv_credit
partner: read_slang -D SYNTHESIS -D FORMAL -D FV_PARTNER tls_pkg.sv tls_credit_rx.sv tls_credit_partner.sv tls_fv_credit.sv --top tls_fv_credit
partner_out: read_slang -D SYNTHESIS -D FORMAL -D FV_PARTNER_OUT tls_pkg.sv tls_credit_rx.sv tls_credit_partner.sv tls_fv_credit.sv --top tls_fv_credit
partner_cycle: read_slang -D SYNTHESIS -D FORMAL -D FV_PARTNER_CYCLE tls_pkg.sv tls_credit_rx.sv tls_credit_partner.sv tls_fv_credit.sv --top tls_fv_credit
prep -top tls_fv_credit
async2sync

[files]
rtl/tls_pkg.sv
rtl/tls_credit_rx.sv
rtl/tls_credit_partner.sv
dv/formal/tls_fv_credit.sv
