POWER_ROOT := $(BUILD_DIR)/power
POWER_BUILDS := F S
POWER_LOADS := low full
POWER_RUNS := $(foreach build,$(POWER_BUILDS),$(addprefix $(build)_,$(POWER_LOADS)))
POWER_SCOPE := hrl_power_top/tb/dut
POWER_JOBS ?= 4
POWER_MODEL_SOURCES := $(wildcard dv/model/*.py dv/tests/cases/*.py)
STA ?= sta

power_lower = $(shell echo $(1) | tr FS fs)
power_netlist = $(BUILD_DIR)/syn/$(1)/results/asap7/hrl_$(call power_lower,$(1))/base/1_2_yosys.v

.PHONY: power

power: $(foreach run,$(POWER_RUNS),$(POWER_ROOT)/summary_$(run).txt)
	@cat $^
	@echo "reports: $(foreach run,$(POWER_RUNS),$(POWER_ROOT)/report_$(run).txt)"

# the wrapper opens the dump at the first accepted input beat, after reset, INIT and register setup
$(POWER_ROOT)/hrl_power_top.sv:
	@mkdir -p $(@D)
	@printf '%s\n' \
	  'module hrl_power_top;' \
	  '  hrl_tb tb ();' \
	  '' \
	  '  initial begin : dump' \
	  '    string path;' \
	  '    if ($$value$$plusargs("saif=%s", path)) begin' \
	  '      @(posedge tb.clk iff (tb.s_axis_tvalid && tb.s_axis_tready));' \
	  '      $$dumpfile(path);' \
	  '      $$dumpvars(0, tb.dut);' \
	  '    end' \
	  '  end' \
	  'endmodule' > $@

# one simulation, stimulus and set of reports per build and load
define power_build_rules

.PRECIOUS: $(POWER_ROOT)/$(1)_%.saif $(POWER_ROOT)/cases/$(1)/power_%/stim.txt

# without --trace-underscore the SAIF leaves out nets whose names begin with an underscore
$(POWER_ROOT)/obj_$(1)/Vhrl_power: $(RTL_SOURCES) $(TB_SOURCES) $(POWER_ROOT)/hrl_power_top.sv
	@mkdir -p $$(@D)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps \
	  --x-initial unique --x-assign unique -Wno-SYMRSVDWORD \
	  --trace-saif --trace-underscore -j $(POWER_JOBS) \
	  --top-module hrl_power_top -o Vhrl_power -Mdir $$(@D) -f $(call filelist,$(1)) \
	  $(CHECKERS_$(1)) dv/tb/hrl_tb.sv $(POWER_ROOT)/hrl_power_top.sv > $$(@D)/build.log 2>&1 \
	  || { grep -A4 -E '%(Error|Warning)' $$(@D)/build.log | head -40; exit 1; }

$(POWER_ROOT)/cases/$(1)/power_%/stim.txt: $(POWER_MODEL_SOURCES)
	$(PYTHON) dv/model/hrl_mkcases.py --build $(1) --out $(POWER_ROOT)/cases/$(1) power_$$* > /dev/null

# the cases set their own input gap (90% or none) and never stall the output
$(POWER_ROOT)/$(1)_%.saif: $(POWER_ROOT)/obj_$(1)/Vhrl_power $(POWER_ROOT)/cases/$(1)/power_%/stim.txt
	timeout $(CASE_TIMEOUT) $(POWER_ROOT)/obj_$(1)/Vhrl_power +verilator+rand+reset+2 \
	  +verilator+seed+1 +case=$(POWER_ROOT)/cases/$(1)/power_$$* +seed=1 +saif=$$@ +no_tvalid_probe \
	  > $(POWER_ROOT)/sim_$(1)_$$*.log 2>&1
	@grep -q '^PASS ' $(POWER_ROOT)/sim_$(1)_$$*.log \
	  || { tail -5 $(POWER_ROOT)/sim_$(1)_$$*.log; rm -f $$@; exit 1; }

$(POWER_ROOT)/summary_$(1)_%.txt: $(POWER_ROOT)/$(1)_%.saif syn/power.tcl $(wildcard $(call power_netlist,$(1)))
	@[ -f $(call power_netlist,$(1)) ] || { echo "no $(1) netlist, run make -C syn synth-$(1) \
	  SYN_ROOT=$(abspath $(BUILD_DIR))/syn NUM_CORES=4"; exit 1; }
	cd $(BUILD_DIR)/syn/$(1) && \
	  libs="$$$$(env TMPDIR=/tmp make --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config_$(call power_lower,$(1)).mk) \
	    WORK_HOME=$(abspath $(BUILD_DIR)/syn/$(1)) \
	    -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" && \
	  HRL_LOAD=$(1)_$$* HRL_OUT=$(abspath $(POWER_ROOT)) HRL_SAIF=$$(abspath $$<) \
	  HRL_SCOPE=$(POWER_SCOPE) HRL_LIBS="$$$$libs" HRL_NETLIST=$(abspath $(call power_netlist,$(1))) \
	  HRL_SDC=$(abspath syn/constraint_$(call power_lower,$(1)).sdc) \
	  $(STA) -no_init -no_splash -exit $(abspath syn/power.tcl) \
	  > $(abspath $(POWER_ROOT))/sta_$(1)_$$*.log 2>&1

endef

$(foreach build,$(POWER_BUILDS),$(eval $(call power_build_rules,$(build))))
