# ============================================================================
# Makefile : lint, test, elab, model, formal and mutant targets
# ============================================================================

SHELL      := /bin/bash
TOP        ?= hv_top
# hv_top first, because its lint and elaboration take longest
UNITS      := hv_top $(filter-out hv_top,$(basename $(notdir $(wildcard rtl/hv_*.f))))
VLT        := rtl/lint/verilator.vlt
JOBS       ?= $(shell nproc)
export TMPDIR ?= /tmp

.PHONY: all lint lint-format test regress elab model mutants formal perf synth synth-ram synth-top sta-top pnr clean

all: lint test elab

# Verible format check of the RTL, then Verilator -Wall and slang on
# every shipped build: the top and each unit
# The generated tables keep the layout that their generators write.
RTL_GEN    := rtl/estage/hv_cabad_init_tab.sv rtl/estage/hv_cavlc_tab_pkg.sv \
              rtl/estage/hv_mvp_recip.sv
RTL_SRC    := $(filter-out $(RTL_GEN),$(sort $(wildcard rtl/*/*.sv rtl/*/*.svh)))

lint:
	$(MAKE) --no-print-directory -O -j$(JOBS) lint-format $(addprefix lint-,$(UNITS))

lint-format:
	verible-verilog-format --flagfile=rtl/lint/verible.flags --verify --inplace $(RTL_SRC)

lint-%:
	@echo "lint: verilator $*"
	@verilator --lint-only -Wall -Irtl/include $(VLT) -f rtl/$*.f --top-module $*
	@echo "lint: slang $*"
	@slang -q -Irtl/include -f rtl/$*.f --top $*

test:
	python3 dv/run_tests.py --jobs $(JOBS) --coverage

# Line, branch and cover-point figures of the last test run. The tests run
# first only when no bench folder holds coverage data.
.PHONY: coverage

coverage:
	@ls build/test/*/*.cov.dat > /dev/null 2>&1 || $(MAKE) --no-print-directory test
	python3 dv/coverage.py --build build/test --out build/coverage

# Every test, with those of the [regress] sections of dv/*/tests.txt
regress:
	python3 dv/run_tests.py --regress --jobs $(JOBS)

# Each unit elaborates on its own, in parallel
elab:
	@mkdir -p build
	$(MAKE) --no-print-directory -O -j$(JOBS) $(addprefix elab-,$(UNITS))

elab-%:
	@mkdir -p build
	@HV_TOP=$* HV_FLIST=rtl/$*.f yosys -q -c syn/elab.tcl -l build/elab_$*.log > /dev/null \
	  || { tail -20 build/elab_$*.log; exit 1; }
	@grep "elab: $* clean" build/elab_$*.log

model:
	bash model/run.sh

mutants:
	python3 dv/mutants.py run --jobs $(JOBS)

# Formal proofs, one folder each under formal/, and the CABAD equivalence.
# The proofs run in parallel, and a failed, undecided or timed-out proof
# fails the target. Package constants are reduced to the proof sizes in a
# generated copy of each package under build/formal.
FORMAL_RUNS    := fifo.flop fifo.ram coefbuf r2d sptab sched mem estage_port mc
FORMAL_TIMEOUT ?= 290
FORMAL_PKGS    := build/formal/hv_pkg.sv build/formal/hv_sched_pkg.sv build/formal/hv_mc_pkg.sv
FORMAL_SIZES   := NUM_CTX=2 CTX_W=1 SP_ENTRIES=2 SP_TAG_W=1 E2R_DEPTH=2 COEF_SLOTS=2 COEF_SLOT_W=1 \
                  COEF_PER_MB=16 COEF_IDX_W=4 COEF_RD_ADDR_W=1 PIX_BEATS=2 AXI_ADDR_W=16
FORMAL_SCHED   := DEF_W=8 WQ_W=6
FORMAL_MC      := MC_SETS=2 MC_SET_W=1 MC_SEQ_W=3 MC_MARK_W=3 WQ_DEPTH=2 WIN_COLS=2 WIN_ROWS=9

