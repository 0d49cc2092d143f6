ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
OUT ?= $(ROOT)/build/emit
SEED ?= 1

SOURCES := $(ROOT)/rtl/hrl_pkg.sv \
	$(ROOT)/rtl/hrl_clkgate.sv \
	$(ROOT)/rtl/hrl_emit_pkg.sv \
	$(ROOT)/rtl/hrl_ram_sp.sv \
	$(ROOT)/rtl/hrl_ram_fifo.sv \
	$(ROOT)/rtl/hrl_emit_fifo.sv \
	$(ROOT)/rtl/hrl_emit_div.sv \
	$(ROOT)/rtl/hrl_emit_stack.sv \
	$(ROOT)/rtl/hrl_emit_read.sv \
	$(ROOT)/rtl/hrl_emit_axis.sv \
	$(ROOT)/rtl/hrl_emit.sv \
	$(ROOT)/dv/checkers/hrl_emit_checker.sv \
	$(ROOT)/dv/checkers/hrl_emit_order_checker.sv \
	$(ROOT)/dv/checkers/hrl_ram_fifo_checker.sv \
	$(ROOT)/dv/tests/emit/hrl_emit_tb.sv

# the package names a struct field abort, which Verilator renames in C++
VERILATOR_FLAGS := --binary --timing --assert -O2 -j 2 --top-module hrl_emit_tb \
	--x-initial unique --x-assign unique -Wno-SYMRSVDWORD

CONFIGS := full_f small_s
FLAGS_full_f := -GBUILD=1\'b0
FLAGS_small_s := -GBUILD=1\'b1 +define+HRL_SMALL

.PHONY: run $(CONFIGS)

run: $(CONFIGS)

$(CONFIGS): %: $(OUT)/%/Vhrl_emit_tb
	@$< +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) > $(OUT)/$@/run.log 2>&1; status=$$?; \
		grep -E "^emit|PASS|FAIL|Error" $(OUT)/$@/run.log; \
		test $$status -eq 0 && grep -q "^PASS emit" $(OUT)/$@/run.log

$(OUT)/%/Vhrl_emit_tb: $(SOURCES)
	@mkdir -p $(OUT)
	@verilator $(VERILATOR_FLAGS) $(FLAGS_$*) -Mdir $(OUT)/$* $(SOURCES) > $(OUT)/$*.build.log 2>&1 \
		|| { tail -20 $(OUT)/$*.build.log; exit 1; }
