# Equivalence of unit netlists against their RTL

EQUIV_WALL ?= 1800
EQUIV_THREADS ?= 2
EQUIV_JOB := tools/equiv.job

# Kinds of reference findings that leave values open. The job keeps golden_x
# free, so the netlist must agree whatever such a value holds, and the run
# lists them to explain a failing proof.
EQUIV_OPEN_KINDS := x undriven full_case parallel_case

# Cells without logic that a routed netlist may carry
EQUIV_PHYSICAL_CELLS := TAPCELL% FILLER% DECAP%

equiv_empty :=
equiv_space := $(equiv_empty) $(equiv_empty)
equiv_comma := ,
equiv_quote = $(subst $(equiv_space),$(equiv_comma)$(equiv_space),$(strip $(foreach w,$(1),'$(w)')))
equiv_cell_pattern := $(subst $(equiv_space),|,$(strip $(subst %,,$(EQUIV_PHYSICAL_CELLS))))

# Prove a unit netlist equal to its RTL:
# $(call equiv_run,NAME,FILELIST,TOP,PARAMS,SDC,NETLIST,CLOCKS)
# The unit is synthesized again with its stages written, which leaves the
# netlist unchanged, so that the stages can guide the search. A NETLIST in
# in/synth is the netlist of this synthesis. The checker
# refuses inputs in its working folder and paths through links, so the inputs
# are copied into in/ below it. Exit 0 alone is a pass.
define equiv_run
@$(call need_tool,$(SYNTH)); $(call need_tool,$(EQUIV)); \
[ -n "$(FLOW_HOME)" ] || { echo "[equiv] FLOW_HOME is not set, the ASAP7 libraries are needed"; exit 1; }; \
work=$(BUILD)/equiv/$(1); in=$$work/in; \
case $(6) in $$in/*) ;; *) [ -s $(6) ] || { echo "[equiv] $(1): no netlist $(6)"; exit 1; };; esac; \
rm -rf $$work; mkdir -p $$in; start=$$(date +%s); \
echo "[equiv] $(1): synthesizing $(3) $(4) with its stages"; \
$(SYNTH) tools/synth.tcl -top $(3) -out $$in/synth -sdc $(5) -stages $$in/stages \
  -threads $(SYNTH_THREADS) -paths $(SYNTH_PATHS) \
  $(foreach l,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),-lib $(l)) \
  $(foreach p,$(SYNTH_DONT_USE),-dont_use '$(p)') \
  $(foreach d,$(INCDIRS),-incdir $(d)) $(foreach f,$(2),-filelist $(f)) \
  $(foreach p,$(4),-param $(patsubst -G%,%,$(p))) \
  > $$work/synth.log 2>&1 \
  || { tail -n 20 $$work/synth.log; echo "[equiv] $(1): synthesis failed"; exit 1; }; \
echo "[equiv] $(1): writing the RTL reference"; \
$(SYNTH) ref --top $(3) $(foreach l,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(l)) \
  -o $$in/ref.v --findings $$in/findings.txt \
  $(foreach d,$(INCDIRS),+incdir+$(d)) $(foreach f,$(2),-F $(f)) $(subst -G,-G ,$(4)) \
  > $$work/ref.log 2>&1 \
  || { tail -n 20 $$work/ref.log; echo "[equiv] $(1): no reference written"; exit 1; }; \
open=$$(awk '$(foreach k,$(EQUIV_OPEN_KINDS),$$1 == "$(k)" ||) 0' $$in/findings.txt); \
if [ -n "$$open" ]; then \
  echo "[equiv] $(1): the reference holds x values, which the netlist must match whatever they hold:"; \
  echo "$$open" | head -n 5 | sed 's/^/[equiv]   /'; \
fi; \
[ -s $(6) ] || { echo "[equiv] $(1): no netlist $(6)"; exit 1; }; \
cp $(6) $$in/net.v; \
physical=$$(grep -oE '^ *($(equiv_cell_pattern))[A-Za-z0-9_]*' $$in/net.v \
  | tr -d ' ' | sort -u | sed "s/.*/'&'/" | paste -sd, -); \
sed -e "s|@TOP@|$(3)|g" -e "s|@WALL@|$(EQUIV_WALL)|" -e "s|@THREADS@|$(EQUIV_THREADS)|" \
  -e "s|@CLOCKS@|$(call equiv_quote,$(7))|" \
  -e "s|@LIBS@|$(call equiv_quote,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))|" \
  $(EQUIV_JOB) > $$work/job.yaml; \
if [ -n "$$physical" ]; then echo "ignored_cells: [$$physical]" >> $$work/job.yaml; \
  echo "[equiv] $(1): cells without logic left out: $$physical"; fi; \
echo "[equiv] $(1): proving $(6) against the RTL within $(EQUIV_WALL) s"; \
cd $$work && { $(EQUIV) --config job.yaml > eqcheck.log 2>&1; rc=$$?; }; cd $(ROOT); \
seconds=$$(( $$(date +%s) - start )); \
case $$rc in \
  0) verdict="equivalent";; \
  1) verdict="not equivalent";; \
  2) verdict="no answer within $(EQUIV_WALL) s";; \
  3) verdict="netlist refused";; \
  4) verdict="job, library or reference refused";; \
  *) verdict="checker could not run";; \
esac; \
reason=$$(sed -n 's/.*Verdict: [A-Z ]*(exit [0-9]*): *//p' $$work/eqcheck.log | head -n 1); \
[ $$rc -eq 0 ] && reason=; \
echo "$$rc $$seconds $(EQUIV_WALL) $$verdict$${reason:+: $$reason}" > $$work/result.txt; \
echo "[equiv] $(1): $$verdict (exit $$rc, golden_x free) after $$seconds s, log in $$work/eqcheck.log"; \
[ $$rc -eq 0 ] || { tail -n 15 $$work/eqcheck.log; \
  echo "[equiv] $(1): not proved within $(EQUIV_WALL) s: $${reason:-see the log}"; exit 1; }
endef
