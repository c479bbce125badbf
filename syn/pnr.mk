# One unit of the default build, chosen with TLS_UNIT and, for a per-port unit, TLS_PORT
TLS_UNIT ?= tls_credit
TLS_PORT ?=

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME = $(TLS_UNIT)
export DESIGN_NICKNAME = $(TLS_UNIT)$(if $(TLS_PORT),_p$(TLS_PORT))
export VERILOG_TOP_PARAMS = $(if $(TLS_PORT),PORT $(TLS_PORT))
export SDC_FILE = $(TLS_ROOT)/syn/pnr.sdc

# FLOORPLAN
# A unit with more ports than a 40% core has pin slots on its edge takes a lower utilization
TLS_UTILIZATION_tls_msg = 2
TLS_UTILIZATION_tls_cfg = 30
TLS_UTILIZATION_tls_xbar_egress = 17
export CORE_UTILIZATION ?= $(or $(TLS_UTILIZATION_$(TLS_UNIT)),40)
export PLACE_DENSITY ?= 0.60

# MACROS
# Each payload RAM of the source buffer has 520 signal pins along one 84 um edge. With a
# 2 um halo the macro placer set pin edges facing a neighbour across channels too narrow to
# route, so the unit that holds them keeps a 10 um halo, the platform's own.
TLS_HALO_tls_credit = 10 10
TLS_HALO_tls_credit_store = 10 10
export MACRO_PLACE_HALO := $(or $(TLS_HALO_$(TLS_UNIT)),$(MACRO_PLACE_HALO))

# CLOCK TREE AND ROUTING REPAIR
export PRE_CTS_TCL = $(TLS_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(TLS_ROOT)/syn/pnr_repair.tcl

# Per-corner worst paths for the table
export POST_FINAL_REPORT_TCL = $(TLS_ROOT)/syn/pnr_report.tcl
