# synthesis and pre-placement timing on asap7 with the openroad flow in FLOW_HOME
SYN_TOP ?= ct_switch
SYN_WORK ?= $(abspath $(BUILD))/synth
SYN_CORES ?= 4
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) \
  DESIGN_NAME=$(SYN_TOP) NUM_CORES=$(SYN_CORES)

.PHONY: synth synth-clean

synth:
	$(SYN_FLOW) synth
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta_pre.tcl RUN_LOG_NAME_STEM=1_3_sta_pre
	cat $(SYN_WORK)/reports/asap7/$(SYN_TOP)/base/sta_pre_summary.txt \
	  $(SYN_WORK)/reports/asap7/$(SYN_TOP)/base/sta_pre_units.txt

synth-clean:
	rm -rf $(SYN_WORK)
