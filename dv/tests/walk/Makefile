ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
OUT ?= $(ROOT)/build/walk
SEED ?= 1

SOURCES := $(ROOT)/rtl/hrl_pkg.sv \
	$(ROOT)/rtl/hrl_walk.sv \
	$(ROOT)/dv/checkers/hrl_walk_checker.sv \
	$(ROOT)/dv/tests/walk/hrl_walk_tb.sv

# the package names a struct field abort, which Verilator renames in C++
VERILATOR_FLAGS := --binary --timing --assert -O2 -j 2 --top-module hrl_walk_tb \
	--x-initial unique --x-assign unique -Wno-SYMRSVDWORD

CONFIGS := full_f small_s
FLAGS_full_f := -GBUILD=1\'b0
FLAGS_small_s := -GBUILD=1\'b1 +define+HRL_SMALL

.PHONY: run $(CONFIGS)

run: $(CONFIGS)

$(CONFIGS): %: $(OUT)/%/Vhrl_walk_tb
	@$< +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) > $(OUT)/$@/run.log 2>&1; status=$$?; \
		grep -E "^walk|PASS|FAIL|Error" $(OUT)/$@/run.log; \
		test $$status -eq 0 && grep -q "^PASS walk" $(OUT)/$@/run.log

$(OUT)/%/Vhrl_walk_tb: $(SOURCES)
	@mkdir -p $(OUT)
	@verilator $(VERILATOR_FLAGS) $(FLAGS_$*) -Mdir $(OUT)/$* $(SOURCES) > $(OUT)/$*.build.log 2>&1 \
		|| { tail -20 $(OUT)/$*.build.log; exit 1; }
