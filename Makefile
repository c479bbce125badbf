# Telesto-PCIe build, lint and test targets.

BUILD     ?= build
JOBS      ?= $(shell nproc)
BUILDS    := n4_mps256 n2_mps256 n8_mps256 n4_mps128 n4_mps512
dsp_of     = $(patsubst n%,%,$(word 1,$(subst _, ,$(1))))
mps_of     = $(patsubst mps%,%,$(word 2,$(subst _, ,$(1))))
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
UNIT_TBS  := tls_credit tls_order
# Every unit and the top level run in the top-level regression, so every row of the mutant table runs in CI
MUTANT_UNITS ?= tls_ingress tls_credit tls_order tls_xbar tls_cfg tls_msg tls_pm tls_switch
CACHE      = $(abspath $(BUILD))/ccache
CCACHE_ENV = OBJCACHE=ccache CCACHE_DIR=$(CACHE) CCACHE_NOHASHDIR=true \
  CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

# Every target of one make shares JOBS slots. The scripts and the compiler makes below join
# the same jobserver, so lint, elaboration, builds, runs and mutants overlap within one -j.
# The model and synthesis flows keep their own parallelism.
ifeq ($(filter model synth gate pnr pnr-unit-%,$(MAKECMDGOALS)),)
MAKEFLAGS += --jobs=$(JOBS) --output-sync=target
endif

.PHONY: all lint test elab model unit regress cocotb mutants coverage synth synth-check gate pnr clean

all: lint elab test

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -Irtl -Irtl/lib \
	  +define+TLS_NUM_DSP=$(call dsp_of,$*) +define+TLS_MPS=$(call mps_of,$*) \
	  -f rtl/tls.f --top-module tls_switch
	$(SLANG) -q -Werror -D TLS_NUM_DSP=$(call dsp_of,$*) -D TLS_MPS=$(call mps_of,$*) \
	  -f rtl/tls.f --top tls_switch

# ELABORATION
elab: $(addprefix elab-,n4_mps256 n2_mps256)

elab-%:
	mkdir -p $(BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab_$*.log -p "read_slang --keep-hierarchy -D SYNTHESIS \
	  -D TLS_NUM_DSP=$(call dsp_of,$*) -D TLS_MPS=$(call mps_of,$*) -f rtl/tls.f --top tls_switch; \
	  script syn/elab.ys"
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# TESTS
test: unit regress cocotb

unit: $(addprefix unit-,$(UNIT_TBS))

unit-%:
	mkdir -p $(BUILD)/unit
	$(VERILATOR) --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -Irtl/lib \
	  -f rtl/tls.f dv/unit/$*/tb_$*.sv --top-module tb_$* -Mdir $(BUILD)/unit/$* -O2
	$(CCACHE_ENV) $(MAKE) -C $(BUILD)/unit/$* -f Vtb_$*.mk OPT_FAST=-O1 > $(BUILD)/unit/$*.build.log 2>&1 || \
	  (tail -20 $(BUILD)/unit/$*.build.log; exit 1)
	$(BUILD)/unit/$*/Vtb_$* +verilator+rand+reset+2 > $(BUILD)/unit/$*.log 2>&1 || \
	  (tail -20 $(BUILD)/unit/$*.log; exit 1)
	@grep -qx "TEST PASSED" $(BUILD)/unit/$*.log && ! grep -qE "^%(Error|Fatal)" $(BUILD)/unit/$*.log || \
	  (tail -20 $(BUILD)/unit/$*.log; exit 1)
	@echo "unit $*: TEST PASSED"

regress:
	$(PYTHON) scripts/regress.py --out $(BUILD)/regress --cache $(CACHE) --jobs $(JOBS)

cocotb:
	$(PYTHON) dv/cocotb/run.py --build-dir $(abspath $(BUILD))/cocotb

# COVERAGE, outside CI
# The whole regression again, built with line, branch and covergroup coverage in a folder of its
# own, then merged and measured against the exclusion list.
COVER_DIR = $(abspath $(BUILD))/coverage

coverage:
	$(PYTHON) scripts/regress.py --coverage --out $(COVER_DIR)/regress --cache $(CACHE) --jobs $(JOBS)
	$(PYTHON) scripts/coverage.py --data $(COVER_DIR)/regress --out $(COVER_DIR)

# MUTANTS, deliberate test bugs applied to copies of the tree
mutants:
	$(PYTHON) scripts/mutants.py run --units $(MUTANT_UNITS) --out $(abspath $(BUILD))/mutants \
	  --cache $(CACHE) --jobs $(JOBS)

# PROOFS
# Each proof must pass, the harnesses' SVA must hold in a random Verilator run, and each
# deliberate test bug of dv/formal/test_bugs.tsv, applied to a copy, must make its proof fail.
FORMAL_DIR     = $(abspath $(BUILD))/formal
FORMAL_PROOFS := order-fifo order-hold order-pass order-unlink order-inv_fifo order-inv_unlink \
  order-inv_hold order-inv_aging credit-rx credit-rxbound credit-partner pm
# Cover of one full partner credit cycle, and the partner bounds alone
FORMAL_PROOFS += credit-partner_cycle credit-partner_out
# Unbounded proofs by k-induction and the pass rules to 12 steps, too slow for CI
FORMAL_LONG_PROOFS := order-prove_fifo order-prove_unlink order-prove_hold order-prove_pass \
  order-pass_deep
FORMAL_BUGS   := $(shell cut -f1 dv/formal/test_bugs.tsv | tail -n +2)
FORMAL_SIM_RTL = rtl/tls_pkg.sv rtl/lib/tls_tile_pkg.sv rtl/lib/tls_tile_read.sv \
  rtl/lib/tls_regfile_1r1w.sv rtl/lib/tls_regfile_1r1w_asap7.sv rtl/tls_order_ido.sv \
  rtl/tls_order_list.sv rtl/tls_order_source.sv rtl/tls_order.sv rtl/tls_credit_rx.sv \
  rtl/tls_credit_partner.sv rtl/tls_pm_port.sv rtl/tls_pm_ack.sv rtl/tls_pm.sv

.PHONY: formal formal-long formal-sim

formal: $(addprefix formal-prove-,$(FORMAL_PROOFS)) formal-sim $(addprefix formal-bug-,$(FORMAL_BUGS))

formal-long: $(addprefix formal-prove-,$(FORMAL_LONG_PROOFS))

formal-prove-%:
	mkdir -p $(FORMAL_DIR)
	sby -f -d $(FORMAL_DIR)/$* dv/formal/tls_fv_$(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*)) \
	  > $(FORMAL_DIR)/$*.log 2>&1 || \
	  (grep -E "summary|DONE" $(FORMAL_DIR)/$*.log | tail -8; exit 1)
	@grep -q "DONE (PASS, rc=0)" $(FORMAL_DIR)/$*.log || (tail -8 $(FORMAL_DIR)/$*.log; exit 1)
	@grep -E "summary: (engine_0 \(|Elapsed clock)" $(FORMAL_DIR)/$*.log | \
	  sed 's/^SBY *[0-9:]* \[[^]]*\] summary: /formal $*: /'