formal:
	@rm -rf build/formal
	$(MAKE) --no-print-directory -O -j$(JOBS) formal-cabad $(addprefix formal-,$(FORMAL_RUNS))

build/formal/hv_pkg.sv: rtl/pkg/hv_pkg.sv formal/common/shrink_pkg.py
	@mkdir -p build/formal
	python3 formal/common/shrink_pkg.py $< $@ $(FORMAL_SIZES)

build/formal/hv_sched_pkg.sv: rtl/sched/hv_sched_pkg.sv formal/common/shrink_pkg.py
	@mkdir -p build/formal
	python3 formal/common/shrink_pkg.py $< $@ $(FORMAL_SCHED)

build/formal/hv_mc_pkg.sv: rtl/rstage/hv_mc_pkg.sv formal/common/shrink_pkg.py
	@mkdir -p build/formal
	python3 formal/common/shrink_pkg.py $< $@ $(FORMAL_MC)

formal-cabad:
	@mkdir -p build/formal
	@cd formal/cabad && timeout $(FORMAL_TIMEOUT) eqy -f -j $(JOBS) -d ../../build/formal/cabad \
	  hv_cabad_dual.eqy > ../../build/formal/cabad.log 2>&1 \
	  || { tail -5 build/formal/cabad.log 2>/dev/null; echo "formal: cabad FAIL"; exit 1; }
	@echo "formal: cabad PASS (eqy, combinational equivalence)"

