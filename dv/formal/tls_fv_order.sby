[tasks]
fifo bounded
hold bounded
pass bounded
pass_deep
unlink bounded
unlink_pop bounded
prove_fifo unbounded
prove_hold unbounded stamps
prove_pass unbounded stamps
prove_unlink unbounded
inv_fifo invariant
inv_unlink invariant
inv_hold invariant
inv_aging

[options]
bounded: mode bmc
bounded: depth 6
bounded: timeout 300
unbounded: mode prove
unbounded: depth 1
unbounded: timeout 1800
invariant: mode bmc
invariant: depth 6
invariant: timeout 300
inv_aging: mode bmc
inv_aging: depth 7
inv_aging: timeout 900
pass_deep: mode bmc
pass_deep: depth 12
pass_deep: timeout 5400

[engines]
bounded: abc bmc3
unbounded: smtbmc boolector
invariant: abc bmc3
inv_aging: abc bmc3
pass_deep: abc bmc3

[script]
fifo: read_slang -D SYNTHESIS -D FORMAL -D FV_FIFO tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
hold: read_slang -D SYNTHESIS -D FORMAL -D FV_HOLD tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
pass: read_slang -D SYNTHESIS -D FORMAL -D FV_PASS tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
pass_deep: read_slang -D SYNTHESIS -D FORMAL -D FV_PASS -D FV_INVARIANTS tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
unlink: read_slang -D SYNTHESIS -D FORMAL -D FV_UNLINK -D FV_UNLINK_POP tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
unlink_pop: read_slang -D SYNTHESIS -D FORMAL -D FV_UNLINK_POP tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
prove_fifo: read_slang -D SYNTHESIS -D FORMAL -D FV_FIFO -D FV_INVARIANTS tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
prove_hold: read_slang -D SYNTHESIS -D FORMAL -D FV_HOLD -D FV_INVARIANTS -D FV_STAMP_INVARIANTS tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
prove_pass: read_slang -D SYNTHESIS -D FORMAL -D FV_PASS -D FV_INVARIANTS -D FV_STAMP_INVARIANTS tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
prove_unlink: read_slang -D SYNTHESIS -D FORMAL -D FV_UNLINK -D FV_UNLINK_POP -D FV_INVARIANTS tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
inv_fifo: read_slang -D SYNTHESIS -D FORMAL -D FV_FIFO -D FV_INVARIANTS tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
inv_unlink: read_slang -D SYNTHESIS -D FORMAL -D FV_UNLINK -D FV_UNLINK_POP -D FV_INVARIANTS tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
inv_hold: read_slang -D SYNTHESIS -D FORMAL -D FV_HOLD -D FV_INVARIANTS -D FV_STAMP_INVARIANTS tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
inv_aging: read_slang -D SYNTHESIS -D FORMAL -D FV_HOLD -D FV_INVARIANTS -D FV_STAMP_INVARIANTS tls_pkg.sv tls_order_ido.sv tls_order_list.sv tls_order_source.sv tls_order.sv tls_regfile_1r1w.sv tls_regfile_1r1w_asap7.sv tls_fv_order.sv --top tls_fv_order
prep -top tls_fv_order
stamps: chformal -assert2assume n:*i_*
# a_pass_rules follows from the stamp invariants in the same cycle. prove_pass assumes them,
# and prove_hold proves them.
prove_pass: chformal -assert2assume n:s_* n:*.s_*
prove_pass: select -assert-count 1 t:$check r:FLAVOR=assert %i
pass_deep: chformal -assert2assume n:*i_*
pass_deep: select -assert-count 1 t:$check r:FLAVOR=assert %i
async2sync

[files]
rtl/tls_pkg.sv
rtl/tls_order_ido.sv
rtl/tls_order_list.sv
rtl/tls_order_source.sv
rtl/tls_order.sv
rtl/lib/tls_regfile_1r1w.sv
rtl/lib/tls_regfile_1r1w_asap7.sv
dv/formal/tls_fv_order.sv
