# ============================================================================
# Makefile : lint, test, elab, model and mutant targets
# ============================================================================

SHELL      := /bin/bash
TOP        ?= hv_top
UNITS      := $(basename $(notdir $(wildcard rtl/hv_*.f)))
VLT        := rtl/lint/verilator.vlt
JOBS       ?= $(shell nproc)
export TMPDIR ?= /tmp

.PHONY: all lint test elab model mutants perf synth synth-ram clean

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

# Synthesis to ASAP7 at the slow corner and setup timing at 333 MHz, outside
# CI. Each unit is synthesized and timed on its own by the same scripts.
SYN_UNITS  ?= hv_bsfe hv_picmgr hv_cabad hv_cavlc hv_mvp hv_iqit hv_intra hv_mc \
              hv_dbf hv_mem hv_sched hv_regs
SYN_JOBS   ?= 3
SYN_LIB    := build/syn/lib
ASAP7_LIB  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_KINDS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
              SIMPLE_RVT_SS_nldm_211120
CELL_LIBS  := $(patsubst %,$(SYN_LIB)/asap7sc7p5t_%.lib,$(CELL_KINDS)) \
              $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
RAM_LIBS   := $(patsubst %,$(ASAP7_LIB)/%.lib,fakeregfile_32x46 fakeregfile_64x64 \
              fakeregfile_128x64 fakeram_256x64)
SYN_ENV     = HV_TOP=$* HV_OUT=build/syn/$* HV_PERIOD_PS=3000 \
              HV_CELL_LIBS="$(CELL_LIBS)" HV_RAM_LIBS="$(RAM_LIBS)"

$(SYN_LIB)/%.lib: $(ASAP7_LIB)/%.lib.gz
	@mkdir -p $(SYN_LIB)
	gunzip -c $< > $@

# The RAM wrappers on the macro models against a reference array
synth-ram:
	@mkdir -p build/syn/ram
	verilator --binary --timing -O1 -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	  +define+HV_ASAP7 syn/sim/fake*.sv rtl/common/hv_ram_1r1w.sv rtl/common/hv_ram_1p.sv \
	  syn/sim/tb_ram_macros.sv --top-module tb_ram_macros -Mdir build/syn/ram -o tb_ram_macros \
	  > build/syn/ram/build.log 2>&1 || { tail -20 build/syn/ram/build.log; exit 1; }
	build/syn/ram/tb_ram_macros +verilator+rand+reset+2 > build/syn/ram/run.log
	grep "^RESULT: [1-9][0-9]* passed, 0 failed" build/syn/ram/run.log

synth: $(CELL_LIBS) synth-ram
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(MAKE) -j$(SYN_JOBS) $(addprefix synth-,$(SYN_UNITS))
	python3 syn/summary.py build/syn $(SYN_UNITS)

synth-%: $(CELL_LIBS)
	@mkdir -p build/syn/$*
	$(SYN_ENV) HV_FLIST=rtl/$*.f HV_SEQ_LIB=$(lastword $(CELL_LIBS)) \
	  yosys -q -c syn/synth.tcl -l build/syn/$*/synth.log > /dev/null \
	  || { tail -20 build/syn/$*/synth.log; exit 1; }
	$(SYN_ENV) sta -no_splash -exit syn/sta.tcl > build/syn/$*/sta.log 2>&1 \
	  || { tail -20 build/syn/$*/sta.log; exit 1; }
	@test -s build/syn/$*/paths.txt || { echo "synth: no timing report for $*"; exit 1; }

clean:
	rm -rf build
