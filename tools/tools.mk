# Commands of the simulator, synthesis and equivalence tools, included by the Makefile.

IHP_STDCELL := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SLOW_LIB := $(IHP_STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
FAST_LIB := $(IHP_STDCELL)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
TECH_LEF := $(IHP_STDCELL)/lef/sg13g2_tech.lef

SIMULATOR := poppy
SYNTHESIS := gatesyn

# $(call sim_run,filelist,c_sources,top,seed,extra_words)
sim_run = $(SIMULATOR) sim --timescale 1ns/1ps -I rtl/include -f $(1) $(2) --top $(3) --seed $(4) $(5)

# $(call sim_define,name,value), a text macro for sim_run's extra words
sim_define = +define+$(1)=$(2)

# The simulator's own lines in a log, as Python regular expressions: an error (a failed
# assertion, $error or a fault in C code) and the start of the line of a $fatal, whose
# message follows it.
SIM_ERROR_LINE := ^(ERROR: |poppy: )
SIM_FATAL_LINE := ^FATAL: \S+:

# $(call sim_run_xinit,filelist,c_sources,top,seed,dut_module,extra_words)
sim_run_xinit = $(SIMULATOR) sim --timescale 1ns/1ps -I rtl/include -f $(1) $(2) --top $(3) --seed $(4) \
  --two-state=random:$(4) --two-state-module $(5) $(6)

# $(call elab_check,filelist,top,logfile)
elab_check = $(SYNTHESIS) lint --top $(2) --rules chip --no-latches -I rtl/include -f $(1) > $(3) 2>&1

# threads of a synthesis run
SYNTH_THREADS ?= $(shell nproc)

# $(call synth_run,filelist,top,sdc,netlist,report_dir,lanes)
synth_run = test -n "$(PDK_ROOT)" || { echo "PDK_ROOT must name the folder that holds ihp-sg13g2"; exit 1; }; \
  SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTHESIS) tools/synth.tcl $(2) $(1) $(3) $(4) $(5) $(6) > $(5)/synth.log 2>&1

# $(call synth_summary,report_dir[,top])
synth_summary = python3 tools/timing_summary.py $(1) $(if $(2),--top $(2))

# Netlist simulation with the kit's cell models, whose specify blocks are left out so that
# the cells switch at once. Registers start unknown unless the random start is asked for.
CELL_MODELS := $(IHP_STDCELL)/verilog/sg13g2_udp.v $(IHP_STDCELL)/verilog/sg13g2_stdcell.v

# $(call sim_run_netlist,filelist,netlist,c_sources,top,seed,extra_words)
sim_run_netlist = $(SIMULATOR) sim --timescale 1ns/1ps -nospecify -f $(1) $(2) $(addprefix -v ,$(CELL_MODELS)) $(3) \
  --top $(4) --seed $(5) $(6)

# $(call sim_run_netlist_random,filelist,netlist,c_sources,top,seed,extra_words), with the
# registers of the cell models starting from random values
sim_run_netlist_random = $(SIMULATOR) sim --timescale 1ns/1ps -nospecify -f $(1) $(2) $(addprefix -v ,$(CELL_MODELS)) $(3) \
  --top $(4) --seed $(5) -initreg random:$(5) $(6)

# layout and equivalence
LAYOUT_EXE := $(shell command -v laypnr)
EQUIV_CHECK := eqcheck
EQUIV_SLOTS = $(abspath $(BUILD))/equiv_slots

# $(call layout_synth,top,parameters,sdc,netlist,stages_dir,report_dir,threads,boxed_modules)
layout_synth = test -n "$(PDK_ROOT)" || { echo "PDK_ROOT must name the folder that holds ihp-sg13g2"; exit 1; }; \
  SYNTH_THREADS=$(7) $(SYNTHESIS) tools/synth_layout.tcl $(1) $(2) $(3) $(4) $(5) $(6) "$(8)" > $(6)/synth.log 2>&1

# $(call layout_join,netlist,top_and_part_netlists)
layout_join = python3 tools/equiv_parts.py --join $(1) $(2)

# $(call layout_run,unit,netlist,sdc,config,work_dir,cores)
# The netlist and SDC are placed as the flow's own synthesis results, and make is told
# they are up to date, so the flow starts at the floorplan.
layout_run = test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name OpenROAD-flow-scripts' flow folder"; exit 1; }; \
  test -x "$(LAYOUT_EXE)" || { echo "laypnr is not on PATH"; exit 1; }; \
  results=$(abspath $(5))/results/ihp-sg13g2/$(1)/base; mkdir -p $$results; \
  cp $(2) $$results/1_2_yosys.v; cp $(3) $$results/1_2_yosys.sdc; \
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath $(4)) WORK_HOME=$(abspath $(5)) FLOW_VARIANT=base \
    UNIT=$(1) UNIT_NETLIST=$(abspath $(2)) LAYOUT_CORES=$(6) OPENROAD_EXE=$(LAYOUT_EXE) \
    -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc \
    $(abspath $(5))/logs/ihp-sg13g2/$(1)/base/6_report.log > $(5)/flow.log 2>&1

# $(call equiv_parts,top,lanes,netlist,stages_dir,folder,budget_s,parts,open_parts,open_flow)
# The RTL against the synthesized netlist, one proof for each module synthesized apart
# (parts given as module:budget[:NAME=VALUE,..]), guided by the stages of its own run,
# and one for the top with those modules as boxes. Each
# proof has its folder with equiv.rc and equiv.time, and the parts file lists them. The
# kit's only flip-flop with a set is a scan cell, so a register that resets to 1 holds
# its complement, and the pairing allows that polarity. Parts named in open_parts are
# proved by the open flow's script in place of eqcheck. A box instance whose parameters
# differ from those of its part's entry refuses the whole unit before any proof runs.
equiv_parts = python3 tools/equiv_parts.py --unit $(1) --lanes $(2) --netlist $(3) --stages $(4) \
  --folder $(5) --budget $(6) --lib $(SLOW_LIB) --slots $(EQUIV_SLOTS) $(addprefix --part ,$(7)) \
  $(addprefix --open ,$(8)) $(if $(9),--open-flow $(9))

# $(call equiv_netlists,top,folder,budget_s)
# the synthesized netlist in/syn.v against the routed one in/net.v
equiv_netlists = printf '%s\n' "input_paths:" "  - ['in/syn.v']" "  - ['in/net.v']" \
  $(call equiv_common,$(1),$(3)) > $(2)/equiv.yaml && \
  $(call equiv_exec,$(2),$(3))

equiv_common = "verilog_design1_top: $(1)" "verilog_design2_top: $(1)" \
  "liberty_files: ['$(SLOW_LIB)']" "registers: paired" "polarity: either" "controls: plain" \
  "golden_x: free" "clock: ['clk']" "budget_wall_s: $(2)" "threads: 2" "report_json: equiv.json"

# The exit code and the time go to files, and the summary judges them. No more than two
# proofs run at once, whatever make's job count.
equiv_exec = python3 tools/equiv_parts.py --run $(1) --budget $(2) --slots $(EQUIV_SLOTS)
