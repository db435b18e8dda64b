SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

include units.mk
UNITS ?= $(BLOCK_UNITS)
NUM_CORES ?= 4

# layout, every unit of the block
# crs_chase and crs_hdr_dec are laid out flat at reduced lane and context
# counts, and crs_hdr_ctx is laid out on its own as well, nearer full size.
PNR_UNITS ?= $(BLOCK_UNITS) crs_hdr_ctx
PNR_CORES ?= 3
PNR_ROUTE_CORES ?= 2
PNR_TOPS = $(sort $(PNR_UNITS) $(BLOCK_UNITS) $(LEAF_UNITS))
WORK_HOME ?= $(abspath $(CURDIR)/../build/syn)
GATES_BUILD ?= reduced
GATES_NETLIST ?= $(abspath $(CURDIR)/../build/gates/crs_rsfec_top_$(GATES_BUILD).v)

# flow variant of a top, as config.mk names it
VARIANT = $(if $(filter small reduced,$(BUILD)),_$(BUILD))

# The small and reduced builds only feed the gate-level netlist, so their timing run is
# skipped unless TIMING=1 is given. The timing of one header context alone
# took longer than its synthesis.
TIMING ?= $(if $(VARIANT),0,1)

ifeq ($(strip $(FLOW_HOME)),)
$(error FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts)
endif

# The flow builds 1_2_yosys.v and 1_2_yosys.sdc in one rule, so a parallel
# make would run synthesis twice for a unit. Units run side by side with -j,
# each flow run is kept serial.
ORFS = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK_HOME) NUM_CORES=$(NUM_CORES) BUILD=$(BUILD)

# Yosys's abc can hang on a long TMPDIR, so the system default is used.
unexport TMPDIR

.PHONY: synth units block link summary unit-crs_rsfec_top pnr pnr-summary gates-synth gates-join clean \
  $(addprefix unit-,$(UNITS) $(BLOCK_UNITS) $(LEAF_UNITS)) $(addprefix pnr-,$(PNR_TOPS)) \
  $(addprefix pnr-recheck-,$(PNR_TOPS))

synth: block

# chosen units alone
units: $(addprefix unit-,$(UNITS))
	@$(MAKE) --no-print-directory summary

# whole block, from the unit netlists and the glue of the top
block: $(addprefix unit-,$(BLOCK_UNITS))
	@$(MAKE) --no-print-directory unit-crs_rsfec_top
	@$(MAKE) --no-print-directory summary UNITS="$(LEAF_UNITS) $(BLOCK_UNITS) crs_rsfec_top"

# glue and block timing over the unit netlists already in WORK_HOME
link: unit-crs_rsfec_top

# A unit with black boxes stops at its netlist, because the flow's own timing
# step can't link it, and the timing run links the netlists of its black boxes.
# With LAYOUT=1 a unit is mapped flat with its leaves, as its layout maps it.
LINKED = $(if $(filter 1,$(LAYOUT)),,crs_rsfec_top $(foreach unit,$(BLOCK_UNITS),$(if $(LEAVES_$(unit)),$(unit))))
RESULTS = $(WORK_HOME)/results/asap7/crs_rsfec
ifneq ($(LAYOUT),1)
$(foreach unit,$(BLOCK_UNITS),$(eval unit-$(unit): $(addprefix unit-,$(LEAVES_$(unit)))))
endif

# one unit
$(sort $(addprefix unit-,$(UNITS) $(BLOCK_UNITS) $(LEAF_UNITS) crs_rsfec_top)): unit-%:
	@mkdir -p $(WORK_HOME)
	@echo "synth $*$(VARIANT)"
	@rm -f $(addprefix $(WORK_HOME)/reports/asap7/crs_rsfec/$*$(VARIANT)/,synth_summary.txt block_stat.txt)
	@$(ORFS) DESIGN_NAME=$* clean_synth > $(WORK_HOME)/$*$(VARIANT).log 2>&1
	@( $(ORFS) DESIGN_NAME=$* $(if $(filter $*,$(LINKED)),$(RESULTS)/$*$(VARIANT)/1_2_yosys.v,synth) \
	   $(if $(filter 1,$(TIMING)),&& $(ORFS) DESIGN_NAME=$* run RUN_LOG_NAME_STEM=1_3_sta \
	     RUN_SCRIPT=$(CURDIR)/$(if $(filter $*,$(LINKED)),link_sta.tcl,sta.tcl)) ) \
	   >> $(WORK_HOME)/$*$(VARIANT).log 2>&1 || echo "synth $*$(VARIANT) failed, see $(WORK_HOME)/$*$(VARIANT).log"

