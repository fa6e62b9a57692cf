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

.PHONY: all lint test coverage coverage-report elab mutants mutant-proofs model regs clean
all: lint test elab

lint:
	@$(foreach b,$(SKIPPED),echo "lint: skipped $(b), no source for its top";)
	@set -e; $(foreach b,$(BUILDS), \
	  echo "lint $(b)"; \
	  $(VERILATOR) --lint-only -Wall --quiet --top-module $(call build_top,$(b)) \
	    $(addprefix -G,$(call build_params,$(b))) rtl/lint.vlt \
	    $(addprefix -F ,$(call build_lists,$(b))); \
	  $(SLANG) $(SLANG_FLAGS) --top $(call build_top,$(b)) \
	    $(addprefix -G ,$(call build_params,$(b))) \
	    $(addprefix -F ,$(call build_lists,$(b)));)

elab:
	@$(foreach b,$(SKIPPED),echo "elab: skipped $(b), no source for its top";)
	@set -e; $(foreach b,$(BUILDS), \
	  echo "elab $(b)"; \
	  $(call elab_cmd,$(filter-out dv/%,$(call build_lists,$(b))),$(call build_top,$(b)),$(call build_params,$(b)));)

# ONLY=name[,name] runs only those tests
test:
	python3 dv/run.py $(if $(ONLY),--only $(ONLY))

# the same tests under Verilator with line, branch and cover-point coverage, then the report;
# ONLY=name[,name] runs only those tests, and COVERAGE_JOBS sets how many run at once
COVERAGE_JOBS ?= $(shell nproc)
coverage:
	@status=0; \
	python3 dv/run.py --sim verilator -j $(COVERAGE_JOBS) $(if $(ONLY),--only $(ONLY)) || status=1; \
	python3 dv/coverage/report.py || status=1; \
	exit $$status

# the report alone, from the runs already in build/coverage
coverage-report:
	python3 dv/coverage/report.py

# one-line RTL faults of dv/mutants/mutants.tsv, all rows or those of
# MUTANT_UNITS="unit unit"
MUTANT_UNITS ?=
mutants:
	python3 dv/mutants/run.py --units "$(MUTANT_UNITS)"

# survivors of the mutant table proved equivalent, listed in dv/mutants/proven.tsv
mutant-proofs:
	python3 dv/mutants/prove.py

model:
	$(MAKE) -C model

# register package, C header and register manual from sw/gt_regs.yaml
regs:
	python3 sw/gen_regs.py

clean:
	rm -rf $(BUILD)
