# Tool commands for the Makefile

# Simulator (Poppy)
SIM_TOOL := poppy
export SIM_COMMAND := poppy sim --threads 1 --timescale 1ns/1ps --cache {cache} {filelists} --top {top} --seed {seed} {init} {plusargs}
export SIM_FILELIST := -f {file}
export SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}
export SIM_ERROR_PATTERN := ^(ERROR|FATAL):

# Elaboration check (gatesyn lint)
ELAB_TOOL := gatesyn
ELAB_CLOCK_GATE := blm_clock_gate
ELAB_CELL_OPTIONS := $(foreach file,$(CELL_MODELS),--ours $(file) --blackbox $(basename $(notdir $(file))))

# Black-box the clock gate everywhere but in its own build, where gatesyn would find no top (SV-240)
elab_command = gatesyn lint --top $(1) --rules chip --no-latches \
  $(if $(filter $(ELAB_CLOCK_GATE),$(1)),,--blackbox $(ELAB_CLOCK_GATE)) \
  $(ELAB_CELL_OPTIONS) -f $(2)

# Synthesis (gatesyn)
SYNTH_TOOL := gatesyn
SYNTH_SCRIPT := tools/synth.tcl

# Run the synthesis script and add the layout estimate (FLOW-040) to the summary
synth_command = gatesyn $(SYNTH_SCRIPT) top=$(1) out=$(2) sdc=$(SDC) \
  filelists="$(3)" libs="$(SYNTH_LIBS)" dont_use="$(DONT_USE_CELLS)" \
  reset=$(SYNTH_RESET) hierarchy=$(SYNTH_HIERARCHY) defines="$(SYNTH_DEFINES)" threads=$(JOBS) \
  2>&1 | tee $(2)/synth.log \
  && estimate="$$(sed -n 's/.*\[FLOW-040\] [^;]*; *//p' $(2)/synth.log)" \
  && test -n "$$estimate" \
  && sed -i "/^worst setup slack/a layout estimate: $$estimate" $(2)/synth_report.txt


# Layout synthesis (gatesyn): one unit, flat, with the layout's constraints and defines
pnr_synth_command = gatesyn $(SYNTH_SCRIPT) top=$(1) out=$(2) sdc=$(PNR_SDC) \
  filelists="$(RTL_FILELIST)" libs="$(SYNTH_LIBS)" dont_use="$(DONT_USE_CELLS)" \
  reset=$(SYNTH_RESET) hierarchy=flat defines="$(PNR_DEFINES)" threads=$(PNR_CORES) \
  > $(2)/synth.log 2>&1

# Router (laypnr), which the stock flow runs in place of openroad
PNR_TOOL := laypnr
PNR_FLOW_TOOLS = OPENROAD_EXE=$(shell command -v laypnr)

# Equivalence checker (eqcheck) on a routed netlist, with the reference written by gatesyn
EQUIV_TOOL := eqcheck
equiv_command = tools/equivalence.sh $(1) $(2) $(3) $(4) $(RTL_FILELIST) "$(PNR_DEFINES)" "$(SYNTH_LIBS)"

# Gate-level test (Poppy) of the synthesized netlist with the platform's cell models, at zero
# delay with the timing checks off
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
gls_command = tools/gate_sim.sh $(1) $(2) $(3) $(4) "$(GLS_CELL_DIR)" $(MACRO_SIM_FILELIST) \
  $(GLS_FILELIST) dv/tb/blm_tb.f
