# burgundy-eloran build: lint, test, elab on the default and the reduced build
#   make lint|test|elab [BUILD=default|reduced] [SIM=team|verilator] [HARNESS=verilator|team]
#   make test BUILDS="default reduced" runs both builds under one schedule
#   make targets runs every trial of the accuracy targets on the block (outside CI)

include tools/tools.mk

BUILD ?= default
BUILDS ?= $(BUILD)
SIM ?= $(SIM_DEFAULT)
TOP ?= bg_top
TOP_LIST := rtl/top.f
JOBS ?= $(shell nproc)
PYTHON := /usr/bin/python3

ifeq ($(BUILD),reduced)
DEFINES := +define+BG_BUILD_REDUCED
else ifeq ($(BUILD),default)
DEFINES :=
else
$(error BUILD must be default or reduced)
endif

.PHONY: all lint test elab mutants check-tools clean

all: lint test elab

check-tools:
	@for t in verilator slang verible-verilog-lint sby eqy $(PYTHON) g++ $(TEAM_TOOLS); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# Verilator -Wall and slang over the whole design, Verible over every file of rtl/ with the rules
# of .rules.verible_lint
lint: check-tools
	verilator --lint-only -Wall $(DEFINES) -f $(TOP_LIST) --top-module $(TOP)
	slang --top $(TOP) $(subst +define+,-D,$(DEFINES)) -f $(TOP_LIST)
	verible-verilog-lint --rules_config_search $$(find rtl -name '*.sv' | sort)

# The C++ top-level harness is verilated by Verilator unless HARNESS=team. The team simulator's
# Verilator-compatible mode ran it about 17 times slower (e2e_short 323 s), which does not fit the CI limit.
# Unless COVERAGE=0, the top-level runs marked coverage=1 in dv/top/tests.txt take a second Verilator
# harness with line and branch coverage and write their data to build/coverage/data for make
# coverage. The instrumented harness runs about twice as slow, so the long runs keep the plain one.
HARNESS ?= verilator
COVERAGE ?= 1
COVERAGE_DATA := $(CURDIR)/build/coverage/data
HARNESS_ENV = $(if $(filter team,$(HARNESS)),BG_VERILATE='$(SIM_VERILATE)' BG_TB_TAG=sim,BG_VERILATE=verilator BG_TB_TAG=vl \
  $(if $(filter 1,$(COVERAGE)),BG_COVERAGE_DIR=$(COVERAGE_DATA)))

# ONLY=REGEX runs the tests whose names match it
ONLY ?=
ONLY_ARG = $(if $(ONLY),--only '$(ONLY)')

test: check-tools
	SIM_RUN_TEMPLATE='$(call SIM_RUN,{flist},{top},{dir},{seed})' $(HARNESS_ENV) \
	  $(PYTHON) dv/run_tests.py --sim $(SIM) $(foreach b,$(BUILDS),--build $(b)) --jobs $(JOBS) $(ONLY_ARG)

