# synthesis and pre-placement timing on asap7 with the openroad flow in FLOW_HOME

# The large units are synthesized in their own flow runs and the top level with
# them as black boxes, because one run over the whole design needs more memory
# than a shared machine can give. Timing links all netlists into one design.
SYN_TOP ?= ct_switch
SYN_UNITS ?= ct_rx_port ct_classify ct_psfp ct_decide ct_buffer ct_queue_mgr ct_tx_port \
  ct_cfg ct_stats ct_gcl_tables ct_tbl_route
SYN_WORK ?= $(abspath $(BUILD))/synth
SYN_CORES ?= 1
# flow runs at a time (the lookup unit's synthesis alone needs several GB)
SYN_JOBS ?= 2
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

# negative setup or hold slack, or a missing figure, fails the target
synth:
	$(MAKE) -j$(SYN_JOBS) $(addprefix synth-unit-,$(SYN_UNITS)) synth-top
	mkdir -p $(SYN_REPORTS)
	CT_SYN_LIBS="$(syn_libs)" CT_SYN_TOP=$(SYN_TOP) CT_SYN_SDC=$(CURDIR)/syn/constraint.sdc \
	  CT_SYN_NETLISTS="$(SYN_TOP_NETLIST) $(foreach u,$(SYN_UNITS),$(call syn_netlist,$(u)))" \
	  CT_SYN_REPORTS=$(SYN_REPORTS) /usr/bin/time -v sta -no_init -no_splash -exit \
	  syn/sta_pre.tcl > $(SYN_REPORTS)/sta_pre.log 2>&1 || (tail -30 $(SYN_REPORTS)/sta_pre.log; false)
	! grep "Creating black box" $(SYN_REPORTS)/sta_pre.log
	cat $(SYN_REPORTS)/sta_pre_summary.txt $(SYN_REPORTS)/sta_pre_units.txt
	awk '/^worst slack (max|min) / { seen++; if ($$4 !~ /^-?[0-9.]+$$/ || $$4 < 0) bad = 1 } \
	  END { exit (seen != 2 || bad) }' $(SYN_REPORTS)/sta_pre_summary.txt

synth-clean:
	rm -rf $(SYN_WORK)

# layout with the openroad flow, one run per unit or, for the units above about 60,000 cells, one run
# per large submodule and one for the rest of the unit with those submodules placed as macros

# Run and expected cells, from the whole-design synthesis of make synth on the present tree
# (cells of the instance, which for a part placed elsewhere is also its run)
#   ct_rst_sync        3
#   ct_time            509
#   ct_tbl_route       7,208
#   ct_buffer          10,173 and 30 RAM macros
#   ct_gcl_tables      53,160 and 16 RAM macros
#   ct_stats           51,262
#   ct_rx_port         48,146 (one of eight)
#   ct_queue_mgr       52,254 and 24 RAM macros
#   ct_cfg_port_regs   about 6,300 (one of eight, in ct_cfg)
#   ct_rcvy            44,438 (in ct_decide)
#   ct_meter           36,352 (in ct_psfp)
#   ct_stream_gate_engine  28,608 (in ct_psfp)
#   ct_gcl_engine      about 52,000 (in ct_tx_port)
#   ct_scheduler       about 29,000 (in ct_tx_port)
#   ct_tx_ctx          about 17,700 (two in ct_tx_port)
#   ct_sid_table       88,461 (in ct_classify)
#   ct_fdb             27,656 (in ct_classify)
#   ct_cfg             91,662 with its register blocks
#   ct_decide          64,042 with ct_rcvy
#   ct_psfp            106,635 with ct_meter and ct_stream_gate_engine
#   ct_tx_port         131,359 with its parts
#   ct_classify        150,568 with ct_sid_table and ct_fdb
# The receive and transmit ports are laid out once with PORT = 0, because the port number only sets
# a constant, and the two egress contexts of a transmit port share one layout.

# The pins are placed two tracks apart on M4 and M5, about ten to a micron of die edge, so a unit
# with many pins and little logic gets a lower utilization to widen its die. The table command
# router has 4,817 pins and the configuration unit 7,053.
PNR_FLOW_ARGS_ct_tbl_route = CORE_UTILIZATION=5
PNR_FLOW_ARGS_ct_cfg = CORE_UTILIZATION=10