formal-sim:
	mkdir -p $(FORMAL_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -Irtl/lib \
	  $(FORMAL_SIM_RTL) dv/formal/tls_fv_order.sv dv/formal/tls_fv_credit.sv dv/formal/tls_fv_pm.sv \
	  dv/formal/tls_fv_random.sv --top-module tls_fv_random -Mdir $(FORMAL_DIR)/sim -O1 \
	  > $(FORMAL_DIR)/sim.build.log 2>&1 || (tail -20 $(FORMAL_DIR)/sim.build.log; exit 1)
	$(FORMAL_DIR)/sim/Vtls_fv_random +verilator+seed+1 +verilator+rand+reset+2 > $(FORMAL_DIR)/sim.log 2>&1 || \
	  (tail -20 $(FORMAL_DIR)/sim.log; exit 1)
	@grep -qx "TEST PASSED" $(FORMAL_DIR)/sim.log && ! grep -qE "%(Error|Fatal)" $(FORMAL_DIR)/sim.log || \
	  (tail -20 $(FORMAL_DIR)/sim.log; exit 1)
	@echo "formal-sim: $$(head -1 $(FORMAL_DIR)/sim.log), every harness assertion held"

formal-bug-%:
	mkdir -p $(FORMAL_DIR)/bugs
	$(PYTHON) dv/formal/test_bug.py --id $* --out $(FORMAL_DIR)/bugs

# MODEL CHECKING, outside CI
model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

# SYNTHESIS AND TIMING, outside CI
# The wrappers' macro path is simulated first, then the flow synthesizes the
# default build and OpenSTA times its netlist before placement.
SYNTH_DIR     = $(abspath $(BUILD))/synth
SYNTH_CORES  ?= 4
SYNTH_FLOW    = TMPDIR=/tmp TERM=xterm $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYNTH_DIR) NUM_CORES=$(SYNTH_CORES)
SYNTH_RESULTS = $(SYNTH_DIR)/results/asap7/tls_switch/base
SYNTH_REPORTS = $(SYNTH_DIR)/reports/asap7/tls_switch/base
SYNTH_TIMING  = $(SYNTH_DIR)/timing
STA          ?= sta