# Every trial of the accuracy targets on the block in lockstep, each row against the model-only
# row of its trial, with the figures judged (the runs of set=targets in dv/top/tests.txt; outside
# make test and CI, several core-hours)
.PHONY: targets
targets: check-tools
	BG_VERILATE=verilator BG_TB_TAG=vl $(PYTHON) dv/run_tests.py --suite top --set targets --jobs $(JOBS) $(ONLY_ARG); \
	  rc=$$?; grep -h -e 'trials, error at' -e ' pooled: ' -e 'combinations, worst' -e 'on the right cycle after' \
	  -e 'with the right code set' -e 'worst settled carrier TOA' -e '^combine:' build/test/default/*_all/log.txt; exit $$rc

# Synthesis tool's lint: no latch, loop, undriven or multiply driven net
elab: check-tools
	$(call ELAB_RUN,$(TOP),$(TOP_LIST),$(subst +define+,-D ,$(DEFINES)))

mutants: check-tools
	SIM_RUN_TEMPLATE='$(call SIM_RUN,{flist},{top},{dir},{seed})' \
	  $(PYTHON) dv/mutants/run.py --sim $(SIM) --jobs $(JOBS)

# Line, branch and cover-point coverage of rtl/ from the data that the coverage=1 runs of
# make test BUILDS="default reduced" wrote, with the RAM testbenches run here
.PHONY: coverage
coverage: check-tools
	$(PYTHON) dv/top/coverage.py --jobs $(JOBS) --data $(COVERAGE_DATA)

clean:
	rm -rf build

# Synthesis at the slow corner: make synth [TOP=bg_top] or a unit, e.g. make synth TOP=bg_corr LIST=rtl/corr.f
LIST ?= $(TOP_LIST)
SDC := $(if $(filter bg_top,$(TOP)),syn/bg_top.sdc,syn/bg_unit.sdc)
SYNTH_DIR := build/synth/$(BUILD)/$(TOP)
MACRO_LIBS = $(foreach m,$(shell $(PYTHON) syn/flatten.py --macros $(LIST)),$(ASAP7_LIB)/$(m).lib)

.PHONY: synth
synth: check-tools
	mkdir -p $(SYNTH_DIR)
	$(PYTHON) syn/flatten.py --synthesis $(LIST) $(DEFINES) > $(SYNTH_DIR)/files.f
	$(call SYNTH_RUN,$(TOP),$(SYNTH_DIR)/files.f,$(SDC),$(SYNTH_DIR),$(MACRO_LIBS))

# Every unit alone, then the top, each at the slow corner; prints one line per synthesis
UNITS := tbase fe notch sched xrate null corr acq track ppm ecd host
.PHONY: synth-all
synth-all: check-tools
	@for u in $(UNITS); do \
	  $(MAKE) --no-print-directory synth TOP=bg_$$u LIST=rtl/$$u.f >/dev/null 2>&1 || { echo "bg_$$u: synthesis failed"; exit 1; }; \
	  $(call SYNTH_TIMING,build/synth/$(BUILD)/bg_$$u/synth.log,bg_$$u) || { echo "bg_$$u: no timing line"; exit 1; }; \
	done
	@$(MAKE) --no-print-directory synth >/dev/null 2>&1 || { echo "bg_top: synthesis failed"; exit 1; }
	@$(call SYNTH_TIMING,build/synth/$(BUILD)/bg_top/synth.log,bg_top) || { echo "bg_top: no timing line"; exit 1; }

# Each unit's netlist proved equal to its RTL at the slow corner, one unit after the other:
#   make equiv-synth [EQUIV_UNITS="fe tbase"] [EQUIV_BUDGET=600]
EQUIV_UNITS ?= $(UNITS)
EQUIV_BUDGET ?= 600
EQUIV_DIR := $(CURDIR)/build/equiv/$(BUILD)

define EQUIV_UNIT
	@echo "bg_$(1):"
	@mkdir -p $(EQUIV_DIR)/bg_$(1)
	@$(PYTHON) syn/flatten.py --synthesis rtl/$(1).f $(DEFINES) > $(EQUIV_DIR)/bg_$(1)/files.f
	@$(call EQ_PROVE,bg_$(1),$(EQUIV_DIR)/bg_$(1)/files.f,$(EQUIV_DIR)/bg_$(1)/files.f,$(CURDIR)/syn/bg_unit.sdc,$(EQUIV_DIR)/bg_$(1),$(shell $(PYTHON) syn/flatten.py --macros rtl/$(1).f),$(EQUIV_BUDGET))

endef

.PHONY: equiv-synth
equiv-synth: check-tools
	$(foreach u,$(EQUIV_UNITS),$(call EQUIV_UNIT,$(u)))

# Gate-level checks of bg_top at the layout configuration (fold depth 1,024), for the release flow:
#   make netlist-sim [NETLIST_TEST=top_null_short] [NETLIST_SEED=1] [NETLIST_ARGS=+groups+2]
#     (one top-level test on the netlist, then on the RTL at the same configuration; the records
#     of both must match the model and each other. The default test drives the E channel with
#     nulling in RUN and takes no plusargs.)
#   make netlist-xcheck (reset check from unknown state, then the same check with a planted X)
# NETLIST names a netlist made elsewhere, such as the layout's; without it bg_top is synthesized
# here at the slow corner.
NETLIST_DIR := build/netlist
NETLIST ?= $(NETLIST_DIR)/synth/bg_top.v
NETLIST_TEST ?= top_null_short
NETLIST_SEED ?= 1
NETLIST_ARGS ?=

.PHONY: netlist-synth netlist-sim netlist-xcheck
netlist-synth: $(NETLIST_DIR)/synth/bg_top.v

$(NETLIST_DIR)/synth/bg_top.v: $(shell $(PYTHON) syn/flatten.py --synthesis $(TOP_LIST)) syn/bg_top.sdc
	mkdir -p $(NETLIST_DIR)/synth
	$(PYTHON) syn/flatten.py --synthesis $(TOP_LIST) > $(NETLIST_DIR)/synth/files.f
	echo '-G CFG=bg_pkg::BG_CFG_PNR' >> $(NETLIST_DIR)/synth/files.f
	$(call SYNTH_RUN,bg_top,$(NETLIST_DIR)/synth/files.f,syn/bg_top.sdc,$(NETLIST_DIR)/synth,$(foreach m,$(shell $(PYTHON) syn/flatten.py --macros $(TOP_LIST)),$(ASAP7_LIB)/$(m).lib))

netlist-sim: check-tools $(NETLIST)
	BG_NETLIST_VERILATE='$(SIM_VERILATE)' JOBS=$(JOBS) $(PYTHON) dv/netlist/sim.py --netlist $(NETLIST) \
	  --test $(NETLIST_TEST) --seed $(NETLIST_SEED) --rtl $(NETLIST_ARGS)

netlist-xcheck: check-tools $(NETLIST)
	GATE_SIM_TEMPLATE='$(call GATE_SIM_RUN,{flist},{top},{dir},{seed})' \
	  $(PYTHON) dv/netlist/xcheck.py --netlist $(NETLIST)
	GATE_SIM_TEMPLATE='$(call GATE_SIM_RUN,{flist},{top},{dir},{seed})' \
	  $(PYTHON) dv/netlist/xcheck.py --netlist $(NETLIST) --mutant

# Layout of each unit in the layout build (acquisition folded over 1,024 samples), one unit at a
# time because the whole block is too large for one run: make pnr [UNIT=bg_fe] [PNR_CORES=3]
UNIT ?= $(addprefix bg_,$(UNITS))
PNR_DIR := $(CURDIR)/build/pnr
PNR_SDC := $(CURDIR)/syn/pnr/bg_unit.sdc
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk
PNR_LIST = rtl/$(patsubst bg_%,%,$(1)).f
PNR_MACROS = $(shell $(PYTHON) syn/flatten.py --macros $(call PNR_LIST,$(1)))

.PHONY: pnr pnr-report equiv-pnr
pnr: $(addprefix pnr-,$(UNIT))
	$(PYTHON) syn/pnr/report.py $(foreach u,$(UNIT),$(PNR_DIR)/$(u))

pnr-report:
	$(PYTHON) syn/pnr/report.py $(foreach u,$(UNIT),$(PNR_DIR)/$(u))

pnr-%: check-tools
	rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	$(PYTHON) syn/flatten.py --synthesis $(call PNR_LIST,$*) +define+BG_BUILD_PNR > $(PNR_DIR)/$*/files.f
	start=$$(date +%s); \
	( $(call PNR_SYNTH,$*,$(PNR_DIR)/$*/files.f,$(PNR_SDC),$(PNR_DIR)/$*,$(foreach m,$(call PNR_MACROS,$*),$(ASAP7_LIB)/$(m).lib)) ) && \
	$(call PNR_FLOW,$*,$(PNR_DIR)/$*/files.f,$(PNR_SDC),$(PNR_DIR)/$*,,$(PNR_CONFIG)); \
	rc=$$?; echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/$*/wall_s; exit $$rc

# Each unit's routed netlist proved equal to its RTL in the layout build:
#   make equiv-pnr [UNIT=bg_fe] [EQUIV_BUDGET=600]
define EQUIV_PNR_UNIT
	@echo "$(1):"
	@$(call EQ_PROVE_ROUTED,$(1),$(PNR_DIR)/$(1)/files.f,$(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base/6_final.v,$(PNR_DIR)/$(1)/synth/st,$(PNR_DIR)/$(1)/equiv,$(call PNR_MACROS,$(1)),$(EQUIV_BUDGET))

endef

equiv-pnr: check-tools
	$(foreach u,$(UNIT),$(call EQUIV_PNR_UNIT,$(u)))
