# Murphi models, checked with rumur outside continuous integration.

BUILD  ?= build
MODELS := order_msg order_pipe l1_coord
RUMUR_FLAGS_order_msg  :=
RUMUR_FLAGS_order_pipe := --deadlock-detection off
RUMUR_FLAGS_l1_coord   := --deadlock-detection off --threads 2

.PHONY: all $(MODELS)

all: $(MODELS)

$(MODELS): %:
	mkdir -p $(BUILD)
	rumur $(RUMUR_FLAGS_$*) $*.m --output $(BUILD)/$*.c
	cc -O2 -mcx16 -o $(BUILD)/$* $(BUILD)/$*.c -lpthread
	timeout 300 $(BUILD)/$* | tee $(BUILD)/$*.log | tail -5
	grep -q "No error found" $(BUILD)/$*.log
