# Equivalence check commands

EQUIV_SYNTH   := gatesyn
EQUIV_CHECK   := eqcheck
EQUIV_JOB     := tools/equiv.yaml
EQUIV_WALL    ?= 3600
EQUIV_THREADS ?= 2

equiv_empty :=
equiv_space := $(equiv_empty) $(equiv_empty)
equiv_comma := ,
equiv_yaml_list = $(subst $(equiv_space),$(equiv_comma) ,$(strip $(foreach x,$(1),'$(x)')))
equiv_lib_names = $(foreach l,$(SYNTH_LIBS),in/lib/$(notdir $(l:.gz=)))
equiv_label = $(patsubst equiv-%,%,$(patsubst equiv-routed-%,%,$(notdir $(1))))
equiv_design_options = $(foreach p,$(1),-G $(p)) $(foreach d,$(2),-D $(d))

# Synthesize a block with the inner stages that guide the check
# Arguments: file list, top, parameters, defines, netlist, stages folder, log
equiv_synth_cmd = $(EQUIV_SYNTH) --top $(2) $(foreach l,$(SYNTH_LIBS),--lib $(l)) \
  $(foreach l,$(SYNTH_LEFS),--lef $(l)) $(foreach p,$(SYNTH_DONT_USE),--dont-use '$(p)') \
  --sdc $(SYNTH_SDC) --same-polarity --threads $(SYNTH_THREADS) --stages $(6) -o $(5) \
  $(call equiv_design_options,$(3),$(4)) -f $(1) > $(7) 2>&1

# Write the RTL as the reference
# Arguments: file list, top, parameters, defines, reference, findings, log
equiv_ref_cmd = $(EQUIV_SYNTH) ref --top $(2) $(foreach l,$(SYNTH_LIBS),--lib $(l)) -o $(5) \
  --findings $(6) $(call equiv_design_options,$(3),$(4)) -f $(1) > $(7) 2>&1

# Prove a netlist equal to its RTL in a folder of its own
# The checker refuses inputs in its working folder and paths through links, so it runs in the
# real folder with every input copied into in/ below it. Only exit status 0 is a proof.
# Arguments: folder, file list, top, parameters, defines, netlist (empty: synthesize one),
# netlist kind, cells to ignore, RTL commit
equiv_cmd = set -e; folder=$$(realpath -m $(1)); rm -rf $$folder; mkdir -p $$folder/in/lib; \
  start=$$(date +%s); \
  echo "equiv $(3): copying libraries"; \
  for lib in $(SYNTH_LIBS); do name=$$(basename $$lib .gz); zcat -f $$lib > $$folder/in/lib/$$name; done; \
  echo "equiv $(3): synthesizing with stages"; \
  $(call equiv_synth_cmd,$(2),$(3),$(4),$(5),$$folder/in/synth.v,$$folder/in/stages,$$folder/synth.log) \
    || { echo "FAIL $(notdir $(1)) (synthesis, log in $$folder/synth.log)"; exit 1; }; \
  if [ -n "$(6)" ]; then cp $(6) $$folder/in/net.v; else cp $$folder/in/synth.v $$folder/in/net.v; fi; \
  echo "equiv $(3): writing the reference"; \
  $(call equiv_ref_cmd,$(2),$(3),$(4),$(5),$$folder/in/ref.v,$$folder/findings.txt,$$folder/ref.log) \
    || { echo "FAIL $(notdir $(1)) (reference, log in $$folder/ref.log)"; exit 1; }; \
  sed -e "s|@TOP@|$(3)|" -e "s|@LIBS@|$(call equiv_yaml_list,$(equiv_lib_names))|" \
    -e "s|@IGNORED@|$(call equiv_yaml_list,$(8))|" -e "s|@HINTS@|'in/stages'|" \
    -e "s|@WALL@|$(EQUIV_WALL)|" -e "s|@THREADS@|$(EQUIV_THREADS)|" $(EQUIV_JOB) > $$folder/job.yaml; \
  cells=$$(grep -cE '^ *[A-Za-z0-9_]+_ASAP7_75t_[A-Z]+ |^ *fakeram7_[0-9x]+ ' $$folder/in/net.v || true); \
  echo "equiv $(3): checking the $(7) netlist ($$cells cells)"; \
  set +e; ( cd $$folder && $(EQUIV_CHECK) --config job.yaml > run.log 2>&1 ); status=$$?; set -e; \
  case $$status in 0) verdict=equivalent ;; 1) verdict="not equivalent" ;; 2) verdict="no answer" ;; \
    3|4) verdict=refused ;; *) verdict="could not run" ;; esac; \
  seconds=$$(( $$(date +%s) - start )); \
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' $(call equiv_label,$(1)) $(7) '$(strip $(4))' $$cells \
    "$$verdict" $$seconds '$(9)' > $$folder/result.tsv; \
  grep -m 1 'Verdict' $$folder/run.log | sed 's/^.*Verdict: /    /' || true; \
  if [ $$status -eq 0 ]; then echo "PASS $(notdir $(1)) ($(7), $$cells cells, $$seconds s)"; \
  else echo "FAIL $(notdir $(1)) ($(7), $$verdict, exit status $$status, log in $$folder/run.log)"; exit 1; fi
