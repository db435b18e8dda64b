SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

PYTHON ?= $(if $(wildcard build/venv/bin/python),build/venv/bin/python,python3)
JOBS ?= $(shell nproc)

RTL_F := rtl/crs_rsfec.f
CHK_F := rtl/crs_rsfec_chk.f
TOP := crs_rsfec_top

LARGE_PARAMS := GF_M=10 BEAT_SYMS=48 N_MAX=1023 ETA_MAX=5 GF_POLY=1033 FCR=1 RESET_N=544 RESET_K=514
SMALL_PARAMS := GF_M=8 BEAT_SYMS=16 N_MAX=255 ETA_MAX=4 GF_POLY=285 FCR=1 RESET_N=255 RESET_K=223
# the gate-level build, as syn/config.mk gives it
REDUCED_PARAMS := GF_M=8 BEAT_SYMS=4 N_MAX=63 ETA_MAX=1 GF_POLY=285 FCR=1 RESET_N=63 RESET_K=55 \
  CHASE_LANES=1 HDR_CONTEXTS=1 HDR_ROWS=24 HDR_BITS=64 T_LIMIT=4 ILV_LIMIT=1 CHIEN_REPLAY=80 CHIEN_TAGS=8 \
  CHIEN_PICKS=1 CHASE_QUEUE_DEPTH=16 CHASE_CONTEXTS=4

LINT_STEPS := $(foreach tool,verilator slang,$(foreach build,large small reduced,lint-$(tool)-$(build)))
# the lint and elab steps of every build, longest first
STATIC_STEPS := elab-large lint-verilator-large elab-small lint-verilator-small elab-reduced lint-slang-large \
  lint-slang-small lint-verilator-reduced lint-slang-reduced

.PHONY: all lint lint-large lint-small lint-reduced $(LINT_STEPS) test coverage formal elab elab-large elab-small \
  elab-reduced lint-elab \
  header-target mutants mutant-proofs synth pnr \
  gates gates-netlist gates-reset gates-test venv clean

all: lint elab test

venv:
	python3 -m venv build/venv
	build/venv/bin/pip install --quiet --disable-pip-version-check -r dv/requirements.txt

lint:
	$(MAKE) --no-print-directory -j $(JOBS) $(LINT_STEPS)

lint-large lint-small lint-reduced: lint-%: lint-verilator-% lint-slang-%

# -fno-dfg saves about a quarter of the lint time. The data-flow optimizer only simplifies
# logic, and without it no loop is broken, so a warning can appear but none can vanish.
$(filter lint-verilator-%,$(LINT_STEPS)): lint-verilator-%:
	verilator --lint-only -Wall -fno-dfg --top-module $(TOP) rtl/lint/verilator.vlt -f $(RTL_F) \
	  $(addprefix -G,$($(shell echo $* | tr a-z A-Z)_PARAMS))

$(filter lint-slang-%,$(LINT_STEPS)): lint-slang-%:
	slang --quiet --top $(TOP) -f $(RTL_F) \
	  $(addprefix -G,$($(shell echo $* | tr a-z A-Z)_PARAMS))

elab:
	$(MAKE) --no-print-directory -j $(JOBS) elab-large elab-small elab-reduced

lint-elab:
	$(MAKE) --no-print-directory -j $(JOBS) $(STATIC_STEPS)

# read_slang hands over a flat netlist, and check runs before any clean-up, so that
# logic without a load is checked as well
elab-large elab-small elab-reduced: elab-%:
	mkdir -p build/elab
	yosys -q -l build/elab/$*.log -p "read_slang --top $(TOP) -f $(RTL_F) \
	  $(addprefix -G,$($(shell echo $* | tr a-z A-Z)_PARAMS)); \
	  hierarchy -check -top $(TOP); proc -noopt; flatten; \
	  check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

test:
	rm -rf build/coverage
	$(PYTHON) -m pytest -q -n $(JOBS) --dist load --maxschedchunk 1 --durations=25 dv

coverage:
	$(PYTHON) dv/coverage_report/report.py

formal:
	JOBS=$(JOBS) formal/run

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

# gate-level checks on the reduced build's netlist
# The netlist is remade only when a source or the flow setup changes, because
# its synthesis takes hours. gates-netlist remakes it in any case.
GATES_NETLIST := build/gates/crs_rsfec_top_reduced.v
STDCELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
LIBERTY_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_LIBS = $(wildcard $(addprefix $(LIBERTY_DIR)/asap7sc7p5t_,AO_RVT_TT_*.lib.gz INVBUF_RVT_TT_*.lib.gz \
  OA_RVT_TT_*.lib.gz SEQ_RVT_TT_*.lib SIMPLE_RVT_TT_*.lib.gz))

# cell models
# Icarus runs the platform models, whose tables keep X after reset. Verilator
# runs one assignment or flop a cell, made from the Liberty files, because with
# the platform models it lets a DFFASRHQNx1 take the D that another flop has
# just updated on the same edge, so a chain of reset flops shifts a stage early.
# CELLS=liberty or CELLS=platform gives both runs the same models.
PLATFORM_CELLS = $(wildcard $(STDCELL_DIR)/*RVT*.v $(STDCELL_DIR)/empty.v)
LIBERTY_CELLS := build/gates/asap7_cells.v
RESET_CELLS = $(if $(filter liberty,$(CELLS)),$(LIBERTY_CELLS),$(PLATFORM_CELLS))
TEST_CELLS = $(if $(filter platform,$(CELLS)),$(PLATFORM_CELLS),$(LIBERTY_CELLS))

gates: gates-reset gates-test

gates-netlist:
	$(MAKE) -C syn gates-synth GATES_NETLIST=$(abspath $(GATES_NETLIST))

$(GATES_NETLIST): $(filter %.sv %.v,$(file < $(RTL_F))) $(wildcard syn/*.mk syn/*.tcl syn/*.sdc) syn/Makefile
	$(MAKE) -C syn gates-synth GATES_NETLIST=$(abspath $(GATES_NETLIST))

build/gates/asap7_cells.v: $(CELL_LIBS)
	@test -n "$(CELL_LIBS)" || { echo "no ASAP7 Liberty files under FLOW_HOME" >&2; exit 1; }
	mkdir -p $(dir $@)
	yosys -q -p "read_liberty -overwrite -ignore_miss_func $(CELL_LIBS); opt_clean; \
	  write_verilog -noattr $@"

gates-reset: $(GATES_NETLIST) $(filter build/%,$(RESET_CELLS))
	@test -n "$(RESET_CELLS)" || { echo "no ASAP7 cell models under FLOW_HOME" >&2; exit 1; }
	mkdir -p build/gates
	iverilog -g2012 -o build/gates/reset_x.vvp -s crs_gates_reset_x dv/gates/reset_x.sv \
	  $(GATES_NETLIST) $(RESET_CELLS) dv/models/fakeram7_256x256.sv
	vvp -n build/gates/reset_x.vvp | tee build/gates/reset_x.log
	grep -q '^PASS' build/gates/reset_x.log

gates-test: $(GATES_NETLIST) $(filter build/%,$(TEST_CELLS))
	@test -n "$(TEST_CELLS)" || { echo "no ASAP7 cell models under FLOW_HOME" >&2; exit 1; }
	$(PYTHON) dv/gates/run_top.py $(GATES_NETLIST) $(TEST_CELLS)

mutants:
	$(PYTHON) dv/mutants/run.py -j $(JOBS)

mutant-proofs:
	$(PYTHON) dv/mutants/prove.py

header-target:
	$(PYTHON) dv/model/header_target.py

clean:
	rm -rf build