# A run is FOLDER or FOLDER.TASK, with FOLDER/hv_*.sby the proof
formal-%: $(FORMAL_PKGS)
	@dir=$(firstword $(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	sby=$$(ls formal/$$dir/*.sby); \
	cd formal/$$dir && timeout $(FORMAL_TIMEOUT) sby -f -d ../../build/formal/$* \
	  $$(basename $$sby) $$task > ../../build/formal/$*.log 2>&1; code=$$?; cd ../..; \
	engine=$$(sed -n '/^\[engines\]/{n;p}' $$sby); \
	depth=$$(sed -n 's/^depth \([0-9]*\)/\1/p' $$sby); \
	if grep -q '^mode bmc' $$sby; then kind="bounded to depth $$depth"; else kind="unbounded"; fi; \
	if [ $$code -eq 0 ]; then echo "formal: $* PASS ($$engine, $$kind)"; \
	else grep -h "summary\|DONE" build/formal/$*.log | tail -4; \
	  echo "formal: $* FAIL ($$engine, $$kind, exit $$code)"; exit 1; fi

# Conforming-set throughput, stage profile and scheduling runs, outside CI.
# PERF_ARGS=--short leaves out the streams of 1920x1080 and larger.
PERF_JOBS ?= 3
PERF_ARGS ?=

perf:
	python3 dv/perf/run_perf.py --jobs $(PERF_JOBS) $(PERF_ARGS)

# Synthesis to ASAP7 at the slow corner and setup timing at 333 MHz, outside
# CI. The design is synthesized hierarchically: each unit on its own, then
# hv_top with the units as black boxes, and the whole netlist is timed
# together by OpenSTA.
SYN_UNITS   ?= hv_regs hv_sched hv_mem hv_bsfe hv_picmgr hv_mbsyn hv_cavlc hv_cabad hv_mvp \
               hv_iqit hv_intra hv_mc hv_dbf
SYN_JOBS    ?= 2
SYN_TIMEOUT ?= 3600
SYN_LIB     := build/syn/lib
ASAP7_LIB   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_KINDS  := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
               SIMPLE_RVT_SS_nldm_211120
CELL_LIBS   := $(patsubst %,$(SYN_LIB)/asap7sc7p5t_%.lib,$(CELL_KINDS)) \
               $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
RAM_LIBS    := $(patsubst %,$(ASAP7_LIB)/%.lib,fakeregfile_32x46 fakeregfile_64x64 \
               fakeregfile_128x64 fakeram_256x64)
SYN_ENV      = HV_OUT=build/syn/$(1) HV_TOP=$(1) HV_PERIOD_PS=3000 \
               HV_CELL_LIBS="$(CELL_LIBS)" HV_RAM_LIBS="$(RAM_LIBS)" \
               HV_SEQ_LIB=$(lastword $(CELL_LIBS))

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

# A unit that fails or runs out of time leaves its status, and the summary
# fails on it, so the other units are run to the end first
synth: $(CELL_LIBS) synth-ram
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	-$(MAKE) -k -j$(SYN_JOBS) $(addprefix synth-,$(SYN_UNITS))
	$(MAKE) synth-top
	$(MAKE) sta-top
	python3 syn/summary.py build/syn --top hv_top $(SYN_UNITS)

# One unit: synthesis, then timing of the unit alone
synth-%: $(CELL_LIBS)
	@rm -rf build/syn/$* && mkdir -p build/syn/$*
	@echo "running" > build/syn/$*/status.txt
	@start=$$(date +%s); \
	$(call SYN_ENV,$*) HV_FLIST=rtl/$*.f \
	  timeout $(SYN_TIMEOUT) yosys -q -c syn/synth.tcl -l build/syn/$*/synth.log > /dev/null; \
	code=$$?; echo $$(( $$(date +%s) - start )) > build/syn/$*/runtime.txt; \
	if [ $$code -eq 124 ]; then echo "timeout after $(SYN_TIMEOUT) s" > build/syn/$*/status.txt; \
	elif [ $$code -ne 0 ]; then echo "yosys exit $$code" > build/syn/$*/status.txt; fi; \
	if [ $$code -ne 0 ]; then tail -20 build/syn/$*/synth.log; exit 1; fi
	@$(call SYN_ENV,$*) sta -no_splash -exit syn/sta.tcl > build/syn/$*/sta.log 2>&1 \
	  || { echo "sta failed" > build/syn/$*/status.txt; tail -20 build/syn/$*/sta.log; exit 1; }
	@test -s build/syn/$*/paths.txt || { echo "synth: no timing report for $*"; exit 1; }
	@echo "done" > build/syn/$*/status.txt

# The top level with every unit as a black box. A unit without a netlist of
# its own is timed as a port-only stub.
synth-top: $(CELL_LIBS)
	@rm -rf build/syn/hv_top && mkdir -p build/syn/hv_top
	@start=$$(date +%s); \
	$(call SYN_ENV,hv_top) HV_FLIST=rtl/hv_top.f HV_BLACKBOX="$(SYN_UNITS)" \
	  timeout $(SYN_TIMEOUT) yosys -q -c syn/synth.tcl -l build/syn/hv_top/synth.log > /dev/null \
	  || { tail -20 build/syn/hv_top/synth.log; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > build/syn/hv_top/runtime.txt

# The whole design: the top-level netlist linked with the unit netlists
sta-top:
	@test -s build/syn/hv_top/hv_top.v || { echo "synth: no top-level netlist, run synth-top"; exit 1; }
	@rm -f build/syn/hv_top/units.txt build/syn/hv_top/paths.txt
	@netlists=""; for u in $(SYN_UNITS); do \
	  if grep -qx done build/syn/$$u/status.txt 2>/dev/null; then \
	    netlists="$$netlists build/syn/$$u/$$u.v"; echo "$$u netlist" >> build/syn/hv_top/units.txt; \
	  else \
	    netlists="$$netlists build/syn/hv_top/stub_$$u.v"; echo "$$u stub" >> build/syn/hv_top/units.txt; \
	  fi; \
	done; \
	$(call SYN_ENV,hv_top) HV_NETLISTS="$$netlists" sta -no_splash -exit syn/sta.tcl \
	  > build/syn/hv_top/sta.log 2>&1 || { tail -20 build/syn/hv_top/sta.log; exit 1; }
	@test -s build/syn/hv_top/paths.txt || { echo "synth: no timing report for hv_top"; exit 1; }

# Layout of each unit by the OpenROAD flow in FLOW_HOME, outside CI. The
# units run one after the other, at most one layout at a time on the
# machine, and a unit that fails leaves the others to run first. A unit
# past 40,000 cells runs at the sizes of its PNR_SIZES_<unit> line, which
# replace constants of hv_pkg in a copy under build/pnr, with the top
# parameters of its PNR_PARAMS_<unit> line, or part by part, each part a
# module of the unit read from the file list of PNR_FLIST_<part>.
PNR_UNITS ?= hv_cavlc hv_sched hv_regs hv_mbsyn hv_cabad \
             hv_mem_ctx hv_mem_rd hv_mem_rob hv_mem_wbuf hv_mem_wr \
             hv_picmgr_ctl hv_picmgr_dpb hv_picmgr_slot \
             hv_iqit_deq hv_iqit_pass hv_iqit_dc hv_iqit_tx4 hv_iqit_tx8 \
             hv_dbf_wb hv_dbf_prefetch hv_dbf_luma hv_dbf_chroma hv_dbf_filter hv_dbf_left \
             hv_dbf_nv12 hv_dbf_inq hv_dbf_geo hv_dbf_cmd hv_dbf_seq \
             hv_mc_front hv_mc_cache_tags hv_mc_fill hv_mc_cache_read hv_mc_cache_sweep \
             hv_mc_interp hv_mc_weight hv_mc_out hv_intra_ctl hv_intra_recon hv_intra_store \
             hv_mvp hv_mvp_ahead hv_mvp_bs hv_mvp_wr \
             hv_bsfe_bytes hv_bsfe_parse hv_bsfe_psbuf hv_bsfe_psmem hv_bsfe_spw hv_bsfe_ctl \
             hv_bsfe_save
PNR_NICE  ?= 10
# A layout past this many cells after the flow's synthesis is stopped there
PNR_MAX_CELLS := 40000

PNR_SIZES_hv_sched  := NUM_CTX=4 CTX_W=2
PNR_SIZES_hv_mem_rd := NUM_CTX=4 CTX_W=2
PNR_SIZES_hv_mem_wr := NUM_CTX=4 CTX_W=2

PNR_FLIST_hv_iqit_deq  := rtl/hv_iqit.f
PNR_FLIST_hv_iqit_pass := rtl/hv_iqit.f
PNR_FLIST_hv_iqit_dc   := rtl/hv_iqit.f
PNR_FLIST_hv_iqit_tx4  := rtl/hv_iqit.f
PNR_FLIST_hv_iqit_tx8  := rtl/hv_iqit.f
PNR_PARAMS_hv_iqit_tx4 := OUT_DELAY 8

PNR_FLIST_hv_mem_ctx     := rtl/hv_mem.f
PNR_FLIST_hv_mem_rd      := rtl/hv_mem.f
PNR_FLIST_hv_mem_rob     := rtl/hv_mem.f
PNR_FLIST_hv_mem_wbuf    := rtl/hv_mem.f
PNR_FLIST_hv_mem_wr      := rtl/hv_mem.f
PNR_FLIST_hv_picmgr_ctl  := rtl/hv_picmgr.f
PNR_FLIST_hv_picmgr_dpb  := rtl/hv_picmgr.f
PNR_FLIST_hv_picmgr_slot := rtl/hv_picmgr.f

PNR_FLIST_hv_dbf_luma     := rtl/hv_dbf.f
PNR_FLIST_hv_dbf_left     := rtl/hv_dbf.f
PNR_FLIST_hv_dbf_wb       := rtl/hv_dbf.f
PNR_FLIST_hv_dbf_prefetch := rtl/hv_dbf.f
PNR_FLIST_hv_dbf_chroma   := rtl/hv_dbf.f
PNR_FLIST_hv_dbf_filter   := rtl/hv_dbf.f
PNR_FLIST_hv_dbf_nv12     := rtl/hv_dbf.f
PNR_FLIST_hv_dbf_inq      := rtl/hv_dbf.f
PNR_FLIST_hv_dbf_geo      := rtl/hv_dbf.f
PNR_FLIST_hv_dbf_cmd      := rtl/hv_dbf.f
PNR_FLIST_hv_dbf_seq      := rtl/hv_dbf.f

PNR_FLIST_hv_mc_front       := rtl/hv_mc.f
PNR_FLIST_hv_mc_cache_tags  := rtl/hv_mc.f
PNR_FLIST_hv_mc_fill        := rtl/hv_mc.f
PNR_FLIST_hv_mc_cache_read  := rtl/hv_mc.f
PNR_FLIST_hv_mc_cache_sweep := rtl/hv_mc.f
PNR_FLIST_hv_mc_interp      := rtl/hv_mc.f
PNR_FLIST_hv_mc_weight      := rtl/hv_mc.f
PNR_FLIST_hv_mc_out         := rtl/hv_mc.f

PNR_FLIST_hv_intra_ctl   := rtl/hv_intra.f
PNR_FLIST_hv_intra_recon := rtl/hv_intra.f
PNR_FLIST_hv_intra_store := rtl/hv_intra.f

PNR_FLIST_hv_mvp_ahead := rtl/hv_mvp.f
PNR_FLIST_hv_mvp_bs    := rtl/hv_mvp.f
PNR_FLIST_hv_mvp_wr    := rtl/hv_mvp.f

PNR_FLIST_hv_bsfe_bytes := rtl/hv_bsfe.f
PNR_FLIST_hv_bsfe_parse := rtl/hv_bsfe.f
PNR_FLIST_hv_bsfe_psbuf := rtl/hv_bsfe.f
PNR_FLIST_hv_bsfe_psmem := rtl/hv_bsfe.f
PNR_FLIST_hv_bsfe_spw   := rtl/hv_bsfe.f
PNR_FLIST_hv_bsfe_ctl   := rtl/hv_bsfe.f
PNR_FLIST_hv_bsfe_save  := rtl/hv_bsfe.f

PNR_FLOW = nice -n $(PNR_NICE) $(MAKE) --no-print-directory -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(CURDIR)/build/pnr/$(1)/flow \
           HV_UNIT=$(1) HV_ROOT=$(CURDIR) HV_WORK=$(CURDIR)/build/pnr/$(1) \
           HV_PARAMS="$(PNR_PARAMS_$(1))"

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	-$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS))
	python3 syn/pnr/summary.py build/pnr $(PNR_UNITS)

# One unit: layout, checks of the routed result, then the netlist from X.
# The flow drops initial values silently and only warns on latches and
# combinational loops, so the unit passes make elab first.
pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@$(MAKE) --no-print-directory elab-$(basename $(notdir $(or $(PNR_FLIST_$*),rtl/$*.f)))
	@rm -rf build/pnr/$* && mkdir -p build/pnr/$*
	@echo "running" > build/pnr/$*/status.txt
	@if [ -n "$(PNR_SIZES_$*)" ]; then \
	  python3 formal/common/shrink_pkg.py rtl/pkg/hv_pkg.sv build/pnr/$*/hv_pkg.sv $(PNR_SIZES_$*); \
	fi
	@awk '/^-f /{ while ((getline line < $$2) > 0) print line; next } NF' \
	  $(or $(PNR_FLIST_$*),rtl/$*.f) \
	  | sed "s|^|$(CURDIR)/|" > build/pnr/$*/sources.txt
	@if [ -n "$(PNR_SIZES_$*)" ]; then \
	  sed -i "s|^$(CURDIR)/rtl/pkg/hv_pkg.sv$$|$(CURDIR)/build/pnr/$*/hv_pkg.sv|" build/pnr/$*/sources.txt; \
	fi
	@echo "pnr: $* layout (log build/pnr/$*/flow.log)"
	@/usr/bin/time -f "%e %M" -o build/pnr/$*/usage_synth.txt \
	  flock build/pnr/.layout $(call PNR_FLOW,$*) synth > build/pnr/$*/flow.log 2>&1 \
	  || { echo "flow failed" > build/pnr/$*/status.txt; tail -20 build/pnr/$*/flow.log; exit 1; }
	@cells=$$(awk '$$NF == "cells" { print $$1; exit }' \
	  build/pnr/$*/flow/reports/asap7/$*/base/synth_stat.txt 2>/dev/null); \
	if [ -z "$$cells" ]; then \
	  echo "synthesis cell count missing" > build/pnr/$*/status.txt; exit 1; \
	fi; \
	echo "pnr: $* $$cells cells after synthesis"; \
	if [ $$cells -gt $(PNR_MAX_CELLS) ]; then \
	  echo "over $(PNR_MAX_CELLS) cells ($$cells)" > build/pnr/$*/status.txt; exit 1; \
	fi
	@/usr/bin/time -f "%e %M" -o build/pnr/$*/usage.txt \
	  flock build/pnr/.layout $(call PNR_FLOW,$*) finish >> build/pnr/$*/flow.log 2>&1 \
	  || { echo "flow failed" > build/pnr/$*/status.txt; tail -20 build/pnr/$*/flow.log; exit 1; }
	@$(MAKE) --no-print-directory pnr-check-$*

# The checks and the gate-level test of the layout at hand
pnr-check-%:
	@rm -f build/pnr/$*/result.txt
	@$(call PNR_FLOW,$*) --silent run RUN_SCRIPT=$(CURDIR)/syn/pnr/check.tcl > build/pnr/$*/check.log 2>&1; \
	  cat build/pnr/$*/result.txt 2>/dev/null; \
	  grep -q "^pnr: $* clean" build/pnr/$*/result.txt 2>/dev/null \
	  || { echo "layout checks failed" > build/pnr/$*/status.txt; tail -20 build/pnr/$*/check.log; exit 1; }
	@$(MAKE) --no-print-directory gate-$* \
	  || { echo "gate-level test failed" > build/pnr/$*/status.txt; exit 1; }
	@echo "done" > build/pnr/$*/status.txt

# The routed netlist on the cell and macro models, started from X. The
# macros run on the models of syn/sim, because those of the platform do
# not compile in Icarus.
GATE_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v \
              $(wildcard syn/sim/fake*.sv)

# GATE_NETLIST names another netlist of the unit, such as that of make synth
gate-%:
	@netlist=$(or $(GATE_NETLIST),build/pnr/$*/flow/results/asap7/$*/base/6_final.v); \
	test -s $$netlist || { echo "gate: no netlist $$netlist"; exit 1; }; \
	rm -rf build/pnr/$*/gate && mkdir -p build/pnr/$*/gate; \
	python3 dv/gate/reset_bench.py $$netlist $* build/pnr/$*/gate/hv_gate_tb.v || exit 1; \
	iverilog -g2012 -s hv_gate_tb -o build/pnr/$*/gate/sim $(GATE_MODELS) $$netlist \
	  build/pnr/$*/gate/hv_gate_tb.v > build/pnr/$*/gate/build.log 2>&1 \
	  || { tail -20 build/pnr/$*/gate/build.log; exit 1; }
	@timeout 600 vvp -n build/pnr/$*/gate/sim > build/pnr/$*/gate/run.log 2>&1; \
	  grep "^gate:" build/pnr/$*/gate/run.log | head -20; \
	  grep -q "^gate: $* PASS" build/pnr/$*/gate/run.log

clean:
	rm -rf build