# The 30 RAM macros of the buffer and the 24 of the queue manager, with their 10 um halos, need
# more room than 40% utilization leaves them.
PNR_FLOW_ARGS_ct_buffer = CORE_UTILIZATION=30
PNR_FLOW_ARGS_ct_queue_mgr = CORE_UTILIZATION=30

PNR_BLOCKS_ct_cfg = ct_cfg_port_regs
PNR_BLOCKS_ct_decide = ct_rcvy
PNR_BLOCKS_ct_psfp = ct_meter ct_stream_gate_engine
PNR_BLOCKS_ct_tx_port = ct_gcl_engine ct_scheduler ct_tx_ctx
PNR_BLOCKS_ct_classify = ct_sid_table ct_fdb
PNR_SPLIT = ct_cfg ct_decide ct_psfp ct_tx_port ct_classify
PNR_PARTS = $(foreach u,$(PNR_SPLIT),$(PNR_BLOCKS_$(u)))
PNR_RUNS ?= ct_rst_sync ct_time ct_tbl_route ct_gcl_tables ct_buffer ct_stats ct_rx_port \
  ct_queue_mgr $(PNR_PARTS) $(PNR_SPLIT)

PNR_WORK ?= $(abspath $(BUILD))/pnr
# two runs at a time share the machine's cores
PNR_JOBS ?= 2
PNR_CORES ?= $(shell echo $$(( $(JOBS) / $(PNR_JOBS) > 1 ? $(JOBS) / $(PNR_JOBS) : 1 )))
# The flow runs serially and stops at its first error, whatever make pnr was given, because with
# jobs from make pnr it asks for a floorplan file before the step that writes it.
pnr_flow = $(MAKE) --no-print-directory --stop -j1 -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(PNR_CORES) WORK_HOME=$(PNR_WORK)/$(1) \
  DESIGN_NAME=$(1) CT_BLOCKS="$(PNR_BLOCKS_$(1))" CT_BLOCK_HOME=$(PNR_WORK) \
  CT_PART=$(if $(filter $(1),$(PNR_PARTS)),1,0) $(PNR_FLOW_ARGS_$(1))
pnr_results = $(PNR_WORK)/$(1)/results/asap7/$(1)/base

.PHONY: pnr pnr-report pnr-clean $(addprefix pnr-,$(PNR_RUNS)) $(addprefix pnr-synth-,$(PNR_RUNS))

# every run goes on past the failure of another, and the report fails the target for any run
# that failed or missed
pnr:
	-$(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_RUNS))
	python3 syn/pnr_report.py $(PNR_WORK) $(PNR_RUNS)

pnr-report:
	python3 syn/pnr_report.py $(PNR_WORK) $(PNR_RUNS)

# A part is finished with its abstract (LEF and a timing model per corner) for the run that places
# it. Parameter lists on black-box instances are dropped before the flow reads the netlist back.
$(foreach u,$(PNR_SPLIT),$(eval pnr-$(u): $(addprefix pnr-,$(PNR_BLOCKS_$(u)))))

# synthesis of one run alone, also for a netlist check of that unit with its parts
$(addprefix pnr-synth-,$(PNR_RUNS)): export TMPDIR = /tmp
$(addprefix pnr-synth-,$(PNR_RUNS)): pnr-synth-%:
	mkdir -p $(PNR_WORK)/$*
	$(call pnr_flow,$*) $(call pnr_results,$*)/1_2_yosys.v
	$(if $(PNR_BLOCKS_$*),python3 syn/strip_params.py $(call pnr_results,$*)/1_2_yosys.v \
	  $(call pnr_results,$*)/1_2_yosys.v)

