# Team tools: simulator, synthesis (elaboration check), router and equivalence.
# The rest of the build refers only to the variables defined here.

# Simulator: compile and run one SystemVerilog testbench
#   $(1) file list, $(2) top module, $(3) build folder, $(4) seed
SIM_DEFAULT := team
SIM_RUN = poppy sim -f $(1) --top $(2) --seed $(4) --cache $(3) --threads 1
# Simulator in its Verilator-compatible mode for the C++ harness
SIM_VERILATE := poppy verilate

# Synthesis lint: refuse latches, combinational loops, undriven and multiply driven nets
ELAB_TOOL := gatesyn
ELAB_RUN = gatesyn lint --top $(1) --rules chip --no-latches -f $(2) $(3)

TEAM_TOOLS := poppy gatesyn eqcheck

# Synthesis of one unit or the top at the ASAP7 slow corner, for timing and area
#   $(1) top, $(2) file list, $(3) SDC, $(4) output folder, $(5) macro libraries
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SS_LIBS := $(foreach g,AO INVBUF OA SIMPLE,$(ASAP7_LIB)/asap7sc7p5t_$(g)_RVT_SS_nldm_2*.lib.gz) \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_RUN = mkdir -p $(4) && gatesyn --top $(1) $(foreach l,$(wildcard $(ASAP7_SS_LIBS)) $(5),--lib $(l)) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc $(3) --same-polarity --threads $(JOBS) $(foreach m,$(6),--blackbox $(m)) -o $(4)/$(1).v -f $(2) \
  > $(4)/synth.log 2>&1; rc=$$?; grep -E 'FLOW-04[0-2]' $(4)/synth.log; exit $$rc

# Timing line of one synthesis log under a label, or a failure when the log has none
#   $(1) log, $(2) label
SYNTH_TIMING = sed -n "s/^Note: \[FLOW-040\]/$(2):/p" $(1) | grep .

# Equivalence of one module's synthesized netlist and an RTL reference at the slow corner. The
# netlist is built from the second list with the inner stages that guide the checker, the
# reference from the first; a proof is exit 0 alone. The work folder must be an absolute path
# that is no symbolic link, because the checker refuses both.
#   $(1) top, $(2) reference file list, $(3) netlist file list, $(4) SDC, $(5) work folder,
#   $(6) macro names, $(7) wall-clock budget in seconds
EQ_THREADS ?= 2
EQ_COMMA := ,
EQ_EMPTY :=
EQ_SPACE := $(EQ_EMPTY) $(EQ_EMPTY)
EQ_LIBS = $(wildcard $(ASAP7_SS_LIBS)) $(foreach m,$(6),$(ASAP7_LIB)/$(m).lib)
EQ_SYNTH = mkdir -p $(5)/out && gatesyn --top $(1) $(foreach l,$(EQ_LIBS),--lib $(l)) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc $(4) --same-polarity --threads $(EQ_THREADS) --stages $(5)/out/st -o $(5)/out/net.v -f $(3) \
  > $(5)/synth.log 2>&1
EQ_REF = gatesyn ref --top $(1) $(foreach l,$(EQ_LIBS),--lib $(l)) -o $(5)/out/ref.v \
  --findings $(5)/out/ref.findings -f $(2) > $(5)/ref.log 2>&1
EQ_JOB = printf '%s\n' "input_paths:" "  - ['out/ref.v', 'out/ref.v.boxes']" \
  "  - ['out/net.v', 'out/ref.v.boxes']" "verilog_design1_top: $(1)" "verilog_design2_top: $(1)" \
  "liberty_files: [$(subst $(EQ_SPACE),$(EQ_COMMA) ,$(strip $(EQ_LIBS)))]" "mode: replace" \
  "golden_x: free" "coarse_cells: true" "clock: [clk_i]" "hints: [out/st]" \
  "report_json: out/report.json" "budget_wall_s: $(7)" "threads: $(EQ_THREADS)" > $(5)/job.yaml
EQ_PROVE = rm -rf $(5)/out && $(EQ_SYNTH) && $(EQ_REF) && $(EQ_JOB) && cd $(5) && \
  eqcheck --config job.yaml > check.log 2>&1; rc=$$?; grep -h 'FLOW-040' $(5)/synth.log; \
  sed -n 's/.*Verdict: \([A-Z-]*\).*/equivalence: \1/p' $(5)/check.log; exit $$rc

# Versions of the tools that EQ_PROVE runs, one line each; the mutants' proof records depend on them
EQ_VERSIONS = gatesyn --version && eqcheck --version

# Gate-level simulation of a synthesized netlist in four states, with the cell models' specify
# blocks left out, so every register starts unknown
#   $(1) file list, $(2) top module, $(3) build folder, $(4) seed
GATE_SIM_RUN = poppy sim -nospecify -f $(1) --top $(2) --seed $(4) --cache $(3) --threads 1

# Layout of one unit: synthesis at the slow corner with the inner stages kept for the
# equivalence check, then the stock flow on the router with that netlist
#   $(1) top, $(2) file list, $(3) SDC, $(4) unit folder, $(5) macro libraries, $(6) flow config
PNR_CORES ?= 3
PNR_SYNTH = mkdir -p $(4)/synth && gatesyn --top $(1) $(foreach l,$(wildcard $(ASAP7_SS_LIBS)) $(5),--lib $(l)) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc $(3) --same-polarity --threads $(PNR_CORES) --stages $(4)/synth/st -o $(4)/synth/$(1).v -f $(2) \
  > $(4)/synth/synth.log 2>&1; rc=$$?; grep -h 'FLOW-04[0-2]' $(4)/synth/synth.log; exit $$rc
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(6) UNIT=$(1) \
  OPENROAD_EXE=$(shell command -v laypnr) SYNTH_NETLIST_FILES=$(4)/synth/$(1).v WORK_HOME=$(4)/flow \
  NUM_CORES=$(PNR_CORES) > $(4)/flow.log 2>&1

# Equivalence of one unit's routed netlist and its RTL: EQ_PROVE's reference and job, with the
# routed netlist in place of a new synthesis and the layout synthesis's stages as hints
#   $(1) top, $(2) reference file list, $(3) routed netlist, $(4) synthesis stages, $(5) work folder,
#   $(6) macro names, $(7) wall-clock budget in seconds
EQ_PROVE_ROUTED = rm -rf $(5)/out && mkdir -p $(5)/out && cp $(3) $(5)/out/net.v && cp -r $(4) $(5)/out/st && \
  $(EQ_REF) && $(EQ_JOB) && cd $(5) && \
  eqcheck --config job.yaml > check.log 2>&1; rc=$$?; \
  sed -n 's/.*Verdict: \([A-Z-]*\).*/equivalence: \1/p' $(5)/check.log; exit $$rc