# results table
summary:
	@./summary.sh $(WORK_HOME) $(addsuffix $(VARIANT),$(UNITS)) | tee $(WORK_HOME)/summary$(VARIANT).txt

# layout
# Units are laid out one after another even under -j, because a routed unit
# holds several GB.
PNR = $(ORFS) LAYOUT=1 NUM_CORES=$(PNR_CORES) PNR_ROUTE_CORES=$(PNR_ROUTE_CORES)

pnr:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit; done
	@$(MAKE) --no-print-directory pnr-summary

$(addprefix pnr-,$(PNR_TOPS)): pnr-%:
	@mkdir -p $(WORK_HOME)
	@echo "pnr $*"
	@$(PNR) DESIGN_NAME=$* clean_all > $(WORK_HOME)/$*_pnr.log 2>&1
	@rm -f $(WORK_HOME)/reports/asap7/crs_rsfec/$*_pnr/pnr_summary.txt
	@( $(PNR) DESIGN_NAME=$* finish && \
	   $(PNR) DESIGN_NAME=$* run RUN_SCRIPT=$(CURDIR)/pnr_sta.tcl RUN_LOG_NAME_STEM=6_pnr_sta ) \
	   >> $(WORK_HOME)/$*_pnr.log 2>&1 || echo "pnr $* failed, see $(WORK_HOME)/$*_pnr.log"

pnr-summary:
	@./pnr_summary.sh $(WORK_HOME) $(PNR_UNITS) | tee $(WORK_HOME)/pnr_summary.txt

# sign-off timing of a finished layout again, under the current constraints
$(addprefix pnr-recheck-,$(PNR_TOPS)): pnr-recheck-%:
	@echo "pnr recheck $*"
	@rm -f $(WORK_HOME)/reports/asap7/crs_rsfec/$*_pnr/pnr_recheck_summary.txt
	@$(PNR) DESIGN_NAME=$* PNR_RECHECK=1 run RUN_SCRIPT=$(CURDIR)/pnr_sta.tcl RUN_LOG_NAME_STEM=pnr_recheck \
	   > $(WORK_HOME)/$*_pnr_recheck.log 2>&1 || echo "pnr recheck $* failed, see $(WORK_HOME)/$*_pnr_recheck.log"
	@./pnr_summary.sh --recheck $(WORK_HOME) $*

# reduced build of the whole block for the gate-level checks
# The block is built bottom up as for timing, and the glue and every unit
# netlist are then joined into one file for simulation.
GATES_PARTS = $(foreach top,crs_rsfec_top $(BLOCK_UNITS) $(LEAF_UNITS),$(RESULTS)/$(top)_$(GATES_BUILD)/1_2_yosys.v)

gates-synth:
	@$(MAKE) --no-print-directory BUILD=$(GATES_BUILD) $(addprefix unit-,$(BLOCK_UNITS))
	@$(MAKE) --no-print-directory BUILD=$(GATES_BUILD) unit-crs_rsfec_top
	@$(MAKE) --no-print-directory gates-join

gates-join:
	@mkdir -p $(dir $(GATES_NETLIST))
	@python3 gates_join.py --config config.mk --prefix $(shell echo $(GATES_BUILD) | tr a-z A-Z)_PARAMS \
	  --output $(GATES_NETLIST) $(GATES_PARTS)

clean:
	rm -rf $(WORK_HOME)
