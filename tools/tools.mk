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