$(addprefix pnr-,$(PNR_RUNS)): export TMPDIR = /tmp
$(addprefix pnr-,$(PNR_RUNS)): pnr-%: pnr-synth-%
	rm -f $(PNR_WORK)/$*/reports/asap7/$*/base/6_corners.rpt
	/usr/bin/time -v $(call pnr_flow,$*) finish $(if $(filter $*,$(PNR_PARTS)),generate_abstract) \
	  > $(PNR_WORK)/$*/flow.log 2>&1 || (tail -40 $(PNR_WORK)/$*/flow.log; false)
	$(call pnr_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners \
	  > /dev/null
	python3 syn/pnr_report.py $(PNR_WORK) $*

pnr-clean:
	rm -rf $(PNR_WORK)

# netlist simulation, outside per-landing CI, on the netlists of make synth linked together (one
# flow run over the whole design does not fit in memory); NETLIST_TOP and NETLIST_FILES select a
# single unit instead
NETLIST_TOP ?= $(SYN_TOP)
NETLIST_FILES ?= $(SYN_TOP_NETLIST) $(foreach u,$(SYN_UNITS),$(call syn_netlist,$(u)))
NETLIST_WORK ?= $(abspath $(BUILD))/netlist/$(NETLIST_TOP)
NETLIST_TEST ?= unicast
NETLIST_SEED ?= 1
NETLIST_X_OUTPUTS ?= ready_o|rx_tready_o|tx_[ep]_tvalid_o|hold_o|prdata_o|pready_o|pslverr_o|irq_o
NETLIST_MODELS = $(CURDIR)/dv/netlist/ct_fakeram_models.v
ASAP7_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_CELLS)/*RVT*.v) $(ASAP7_CELLS)/empty.v
netlist_libs = $(foreach lib,$(syn_libs),$(if $(findstring fakeram,$(lib)),,$(lib)))

.PHONY: netlist-link netlist-x netlist-test

netlist-link:
	@for file in $(NETLIST_FILES); do \
	  [ -f $$file ] || { echo "missing $$file, run make synth first"; exit 1; }; done
	mkdir -p $(NETLIST_WORK)
	python3 dv/netlist/link.py $(NETLIST_WORK)/linked.v $(NETLIST_FILES)

# Icarus keeps X, so every flop starts unknown. The run without reset must fail, or the check
# could not see an unknown output.
netlist-x: netlist-link
	python3 dv/netlist/x_tb.py $(NETLIST_TOP) '$(NETLIST_X_OUTPUTS)' $(NETLIST_WORK)/x_tb.v \
	  $(NETLIST_WORK)/linked.v
	iverilog -g2012 -s ct_netlist_x_tb -o $(NETLIST_WORK)/x.vvp $(NETLIST_WORK)/x_tb.v \
	  $(NETLIST_WORK)/linked.v $(ASAP7_CELL_MODELS) $(NETLIST_MODELS) \
	  > $(NETLIST_WORK)/x_compile.log 2>&1 || (grep -v sorry $(NETLIST_WORK)/x_compile.log; false)
	vvp -n $(NETLIST_WORK)/x.vvp +skip_reset +run_cycles=8 > $(NETLIST_WORK)/x_no_reset.log
	grep -q "^FAIL netlist_x" $(NETLIST_WORK)/x_no_reset.log
	vvp -n $(NETLIST_WORK)/x.vvp > $(NETLIST_WORK)/x.log
	tail -n 20 $(NETLIST_WORK)/x.log
	grep -q "^PASS netlist_x" $(NETLIST_WORK)/x.log

# Verilator has no X, so the flops start at random values and the test shows whether reset
# clears every one that matters.
netlist-test: export TMPDIR = /tmp
netlist-test: netlist-link
	CT_NETLIST_LIBS="$(netlist_libs)" CT_NETLIST_MODELS=$(NETLIST_MODELS) \
	  CT_NETLIST_IN=$(NETLIST_WORK)/linked.v CT_NETLIST_TOP=$(NETLIST_TOP) \
	  CT_NETLIST_OUT=$(NETLIST_WORK)/flat.v yosys -q -l $(NETLIST_WORK)/flatten.log \
	  -c dv/netlist/flatten.tcl
	python3 dv/netlist/probes.py $(NETLIST_WORK)/flat.v $(NETLIST_TOP) dv/tb/*.sv dv/tb/*.svh
	printf '%s\n' $(CURDIR)/rtl/ct_pkg.sv $(NETLIST_WORK)/flat.v $(NETLIST_MODELS) \
	  > $(NETLIST_WORK)/netlist.f
	bash dv/tb/run.sh $(NETLIST_WORK)/top --compile $(NETLIST_WORK)/netlist.f
	bash dv/tb/run.sh $(NETLIST_WORK)/top $(NETLIST_TEST) $(NETLIST_SEED) +verilator+rand+reset+2
