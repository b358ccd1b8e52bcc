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

# $(call synth_summary,report_dir)
synth_summary = python3 tools/timing_summary.py $(1)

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
