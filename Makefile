# ============================================================================
# Makefile : lint, test, elab, model and mutant targets
# ============================================================================

SHELL      := /bin/bash
TOP        ?= hv_top
UNITS      := $(basename $(notdir $(wildcard rtl/hv_*.f)))
VLT        := rtl/lint/verilator.vlt
JOBS       ?= $(shell nproc)
export TMPDIR ?= /tmp

.PHONY: all lint test elab model mutants perf clean

all: lint test elab

# Verilator -Wall and slang on every shipped build: the top and each unit
lint:
	@set -e; for u in $(UNITS); do \
	  echo "lint: verilator $$u"; \
	  verilator --lint-only -Wall -Irtl/include $(VLT) -f rtl/$$u.f --top-module $$u; \
	  echo "lint: slang $$u"; \
	  slang -q -Irtl/include -f rtl/$$u.f --top $$u; \
	done

test:
	python3 dv/run_tests.py --jobs $(JOBS)

elab:
	@set -e; for u in $(UNITS); do \
	  HV_TOP=$$u HV_FLIST=rtl/$$u.f yosys -q -c syn/elab.tcl -l build/elab_$$u.log > /dev/null \
	    || { tail -20 build/elab_$$u.log; exit 1; }; \
	  grep "elab: $$u clean" build/elab_$$u.log; \
	done

model:
	bash model/run.sh

mutants:
	python3 dv/mutants.py run --jobs $(JOBS)

# Conforming-set throughput, stage profile and scheduling runs, outside CI
PERF_JOBS ?= 3

perf:
	python3 dv/perf/run_perf.py --jobs $(PERF_JOBS)

clean:
	rm -rf build
