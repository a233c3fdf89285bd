# synthesis and pre-placement timing on asap7 with the openroad flow in FLOW_HOME

# The large units are synthesized in their own flow runs and the top level with
# them as black boxes, because one run over the whole design needs more memory
# than a shared machine can give. Timing links all netlists into one design.
SYN_TOP ?= ct_switch
SYN_UNITS ?= ct_rx_port ct_classify ct_psfp ct_decide ct_buffer ct_queue_mgr ct_tx_port \
  ct_cfg ct_stats ct_gcl_tables ct_tbl_route
SYN_WORK ?= $(abspath $(BUILD))/synth
SYN_CORES ?= 1
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(SYN_CORES)
syn_netlist = $(SYN_WORK)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
SYN_TOP_NETLIST = $(SYN_WORK)/$(SYN_TOP)/results/asap7/$(SYN_TOP)/base/1_2_top.v
SYN_REPORTS = $(SYN_WORK)/$(SYN_TOP)/reports/asap7/$(SYN_TOP)/base

.PHONY: synth synth-top synth-clean $(addprefix synth-unit-,$(SYN_UNITS))

$(addprefix synth-unit-,$(SYN_UNITS)): synth-unit-%:
	$(SYN_FLOW) WORK_HOME=$(SYN_WORK)/$* DESIGN_NAME=$* $(call syn_netlist,$*)

synth-top:
	$(SYN_FLOW) WORK_HOME=$(SYN_WORK)/$(SYN_TOP) DESIGN_NAME=$(SYN_TOP) \
	  SYNTH_HIERARCHICAL=0 SYNTH_BLACKBOXES="$(SYN_UNITS)" $(call syn_netlist,$(SYN_TOP))
	python3 syn/strip_params.py $(call syn_netlist,$(SYN_TOP)) $(SYN_TOP_NETLIST)

# slow-corner libraries as the flow lists them
syn_libs = $(shell $(SYN_FLOW) -s WORK_HOME=$(SYN_WORK)/$(SYN_TOP) DESIGN_NAME=$(SYN_TOP) \
  print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')

synth: $(addprefix synth-unit-,$(SYN_UNITS)) synth-top
	mkdir -p $(SYN_REPORTS)
	CT_SYN_LIBS="$(syn_libs)" CT_SYN_TOP=$(SYN_TOP) CT_SYN_SDC=$(CURDIR)/syn/constraint.sdc \
	  CT_SYN_NETLISTS="$(SYN_TOP_NETLIST) $(foreach u,$(SYN_UNITS),$(call syn_netlist,$(u)))" \
	  CT_SYN_REPORTS=$(SYN_REPORTS) /usr/bin/time -v sta -no_init -no_splash -exit \
	  syn/sta_pre.tcl > $(SYN_REPORTS)/sta_pre.log 2>&1 || (tail -30 $(SYN_REPORTS)/sta_pre.log; false)
	! grep "Creating black box" $(SYN_REPORTS)/sta_pre.log
	cat $(SYN_REPORTS)/sta_pre_summary.txt $(SYN_REPORTS)/sta_pre_units.txt

synth-clean:
	rm -rf $(SYN_WORK)
