rtl/tls_pkg.sv
rtl/lib/tls_tile_pkg.sv
rtl/lib/tls_tile_read.sv
rtl/lib/tls_ram_1p_asap7.sv
rtl/lib/tls_ram_1p.sv
rtl/lib/tls_regfile_1r1w_asap7.sv
rtl/lib/tls_regfile_1r1w.sv
rtl/lib/tls_fifo.sv
rtl/lib/tls_clock_gate.sv
rtl/lib/tls_reset_sync.sv
rtl/tls_xbar_upsize.sv
rtl/tls_xbar_downsize.sv
rtl/tls_ingress_match.sv
rtl/tls_ingress_route.sv
rtl/tls_ingress.sv
rtl/tls_credit_alloc.sv
rtl/tls_credit_pick.sv
rtl/tls_credit_rx.sv
rtl/tls_credit_track.sv
rtl/tls_credit_partner.sv
rtl/tls_credit_store.sv
rtl/tls_credit.sv
rtl/tls_order_ido.sv
rtl/tls_order_list.sv
rtl/tls_order_source.sv
rtl/tls_order.sv
rtl/tls_xbar_rr.sv
rtl/tls_xbar_early_fail.sv
rtl/tls_xbar_arb.sv
rtl/tls_xbar_sched.sv
rtl/tls_xbar_egress.sv
rtl/tls_xbar.sv
rtl/tls_cfg_aer.sv
rtl/tls_cfg_slot.sv
rtl/tls_cfg_bridge.sv
rtl/tls_cfg.sv
rtl/tls_msg_cpl.sv
rtl/tls_msg_intx.sv
rtl/tls_msg.sv
rtl/tls_pm_port.sv
rtl/tls_pm_ack.sv
rtl/tls_pm.sv
rtl/tls_switch.sv
