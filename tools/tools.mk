# Command lines of the simulator (Poppy) and of synthesis lint (gatesyn).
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

.PHONY: sim-run
sim-run:
	$(SIM) --timescale 1ns/1ps -vpi $(SIM_VPI) \
	  $(addprefix -F ,$(SIM_FILELISTS)) \
	  $(addprefix -D,$(SIM_DEFINES)) \
	  $(addprefix -G,$(SIM_PARAMS)) \
	  --top $(SIM_TOP) --seed $(SIM_SEED) \
	  $(if $(SIM_TWO_STATE),--two-state=random:$(SIM_SEED) --two-state-module $(SIM_TWO_STATE)) \
	  $(SIM_PLUSARGS)

# synthesis lint: $(call elab_cmd,FILELISTS,TOP,PARAMS)
elab_cmd = gatesyn lint --top $(2) --rules chip --no-latches \
  $(addprefix -G ,$(3)) $(addprefix -F ,$(1))
