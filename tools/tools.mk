# Command lines of the simulator (Poppy), synthesis (gatesyn), equivalence (eqcheck), the
# router (laypnr) and the formatter (Verible).
# Included by the top Makefile, and run as `make -f tools/tools.mk sim-run`
# by dv/run.py inside each test folder.

# simulation with cocotb through the VPI library
SIM = poppy sim
SIM_VPI = $(shell cocotb-config --lib-name-path vpi icarus)

# set by dv/run.py: absolute file lists, top, defines and parameters as
# NAME=VALUE words, seed, the module started in random two-state, plusargs
SIM_FILELISTS ?=
SIM_TOP ?=
SIM_DEFINES ?=
SIM_PARAMS ?=
SIM_SEED ?= 1
SIM_TWO_STATE ?=
SIM_PLUSARGS ?=
SIM_GATE_LEVEL ?=

.PHONY: sim-run
sim-run:
	$(SIM) --timescale 1ns/1ps -vpi $(SIM_VPI) \
	  $(addprefix -F ,$(SIM_FILELISTS)) \
	  $(addprefix -D,$(SIM_DEFINES)) \
	  $(addprefix -G,$(SIM_PARAMS)) \
	  --top $(SIM_TOP) --seed $(SIM_SEED) \
	  $(if $(SIM_TWO_STATE),--two-state=random:$(SIM_SEED) --two-state-module $(SIM_TWO_STATE)) \
	  $(if $(SIM_GATE_LEVEL),$(GLS_SIM_FLAGS)) \
	  $(SIM_PLUSARGS)

# the formatter with its default options, printing the file named last in its formatted form
FORMAT = verible-verilog-format

# synthesis lint: $(call elab_cmd,FILELISTS,TOP,PARAMS)
elab_cmd = gatesyn lint --top $(2) --rules chip --no-latches \
  $(addprefix -G ,$(3)) $(addprefix -F ,$(1))

# synthesis of one top at the slow corner:
# $(call synth_cmd,TOP,OUT_DIR,SDC,MARGIN_PS) with OUT_DIR/sources.lst written beforehand
SYN_THREADS ?= $(shell nproc)
synth_cmd = cd $(2) && gatesyn $(abspath tools/synth.tcl) $(1) sources.lst $(abspath $(3)) . $(4) $(SYN_THREADS)

# equivalence of the synthesized netlist and the RTL:
# $(call equiv_cmd,TOP,SYN_DIR,OUT_DIR) writes the reference and the job, then proves
EQUIV_WALL_S ?= 3600
equiv_cmd = python3 $(abspath tools/equiv.py) --top $(1) --synth $(abspath $(2)) --out $(abspath $(3)) --wall $(EQUIV_WALL_S)

# equivalence of a routed netlist and the RTL, with the synthesis folder's sources and stages:
# $(call equiv_netlist_cmd,TOP,SYN_DIR,OUT_DIR,NETLIST)
equiv_netlist_cmd = $(call equiv_cmd,$(1),$(2),$(3)) --netlist $(abspath $(4))

# layout under the stock flow, with the router in place of openroad and the synthesized
# netlist already in the results folder, so the flow's own synthesis does not run:
# $(call pnr_flow_cmd,CONFIG,WORK_DIR,RESULTS_DIR,MAKE_VARIABLES)
FLOW_HOME ?= /opt/orfs/flow
PNR_EXE ?= $(shell command -v laypnr)
PNR_CORES ?= 4
pnr_flow_cmd = test -x "$(PNR_EXE)" && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) $(4) \
  -o $(abspath $(3))/1_2_yosys.v -o $(abspath $(3))/1_2_yosys.sdc finish

# gate-level simulation flags of the simulator: cell timing off, four states from X
GLS_SIM_FLAGS = -nospecify
