# command lines of the simulator, synthesis, the router and the equivalence checker
# fields in braces are filled in by the scripts that run them

TOOLS_ON_PATH := poppy gatesyn laypnr eqcheck
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# simulation
SIM_RUN := poppy sim -f {filelist} --top {top} --seed {seed} +seed={seed}
SIM_RANDOM_STATE := --two-state=random:{seed} --two-state-module {dut}
SIM_BUILD := poppy elab -f {filelist} --top {top}

# synthesis lint: no latch, loop, undriven or multiply driven net
SYNTH_LINT = gatesyn lint --rules chip --no-latches $(if $(CLOCK_GATE),--blackbox $(CLOCK_GATE))

# synthesis and timing
SYNTH := gatesyn tools/synth.tcl

# the router takes the place of openroad in the stock layout flow
ROUTER_EXE = $(shell command -v laypnr)

# equivalence of a routed netlist with its RTL
EQUIV := tools/equiv.sh

# the synthesized netlist in the simulator, with the kit's cell models and
# without their timing checks, from unknown state
SIM_GATE = poppy sim -nospecify -f {filelist} {netlist} {cells} --top {top} --seed {seed} +seed={seed}
