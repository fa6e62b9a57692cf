SHELL := /bin/bash
BUILD := build

include tools/tools.mk

VERILATOR ?= verilator
SLANG ?= slang

# casts that some parameter values need are useless at others
SLANG_FLAGS := -q -Wextra -Wno-useless-cast -Werror

# Shipped builds, one top each, written LISTS:TOP or LISTS:TOP:PARAMS with
# file lists joined by '+' and parameters by ','. Lists under dv/ hold the
# bound checkers: lint reads them, synthesis lint leaves them out. A build
# whose top has no source file yet is skipped with a note. Every unit list
# rtl/<unit>/<unit>.f is a build with top gt_<unit>, the common library and
# the unit's checkers in dv/bind/<unit>.f if that exists.
empty :=
space := $(empty) $(empty)
comma := ,
COMMON := rtl/common.f+rtl/macros/macros.f+dv/bind/common.f
BIND_LISTS := $(subst $(space),+,$(wildcard dv/bind/*.f))
UNIT_LISTS := $(filter-out rtl/macros/% rtl/top/%,$(wildcard rtl/*/*.f))
unit_name = $(notdir $(basename $(1)))
unit_bind = $(wildcard dv/bind/$(call unit_name,$(1)).f)
unit_build = $(COMMON)+$(1)$(addprefix +,$(call unit_bind,$(1))):gt_$(call unit_name,$(1))

LINT_FILELISTS := \
  rtl/gt_top.f$(addprefix +,$(BIND_LISTS)):gt_top \
  $(foreach f,$(UNIT_LISTS),$(call unit_build,$(f))) \
  $(call unit_build,rtl/l1b/l1b.f):FIFO_DEPTH=4,RUN_QUEUE_DEPTH=2 \
  $(COMMON):gt_ram_sp \
  $(COMMON):gt_ram_sp:WIDTH=112,DEPTH=256,MACRO_WIDTH=128 \
  $(COMMON):gt_ram_sp:WIDTH=256,DEPTH=1024,MACRO_WIDTH=256 \
  $(COMMON):gt_ram_sp:WIDTH=300,DEPTH=200,MACRO_DEPTH=64,MACRO_WIDTH=256 \
  $(COMMON):gt_fifo_sync \
  $(COMMON):gt_fifo_sync:WIDTH=100,DEPTH=64 \
  $(COMMON):gt_fifo_sync:WIDTH=128,DEPTH=1024,ALMOST_FULL=1000 \
  $(COMMON):gt_secded_enc \
  $(COMMON):gt_secded_dec \
  $(COMMON):gt_secded_enc:DATA_W=104 \
  $(COMMON):gt_secded_dec:DATA_W=104 \
  $(COMMON):gt_crc16_w32 \
  $(COMMON):gt_crc16_w16 \
  $(COMMON):gt_crc32_w128 \
  $(COMMON):gt_crc32_w32 \
  $(COMMON):gt_rst_sync

build_lists = $(subst +, ,$(word 1,$(subst :, ,$(1))))
build_top = $(word 2,$(subst :, ,$(1)))
build_params = $(subst $(comma), ,$(word 3,$(subst :, ,$(1))))
build_ready = $(and $(shell find rtl -name '$(call build_top,$(1)).sv'),$(1))
BUILDS := $(foreach b,$(LINT_FILELISTS),$(call build_ready,$(b)))
SKIPPED := $(filter-out $(BUILDS),$(LINT_FILELISTS))

.PHONY: all lint lint-format test coverage coverage-report elab formal mutants mutant-proofs model regs synth gls equiv pnr pnr-unit pnr-ports clean
all: lint test elab

# every RTL file, the generated register package included, must equal the formatter's output
FORMAT_FILES = $(sort $(shell find rtl -name '*.sv'))

lint: lint-format
	@$(foreach b,$(SKIPPED),echo "lint: skipped $(b), no source for its top";)
	@set -e; $(foreach b,$(BUILDS), \
	  echo "lint $(b)"; \
	  $(VERILATOR) --lint-only -Wall --quiet --top-module $(call build_top,$(b)) \
	    $(addprefix -G,$(call build_params,$(b))) rtl/lint.vlt \
	    $(addprefix -F ,$(call build_lists,$(b))); \
	  $(SLANG) $(SLANG_FLAGS) --top $(call build_top,$(b)) \
	    $(addprefix -G ,$(call build_params,$(b))) \
	    $(addprefix -F ,$(call build_lists,$(b)));)

