# Netlist simulation and the synthesis that feeds it

# ASAP7 cell models for a netlist run, with their timing off
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v

# Simulator options that add a netlist and the cell models:
# $(call gate_sim_opts,NETLIST)
gate_sim_opts = -nospecify $(foreach f,$(GATE_CELL_MODELS),-v $(f)) $(ROOT)/$(1)

# Fail the recipe when the platform's cell models are missing
define gate_need_models
[ -n "$(FLOW_HOME)" ] || { echo "[gate] FLOW_HOME is not set, the ASAP7 cell models are needed"; exit 1; }; \
for f in $(GATE_CELL_MODELS); do [ -s $$f ] || { echo "[gate] missing cell model $$f"; exit 1; }; done
endef

# Synthesize a netlist for simulation, with the named modules kept whole:
# $(call gate_synth_run,NAME,FILELIST,TOP,PARAMS,SDC,KEEP)
# Timing is reported but does not judge the run, because the netlist serves
# only the simulation.
define gate_synth_run
@$(call need_tool,$(SYNTH)); \
[ -n "$(FLOW_HOME)" ] || { echo "[gate] FLOW_HOME is not set, the ASAP7 platform is needed"; exit 1; }; \
mkdir -p $(BUILD)/synth/$(1); \
echo "[gate] $(1): synthesizing $(3) $(4), keeping $(6)"; \
start=$$(date +%s); \
$(SYNTH) tools/synth.tcl -top $(3) -out $(BUILD)/synth/$(1) -sdc $(5) \
  -threads $(SYNTH_THREADS) -paths $(SYNTH_PATHS) \
  $(foreach m,$(6),-keep $(m)) \
  $(foreach l,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),-lib $(l)) \
  $(foreach p,$(SYNTH_DONT_USE),-dont_use '$(p)') \
  $(foreach d,$(INCDIRS),-incdir $(d)) $(foreach f,$(2),-filelist $(f)) \
  $(foreach p,$(4),-param $(patsubst -G%,%,$(p))) \
  > $(BUILD)/synth/$(1)/synth.log 2>&1 \
  || { tail -n 20 $(BUILD)/synth/$(1)/synth.log; echo "[gate] $(1): synthesis failed"; exit 1; }; \
[ -s $(BUILD)/synth/$(1)/$(3).v ] || { echo "[gate] $(1): no netlist written"; exit 1; }; \
echo "[gate] $(1): netlist $(BUILD)/synth/$(1)/$(3).v in $$(( $$(date +%s) - start )) s"; \
grep -E '^(cells|registers) ' $(BUILD)/synth/$(1)/results.txt | sed 's/^/[gate] $(1): /'
endef
