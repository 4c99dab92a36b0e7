# Synthesis command

SYNTH         := gatesyn
SYNTH_SCRIPT  := tools/synth.tcl
SYNTH_THREADS ?= 6

# Arguments: file list, top, parameter overrides, defines, output folder
synth_cmd = ( SYNTH_FILE_LIST='$(1)' SYNTH_TOP='$(2)' SYNTH_PARAMS='$(3)' SYNTH_DEFINES='$(4)' \
  SYNTH_OUT='$(5)' SYNTH_SDC='$(SYNTH_SDC)' SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_LEFS='$(SYNTH_LEFS)' \
  SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_MEMORY_MAX_BITS='$(SYNTH_MEMORY_MAX_BITS)' \
  $(SYNTH) $(SYNTH_SCRIPT) 2>&1; echo $$? > '$(5)/synth.status' ) | tee '$(5)/synth.log'; \
  exit $$(cat '$(5)/synth.status')
