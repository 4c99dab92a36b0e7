# Layout commands

# The router takes OpenROAD's command line, so it stands in for openroad in the stock flow.
PNR_ROUTER := $(shell command -v laypnr)
PNR_FLOW   := $(FLOW_HOME)/Makefile

# Arguments: config, work folder, block, netlist, constraints, cores, config variables
# Copy the netlist and constraints to where the flow's own synthesis would leave them, and pass
# both with -o, because the flow otherwise reruns its synthesis rule and every stage after it.
pnr_cmd = results='$(2)/results/asap7/$(3)/base'; \
  mkdir -p "$$results" && cp '$(4)' "$$results/1_2_yosys.v" && cp '$(5)' "$$results/1_2_yosys.sdc" && \
  MAKEFLAGS= $(MAKE) --no-print-directory -f $(PNR_FLOW) DESIGN_CONFIG='$(1)' WORK_HOME='$(2)' \
    OPENROAD_EXE='$(PNR_ROUTER)' NUM_CORES=$(6) $(7) \
    -o "$$results/1_2_yosys.v" -o "$$results/1_2_yosys.sdc" finish > '$(2)/flow.log' 2>&1