synth:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || (echo "synth: FLOW_HOME does not hold the flow"; exit 1)
	mkdir -p $(SYNTH_DIR)/unit $(SYNTH_TIMING)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -Irtl/lib \
	  +define+TLS_ASAP7 -f rtl/tls.f -f rtl/lib/asap7/models.f dv/unit/tls_ram/tb_tls_ram.sv \
	  --top-module tb_tls_ram -Mdir $(SYNTH_DIR)/unit/tls_ram -j 2 -O2 > $(SYNTH_DIR)/unit/tls_ram.build.log 2>&1 || \
	  (tail -20 $(SYNTH_DIR)/unit/tls_ram.build.log; exit 1)
	$(SYNTH_DIR)/unit/tls_ram/Vtb_tls_ram +verilator+rand+reset+2 > $(SYNTH_DIR)/unit/tls_ram.log 2>&1 || \
	  (tail -20 $(SYNTH_DIR)/unit/tls_ram.log; exit 1)
	@grep -qx "TEST PASSED" $(SYNTH_DIR)/unit/tls_ram.log || (tail -20 $(SYNTH_DIR)/unit/tls_ram.log; exit 1)
	cd $(SYNTH_DIR) && $(SYNTH_FLOW) synth > $(SYNTH_DIR)/flow.log 2>&1 || (tail -30 $(SYNTH_DIR)/flow.log; exit 1)
	cd $(SYNTH_DIR) && \
	  TLS_WC_LIBS="$$($(SYNTH_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  TLS_BC_LIBS="$$($(SYNTH_FLOW) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  TLS_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v TLS_SDC=$(abspath syn/constraint.sdc) \
	  TLS_REPORT_DIR=$(SYNTH_TIMING) $(STA) -no_init -no_splash -exit $(abspath syn/sta.tcl) \
	  > $(SYNTH_TIMING)/sta.log 2>&1 || (tail -30 $(SYNTH_TIMING)/sta.log; exit 1)
	@$(MAKE) --no-print-directory synth-check

# Setup at the slow corner must show no negative slack on any path. Hold at the fast corner is
# timed before hold repair, which comes with placement, so it is reported and does not fail.
synth-check:
	@test -f $(SYNTH_TIMING)/summary.txt || (echo "synth: no $(SYNTH_TIMING)/summary.txt"; exit 1)
	@! grep -E "^(Error|\[ERROR)" $(SYNTH_TIMING)/sta.log || (echo "synth: OpenSTA reported errors"; exit 1)
	@test -f $(SYNTH_TIMING)/check_setup.txt || (echo "synth: no $(SYNTH_TIMING)/check_setup.txt"; exit 1)
	@! test -s $(SYNTH_TIMING)/check_setup.txt || \
	  (head -20 $(SYNTH_TIMING)/check_setup.txt; echo "synth: OpenSTA found untimed or unclocked paths"; exit 1)
	@cells=$$(sed -nE 's/^ +([0-9]+) +[0-9.E+]+ +cells$$/\1/p' $(SYNTH_REPORTS)/synth_stat.txt | tail -1); \
	  macros=$$(grep -cE '^ *(fakeram|fakeregfile)[0-9a-z_]+ ' $(SYNTH_RESULTS)/1_2_yosys.v); \
	  setup=$$(sed -nE 's/^worst_setup_slack_wc (-?[0-9]+\.[0-9])$$/\1/p' $(SYNTH_TIMING)/summary.txt); \
	  tns=$$(sed -nE 's/^total_negative_setup_slack_wc (-?[0-9]+\.[0-9])$$/\1/p' $(SYNTH_TIMING)/summary.txt); \
	  hold=$$(sed -nE 's/^worst_hold_slack_bc (-?[0-9]+\.[0-9])$$/\1/p' $(SYNTH_TIMING)/summary.txt); \
	  test -n "$$cells" || { echo "synth: no cell count in synth_stat.txt"; exit 1; }; \
	  test "$$macros" -gt 0 || { echo "synth: no macro in the netlist"; exit 1; }; \
	  test -n "$$setup" -a -n "$$tns" -a -n "$$hold" || { echo "synth: cannot parse $(SYNTH_TIMING)/summary.txt"; exit 1; }; \
	  test -f $(SYNTH_TIMING)/setup_paths_wc.tsv && test "$$(grep -c . $(SYNTH_TIMING)/setup_paths_wc.tsv)" -gt 1 || { echo "synth: no path table"; exit 1; }; \
	  echo "synth: $$cells cells, $$macros macros"; \
	  echo "synth: worst setup slack $$setup ps at WC (total $$tns ps), clock 1875 ps"; \
	  echo "synth: worst hold slack $$hold ps at BC, before hold repair"; \
	  echo "synth: worst paths in $(SYNTH_TIMING)/setup_paths_wc.tsv"; \
	  case "$$setup$$tns" in *-*) echo "synth: negative setup slack at WC"; exit 1;; esac