lint-format:
	@command -v $(firstword $(FORMAT)) > /dev/null || \
	  { echo "lint: the formatter $(firstword $(FORMAT)) is not installed"; exit 1; }
	@mkdir -p $(BUILD); status=0; \
	for file in $(FORMAT_FILES); do \
	  if ! $(FORMAT) $$file > $(BUILD)/formatted.sv; then \
	    echo "lint: the formatter failed on $$file"; status=1; \
	  elif ! cmp -s $$file $(BUILD)/formatted.sv; then \
	    echo "lint: $$file differs from the formatter's output"; status=1; fi; \
	done; \
	rm -f $(BUILD)/formatted.sv; \
	if [ $$status = 0 ]; then echo "lint: $(words $(FORMAT_FILES)) RTL files formatted"; fi; \
	exit $$status

elab:
	@$(foreach b,$(SKIPPED),echo "elab: skipped $(b), no source for its top";)
	@set -e; $(foreach b,$(BUILDS), \
	  echo "elab $(b)"; \
	  $(call elab_cmd,$(filter-out dv/%,$(call build_lists,$(b))),$(call build_top,$(b)),$(call build_params,$(b)));)

# SAVE_TIMES=1 writes the measured times of the runs into dv/times.tsv, which orders them
SAVE_TIMES ?=
save_times = $(if $(SAVE_TIMES),--save-times)

# ONLY=name[,name] runs only those tests
test:
	python3 dv/run.py $(if $(ONLY),--only $(ONLY)) $(save_times)

# SymbiYosys proofs of formal/proofs.py, ONLY=name[,name] runs a subset
formal:
	python3 formal/run.py $(if $(ONLY),--only $(ONLY)) $(save_times)

# the same tests under Verilator with line, branch and cover-point coverage, then the report;
# ONLY=name[,name] runs only those tests, and COVERAGE_JOBS sets how many run at once
COVERAGE_JOBS ?= $(shell nproc)
coverage:
	@status=0; \
	python3 dv/run.py --sim verilator -j $(COVERAGE_JOBS) $(if $(ONLY),--only $(ONLY)) $(save_times) || status=1; \
	python3 dv/coverage/report.py || status=1; \
	exit $$status

# the report alone, from the runs already in build/coverage
coverage-report:
	python3 dv/coverage/report.py

# one-line RTL faults of dv/mutants/mutants.tsv, all rows or those of
# MUTANT_UNITS="unit unit", with at most MUTANT_JOBS rows or proofs at once
MUTANT_UNITS ?=
MUTANT_JOBS ?=
mutants:
	python3 dv/mutants/run.py --units "$(MUTANT_UNITS)" $(if $(MUTANT_JOBS),-j $(MUTANT_JOBS)) $(save_times)

# survivors of the mutant table proved equivalent, listed in dv/mutants/proven.tsv
mutant-proofs:
	python3 dv/mutants/prove.py $(if $(MUTANT_JOBS),-j $(MUTANT_JOBS))

model:
	$(MAKE) -C model

# register package, C header and register manual from sw/gt_regs.yaml, the package formatted;
# REGS_ROOT writes them under another folder
regs:
	python3 sw/gen_regs.py --formatter "$(FORMAT)" $(if $(REGS_ROOT),--root $(REGS_ROOT))

# full-size synthesis at the slow corner with static timing at both corners, outside CI;
# SYN_MARGIN ps of the period are held back for the layout while a unit's netlist is built, and
# SYN_TOP_MARGIN for the full size, where at 550 ps a high-fanout setting register of gt_clu
# was left 40 ps short by the synthesis estimate, while its own unit layout meets setup
SYN_DIR := $(BUILD)/synth
SYN_MARGIN ?= 550
SYN_TOP_MARGIN ?= 650
STA ?= sta -no_init -no_splash -exit
CELL_MODELS := $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7/verilog/stdcell
synth:
	rm -rf $(SYN_DIR) && mkdir -p $(SYN_DIR)
	python3 syn/sources.py rtl/gt_top.f rtl/macros > $(SYN_DIR)/sources.lst
	$(call synth_cmd,gt_top,$(SYN_DIR),syn/gt_top.sdc,$(SYN_TOP_MARGIN)) > $(abspath $(SYN_DIR))/synth.log 2>&1
	for corner in slow fast; do \
	  STA_NETLIST=$(SYN_DIR)/gt_top.v STA_TOP=gt_top STA_SDC=syn/gt_top.sdc STA_CORNER=$$corner \
	  STA_RESET_REGISTER='u_rst_sync.release_q*' STA_RESET_FIRST='u_rst_sync.sync_q*' \
	    $(STA) syn/sta_corner.tcl > $(SYN_DIR)/sta_$$corner.log 2>&1 & done; wait
	python3 syn/report.py $(SYN_DIR)

