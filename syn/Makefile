SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

HRL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
SYN_DIR := $(HRL_ROOT)/syn
SYN_ROOT := $(HRL_ROOT)/build/syn

BUILDS := F S
NUM_CORES ?= 4
STA ?= sta

lower = $(shell echo $(1) | tr FS fs)

# yosys abc can hang with a long TMPDIR
flow = env TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_DIR)/config_$(call lower,$(1)).mk \
	WORK_HOME=$(SYN_ROOT)/$(1) NUM_CORES=$(NUM_CORES)

results = $(SYN_ROOT)/$(1)/results/asap7/hrl_$(call lower,$(1))/base

.PHONY: synth $(addprefix synth-,$(BUILDS)) $(addprefix sta-,$(BUILDS)) clean

synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYN_ROOT)/$*
	cd $(SYN_ROOT)/$* && $(call flow,$*) clean_synth > /dev/null
	cd $(SYN_ROOT)/$* && start=$$(date +%s) && \
	  $(call flow,$*) synth > $(SYN_ROOT)/$*/flow.log 2>&1 && \
	  echo $$(( $$(date +%s) - start )) > $(SYN_ROOT)/$*/synth_seconds.txt
	$(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile sta-$*

# slow corner timing of the synthesized netlist
$(addprefix sta-,$(BUILDS)): sta-%:
	cd $(SYN_ROOT)/$* && \
	  HRL_BUILD=$* \
	  HRL_LIBS="$$($(call flow,$*) -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	  HRL_NETLIST=$(call results,$*)/1_2_yosys.v \
	  HRL_SDC=$(SYN_DIR)/constraint_$(call lower,$*).sdc \
	  HRL_SECONDS=$$(cat $(SYN_ROOT)/$*/synth_seconds.txt) \
	  HRL_OUT=$(SYN_ROOT)/$* \
	  $(STA) -no_init -no_splash -exit $(SYN_DIR)/hrl_sta.tcl > $(SYN_ROOT)/$*/sta.log 2>&1
	cat $(SYN_ROOT)/$*/summary.txt

clean:
	rm -rf $(SYN_ROOT)/F $(SYN_ROOT)/S
