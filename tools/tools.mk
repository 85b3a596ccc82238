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

TEAM_TOOLS := poppy gatesyn

# Synthesis of one unit or the top at the ASAP7 slow corner, for timing and area
#   $(1) top, $(2) file list, $(3) SDC, $(4) output folder, $(5) macro libraries
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SS_LIBS := $(foreach g,AO INVBUF OA SIMPLE,$(ASAP7_LIB)/asap7sc7p5t_$(g)_RVT_SS_nldm_2*.lib.gz) \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_RUN = mkdir -p $(4) && gatesyn --top $(1) $(foreach l,$(wildcard $(ASAP7_SS_LIBS)) $(5),--lib $(l)) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc $(3) --same-polarity --threads $(JOBS) $(foreach m,$(6),--blackbox $(m)) -o $(4)/$(1).v -f $(2) \
  > $(4)/synth.log 2>&1; rc=$$?; grep -E 'FLOW-04[0-2]' $(4)/synth.log; exit $$rc
