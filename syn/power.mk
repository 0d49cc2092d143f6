POWER_ROOT := $(BUILD_DIR)/power
POWER_LOADS := low full
POWER_SCOPE := hrl_power_top/tb/dut
POWER_JOBS ?= 4
POWER_NETLIST := $(BUILD_DIR)/syn/F/results/asap7/hrl_f/base/1_2_yosys.v
STA ?= sta

.PHONY: power
.PRECIOUS: $(POWER_ROOT)/%.saif $(POWER_ROOT)/cases/F/power_%/stim.txt

power: $(foreach load,$(POWER_LOADS),$(POWER_ROOT)/summary_$(load).txt)
	@cat $^
	@echo "reports: $(foreach load,$(POWER_LOADS),$(POWER_ROOT)/report_$(load).txt)"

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

# without --trace-underscore the SAIF leaves out nets whose names begin with an underscore
$(POWER_ROOT)/obj/Vhrl_power: $(RTL_SOURCES) $(TB_SOURCES) $(POWER_ROOT)/hrl_power_top.sv
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps \
	  --x-initial unique --x-assign unique -Wno-SYMRSVDWORD \
	  --trace-saif --trace-underscore -j $(POWER_JOBS) \
	  --top-module hrl_power_top -o Vhrl_power -Mdir $(@D) -f $(call filelist,F) \
	  $(CHECKERS_F) dv/tb/hrl_tb.sv $(POWER_ROOT)/hrl_power_top.sv > $(@D)/build.log 2>&1 \
	  || { grep -A4 -E '%(Error|Warning)' $(@D)/build.log | head -40; exit 1; }

$(POWER_ROOT)/cases/F/power_%/stim.txt: $(MODEL_SOURCES)
	$(PYTHON) dv/model/hrl_mkcases.py --build F --out $(POWER_ROOT)/cases/F power_$* > /dev/null

# the cases set their own input gap (90% or none) and never stall the output
$(POWER_ROOT)/%.saif: $(POWER_ROOT)/obj/Vhrl_power $(POWER_ROOT)/cases/F/power_%/stim.txt
	timeout $(CASE_TIMEOUT) $(POWER_ROOT)/obj/Vhrl_power +verilator+rand+reset+2 +verilator+seed+1 \
	  +case=$(POWER_ROOT)/cases/F/power_$* +seed=1 +saif=$@ > $(POWER_ROOT)/sim_$*.log 2>&1
	@grep -q '^PASS ' $(POWER_ROOT)/sim_$*.log || { tail -5 $(POWER_ROOT)/sim_$*.log; rm -f $@; exit 1; }

$(POWER_ROOT)/summary_%.txt: $(POWER_ROOT)/%.saif syn/power.tcl $(wildcard $(POWER_NETLIST))
	@[ -f $(POWER_NETLIST) ] || { echo "no F netlist, run make -C syn synth-F NUM_CORES=4"; exit 1; }
	cd $(BUILD_DIR)/syn/F && \
	  libs="$$(env TMPDIR=/tmp make --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config_f.mk) WORK_HOME=$(abspath $(BUILD_DIR)/syn/F) \
	    -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" && \
	  HRL_LOAD=$* HRL_OUT=$(abspath $(POWER_ROOT)) HRL_SAIF=$(abspath $<) HRL_SCOPE=$(POWER_SCOPE) \
	  HRL_LIBS="$$libs" HRL_NETLIST=$(abspath $(POWER_NETLIST)) \
	  HRL_SDC=$(abspath syn/constraint_f.sdc) \
	  $(STA) -no_init -no_splash -exit $(abspath syn/power.tcl) > $(abspath $(POWER_ROOT))/sta_$*.log 2>&1