$(SYN_DIR)/gt_top.v:
	$(MAKE) synth

# the synthesized netlist under the simulator: reset from X and one short test of each path,
# one at a time because each takes about 8 GB; ONLY=name[,name] runs only those
gls: $(SYN_DIR)/gt_top.v
	mkdir -p $(BUILD)/gls
	{ echo $(abspath $(SYN_DIR)/gt_top.v); ls $(CELL_MODELS)/asap7sc7p5t_*_RVT_*.v; \
	  echo $(CELL_MODELS)/empty.v; ls $(abspath rtl/macros)/*.sv; } > $(BUILD)/gls/netlist.f
	python3 dv/run.py -j 1 --only '$(or $(ONLY),gls_*)'

# equivalence of the synthesized netlist and the RTL
equiv: $(SYN_DIR)/gt_top.v
	$(call equiv_cmd,gt_top,$(SYN_DIR),$(BUILD)/equiv)

# layout of unit tops, one at a time, outside CI: synthesis, the stock flow to a routed
# design, the report check and the equivalence of the routed netlist (doc/layout.rst)
PNR_UNITS ?= tcd lrx tet ttx rin srp clu cal l1b csr evb bxa tpg met ldq
PNR_DIR := $(BUILD)/pnr
PNR_CONFIG := pnr/config.mk
PNR_SETTINGS ?=
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; done; \
	python3 pnr/check.py --equiv $(addprefix $(PNR_DIR)/,$(PNR_UNITS)) || status=1; \
	python3 pnr/ports.py --sta "$(PNR_EXE)" --flow-home $(FLOW_HOME) $(addprefix $(PNR_DIR)/,$(PNR_UNITS)) || status=1; exit $$status

# the port check alone on the layouts of PNR_UNITS already in the build folder, with the inputs
# of PORTS_RECEIVERS checked (every unit's if empty) and the other layouts as senders only
PORTS_RECEIVERS ?=
pnr-ports:
	python3 pnr/ports.py --sta "$(PNR_EXE)" --flow-home $(FLOW_HOME) \
	  $(if $(PORTS_RECEIVERS),--receivers "$(PORTS_RECEIVERS)") $(addprefix $(PNR_DIR)/,$(PNR_UNITS))

PNR_TOP = gt_$(PNR_UNIT)
PNR_UNIT_DIR = $(PNR_DIR)/$(PNR_UNIT)
PNR_RESULTS = $(abspath $(PNR_UNIT_DIR))/flow/results/asap7/$(PNR_TOP)/base
pnr-unit:
	rm -rf $(PNR_UNIT_DIR) && mkdir -p $(PNR_UNIT_DIR)/synth $(PNR_RESULTS)
	{ python3 syn/sources.py rtl/common.f rtl/macros; \
	  python3 syn/sources.py rtl/$(PNR_UNIT)/$(PNR_UNIT).f rtl/macros; } > $(PNR_UNIT_DIR)/synth/sources.lst
	$(call synth_cmd,$(PNR_TOP),$(PNR_UNIT_DIR)/synth,syn/gt_top.sdc,$(SYN_MARGIN)) \
	  > $(abspath $(PNR_UNIT_DIR))/synth/synth.log 2>&1
	cp $(PNR_UNIT_DIR)/synth/$(PNR_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/gt_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	date +%s > $(PNR_UNIT_DIR)/flow.start
	$(call pnr_flow_cmd,$(PNR_CONFIG),$(PNR_UNIT_DIR)/flow,$(PNR_RESULTS),PNR_TOP=$(PNR_TOP) \
	  PNR_NETLIST=$(abspath $(PNR_UNIT_DIR))/synth/$(PNR_TOP).v PNR_SDC=$(abspath syn/gt_top.sdc) \
	  $(PNR_SETTINGS)) > $(PNR_UNIT_DIR)/flow.log 2>&1
	date +%s > $(PNR_UNIT_DIR)/flow.end
	$(call equiv_netlist_cmd,$(PNR_TOP),$(PNR_UNIT_DIR)/synth,$(PNR_UNIT_DIR)/equiv,$(PNR_RESULTS)/6_final.v) \
	  > $(PNR_UNIT_DIR)/equiv.log 2>&1; tail -1 $(PNR_UNIT_DIR)/equiv.log
	python3 pnr/check.py --equiv $(PNR_UNIT_DIR)

clean:
	rm -rf $(BUILD)
