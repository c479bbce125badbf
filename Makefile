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
# Every unit runs in the top-level regression, so every unit's share of the mutant table runs in CI
MUTANT_UNITS ?= tls_ingress tls_credit tls_order tls_xbar tls_cfg tls_msg tls_pm
CACHE      = $(abspath $(BUILD))/ccache

.PHONY: all lint test elab model unit regress cocotb mutants clean

all: lint elab test

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -Irtl -Irtl/lib \
	  +define+TLS_NUM_DSP=$(call dsp_of,$*) +define+TLS_MPS=$(call mps_of,$*) \
	  -f rtl/tls.f --top-module tls_switch
	$(SLANG) -q -D TLS_NUM_DSP=$(call dsp_of,$*) -D TLS_MPS=$(call mps_of,$*) \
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
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -Irtl/lib \
	  -f rtl/tls.f dv/unit/$*/tb_$*.sv --top-module tb_$* -Mdir $(BUILD)/unit/$* -j $(JOBS) -O2
	$(BUILD)/unit/$*/Vtb_$* +verilator+rand+reset+2 > $(BUILD)/unit/$*.log 2>&1 || \
	  (tail -20 $(BUILD)/unit/$*.log; exit 1)
	@grep -qx "TEST PASSED" $(BUILD)/unit/$*.log || (tail -20 $(BUILD)/unit/$*.log; exit 1)
	@echo "unit $*: TEST PASSED"

regress:
	$(PYTHON) scripts/regress.py --out $(BUILD)/regress --cache $(CACHE) --jobs $(JOBS)

cocotb:
	$(PYTHON) dv/cocotb/run.py --build-dir $(abspath $(BUILD))/cocotb

# MUTANTS, deliberate test bugs applied to copies of the tree
mutants:
	$(PYTHON) scripts/mutants.py run --units $(MUTANT_UNITS) --out $(abspath $(BUILD))/mutants \
	  --cache $(CACHE) --jobs $(JOBS)

# MODEL CHECKING, outside CI
model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

clean:
	rm -rf $(BUILD)
