# Gate-level simulation commands

# Cell models run without their specify blocks, so the netlist runs in zero delay from x.
GATE_SIM_FLAGS := -nospecify

# Arguments: file list, top, seed, netlist, cell model files, extra sources and options
gate_sim_cmd = $(SIM) $(SIM_FLAGS) $(GATE_SIM_FLAGS) -f $(1) --top $(2) --seed $(3) \
  $(foreach f,$(5),-v $(f)) $(4) $(6)

# Define a macro for the simulator
sim_define = -D $(1)

# Copy a netlist and give its top the parameter HARD
# The netlist is flat and has no parameters, but the testbenches set HARD on the top.
# Arguments: netlist, copy, value of HARD, top module (mgw_top if empty)
gate_netlist_cmd = awk -v hard='$(3)' '{ print } \
  !done && /^module $(or $(4),mgw_top)\(/ { header = 1 } \
  header && !done && /\);[ \t]*$$/ { print "  parameter HARD = " hard ";"; done = 1 }' \
  '$(1)' > '$(2)'
