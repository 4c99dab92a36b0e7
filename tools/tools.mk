# Simulation and synthesis lint commands

# Simulator
SIM       := poppy sim
SIM_FLAGS := --timescale 1ns/1ps

# Arguments: file list, top, seed, extra sources and options
sim_cmd = $(SIM) $(SIM_FLAGS) -f $(1) --top $(2) --seed $(3) $(4)

# Compile and elaborate only. Arguments: file list, top, extra sources and options
sim_build_cmd = $(SIM) $(SIM_FLAGS) -f $(1) --top $(2) $(3) --lint-only

# Parameter override of the simulation top
sim_param = -G $(1)

# Synthesis lint, refusing latches, loops and undriven or multiply driven nets
ELAB      := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches --blackbox mgw_clock_gate

# Arguments: file list, top, parameter overrides
elab_cmd = $(ELAB) --top $(2) $(ELAB_FLAGS) $(foreach p,$(3),-G $(p)) -f $(1)