# GATE-LEVEL RUN, outside CI
# The netlist of make synth in Icarus, every register unknown at the start: reset, then a
# short traffic test. Icarus cannot elaborate tls_pkg, so the testbench packs the port fields
# itself, and a port width that differs from the netlist's stops the build.
GATE_DIR      = $(abspath $(BUILD))/gate
GATE_NETLIST ?= $(SYNTH_RESULTS)/1_2_yosys.v
GATE_MODELS   = $(filter-out %ICGx1_ASAP7_75t_R.sv,$(shell cat rtl/lib/asap7/models.f))
STDCELLS      = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
IVERILOG     ?= iverilog
VVP          ?= vvp

gate:
	@test -f "$(GATE_NETLIST)" || (echo "gate: no netlist at $(GATE_NETLIST), run make synth"; exit 1)
	@test -n "$(FLOW_HOME)" && test -f $(STDCELLS)/empty.v || (echo "gate: FLOW_HOME holds no ASAP7 cell models"; exit 1)
	mkdir -p $(GATE_DIR)
	@start=$$(date +%s); \
	  $(IVERILOG) -g2012 -s tb_tls_gate -D TLS_NUM_DSP=4 -o $(GATE_DIR)/tb_tls_gate.vvp \
	    $(wildcard $(STDCELLS)/*RVT*.v) $(STDCELLS)/empty.v $(GATE_MODELS) $(abspath $(GATE_NETLIST)) \
	    dv/gate/tb_tls_gate.sv > $(GATE_DIR)/build.log 2>&1 || { tail -20 $(GATE_DIR)/build.log; exit 1; }; \
	  echo "gate: build took $$(($$(date +%s) - start)) s"
	@! grep -E "expects [0-9]+ bit" $(GATE_DIR)/build.log || (echo "gate: port widths differ from the netlist"; exit 1)
	@start=$$(date +%s); \
	  $(VVP) -n $(GATE_DIR)/tb_tls_gate.vvp > $(GATE_DIR)/run.log 2>&1 || { tail -30 $(GATE_DIR)/run.log; exit 1; }; \
	  echo "gate: simulation took $$(($$(date +%s) - start)) s"
	@grep -E "^gate: " $(GATE_DIR)/run.log
	@grep -qx "TEST PASSED" $(GATE_DIR)/run.log || (tail -30 $(GATE_DIR)/run.log; exit 1)
	@echo "gate: the synthesized netlist leaves reset with every control output known and passes the traffic test"

# LAYOUT, outside CI
# The switch is too large to lay out whole, so the flow takes one unit of the default
# build at a time from syn/pnr.mk. A per-port unit is named with its port after a colon.
# Every unit runs to its end even when another fails, so the table shows them all, and
# make pnr fails if any unit misses. Detailed routing of the larger units takes 8 GB or
# more, so by default one unit runs at a time on every core; PNR_JOBS runs more side by side.
PNR_DIR    = $(abspath $(BUILD))/pnr
PNR_JOBS  ?= 1
PNR_CORES ?= $(shell nproc)
PNR_UNITS ?= tls_credit:1 tls_credit_track:0 tls_cfg tls_order:1 tls_xbar_egress:1 \
  tls_ingress:0 tls_msg tls_xbar_arb tls_xbar_upsize tls_xbar_downsize tls_xbar_early_fail \
  tls_xbar_sched tls_pm
PNR_NAMES  = $(subst :,_p,$(PNR_UNITS))
PNR_FLOW   = TMPDIR=/tmp TERM=xterm MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr.mk) NUM_CORES=$(PNR_CORES)

pnr:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || (echo "pnr: FLOW_HOME does not hold the flow"; exit 1)
	@status=0; \
	  $(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_NAMES)) || status=1; \
	  $(PYTHON) scripts/pnr_table.py --paths $(addprefix $(PNR_DIR)/,$(PNR_NAMES)) || status=1; \
	  exit $$status

pnr-unit-%:
	@top=$$(echo $* | sed 's/_p[0-9][0-9]*$$//'); port=$$(echo $* | sed -n 's/^.*_p\([0-9][0-9]*\)$$/\1/p'); \
	  dir=$(PNR_DIR)/$*; mkdir -p $$dir; start=$$(date +%s); \
	  echo "pnr: $* started in $$dir"; \
	  (cd $$dir && $(PNR_FLOW) WORK_HOME=$$dir TLS_UNIT=$$top TLS_PORT=$$port > $$dir/flow.log 2>&1) || \
	    { echo "pnr: $* failed, the end of $$dir/flow.log:"; tail -30 $$dir/flow.log; exit 1; }; \
	  echo "pnr: $* finished in $$(( ($$(date +%s) - start) / 60 )) min"

clean:
	rm -rf $(BUILD)
