# Layout of one unit with the router under the OpenROAD flow scripts

PNR_CORES ?= 3
PNR_PLATFORM := asap7
PNR_VARIANT := base

pnr_work = $(ROOT)/$(BUILD)/pnr/$(1)
pnr_results = $(call pnr_work,$(1))/results/$(PNR_PLATFORM)/$(1)/$(PNR_VARIANT)

# Lay out one unit: $(call pnr_run,NAME,NETLIST,CONFIG,SDC)
# Each call starts from an empty work folder. The netlist and the SDC are
# copied to where the flow keeps its synthesis results, and make's -o marks
# them old, so the flow never runs its own synthesis. The floorplan hook has
# the virtual clock of the port delays follow the unit's clock tree from then
# on, which the design database keeps for the later steps.
define pnr_run
@$(call need_tool,$(PNR)); \
[ -n "$(FLOW_HOME)" ] || { echo "[pnr] FLOW_HOME is not set, the flow scripts are needed"; exit 1; }; \
[ -s $(2) ] || { echo "[pnr] $(1): no netlist $(2)"; exit 1; }; \
work=$(call pnr_work,$(1)); results=$(call pnr_results,$(1)); \
rm -rf $$work; mkdir -p $$results; \
cp $(2) $$results/1_2_yosys.v; cp $(4) $$results/1_2_yosys.sdc; \
echo "[pnr] $(1): $(PNR) on $(PNR_CORES) cores, log in $(BUILD)/pnr/$(1)/flow.log"; \
start=$$(date +%s); \
$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/$(3) \
  WORK_HOME=$$work FLOW_VARIANT=$(PNR_VARIANT) DESIGN_NAME=$(1) \
  SYNTH_NETLIST_FILES=$$results/1_2_yosys.v OPENROAD_EXE=$$(command -v $(PNR)) \
  PRE_FLOORPLAN_TCL=$(ROOT)/tools/pnr_align.tcl \
  NUM_CORES=$(PNR_CORES) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc \
  finish > $$work/flow.log 2>&1; rc=$$?; \
echo "$$(( $$(date +%s) - start ))" > $$work/run_time.txt; \
echo "[pnr] $(1): flow exit $$rc after $$(cat $$work/run_time.txt) s"; \
if [ $$rc -ne 0 ]; then grep -E '\[ERROR|Error|error:' $$work/flow.log | tail -n 10; fi; \
exit $$rc
endef
