# Murphi models, checked with rumur outside continuous integration.

BUILD   ?= build
THREADS ?= 2
MODELS  := order_msg order_pipe l1_coord pme_ack

RUMUR_FLAGS_order_msg  := --deadlock-detection stuck
RUMUR_FLAGS_order_pipe := --deadlock-detection off
RUMUR_FLAGS_l1_coord   := --deadlock-detection off
RUMUR_FLAGS_pme_ack    := --deadlock-detection stuck

# Each switch of the PME_TO_Ack mechanism, cleared alone, must bring back
# the fault it closes, with this message.
PME_FAULTS := PENDING_ON_FORWARD PENDING_ON_DROP MARKER_WHEN_HELD \
  NOT_LIVE_WHILE_OWED NOT_LIVE_WHILE_DRAINING STALE_ONLY_WHERE_OWED
EXPECT_PENDING_ON_FORWARD      := invariant "no owes bit or pending flag left once everything has drained" failed
EXPECT_PENDING_ON_DROP         := PME_TO_Ack requested before a port that owed answered
EXPECT_MARKER_WHEN_HELD        := invariant "no owes bit or pending flag left once everything has drained" failed
EXPECT_NOT_LIVE_WHILE_OWED     := a reset that began before the copy was queued answered it
EXPECT_NOT_LIVE_WHILE_DRAINING := invariant "no owes bit or pending flag left once everything has drained" failed
EXPECT_STALE_ONLY_WHERE_OWED   := invariant "no owes bit or pending flag left once everything has drained" failed
FAULT_RUNS := $(addprefix pme_ack_without_,$(PME_FAULTS))

CC_FLAGS := -O2 -mcx16
CHECKERS := $(addprefix $(BUILD)/,$(MODELS))

.PHONY: all $(MODELS) $(FAULT_RUNS)

# Checkers are compiled two at a time and run one at a time on two threads,
# and the fault runs of pme_ack go two at a time on one thread each, so the
# whole run keeps to two cores.
all:
	$(MAKE) -j2 $(CHECKERS)
	$(MAKE) -j1 $(MODELS)
	$(MAKE) -j2 THREADS=1 $(FAULT_RUNS)

$(BUILD)/%: %.m Makefile
	mkdir -p $(BUILD)
	rumur --threads $(THREADS) $(RUMUR_FLAGS_$*) $*.m --output $@.c
	cc $(CC_FLAGS) -o $@ $@.c -lpthread

$(MODELS): %: $(BUILD)/%
	timeout 300 $(BUILD)/$* > $(BUILD)/$*.log || { tail -20 $(BUILD)/$*.log; exit 1; }
	grep -A6 '^Status' $(BUILD)/$*.log | grep -v '^$$'
	grep -q "No error found" $(BUILD)/$*.log

# The run must stop at the expected error, so its exit status is not used
$(FAULT_RUNS): pme_ack_without_%: pme_ack.m Makefile
	mkdir -p $(BUILD)
	sed 's/^  $*: true;/  $*: false;/' pme_ack.m > $(BUILD)/$@.m
	grep -q '^  $*: false;' $(BUILD)/$@.m
	rumur --threads $(THREADS) $(RUMUR_FLAGS_pme_ack) $(BUILD)/$@.m --output $(BUILD)/$@.c
	cc $(CC_FLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	timeout 300 $(BUILD)/$@ > $(BUILD)/$@.log || true
	grep -q '1 error(s) found' $(BUILD)/$@.log
	grep -qF '$(EXPECT_$*)' $(BUILD)/$@.log
	echo '$@: $(EXPECT_$*)'

