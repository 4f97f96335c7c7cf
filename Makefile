# ============================================================================
# Makefile : lint, elaboration, tests and mutants of ebl_hif
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
SHELL          := /bin/bash
PYTHON         ?= python3
VERILATOR      ?= verilator
SLANG          ?= slang
RUMUR          ?= rumur
SBY            ?= sby
CC             ?= cc
VENV           ?= build/venv
JOBS           ?= $(shell n=$$(nproc); echo $$(( n > 8 ? 8 : n )))

TOP            := ebl_hif
BUILDS         ?= default vf0 vf63 tlb32 tlb128 tag128
CHECKERS_F     := rtl/ebl_hif_chk.f
TB_F           ?= dv/tb/ebl_tb.f
TB_TOP         ?= tb_top
TB_TEST        ?= dv/tests/ebl_smoke.sv
TEST_LIST      ?= dv/tests/tests.txt
FULL_LIST      ?= dv/tests/tests_full.txt
MODEL_LIMIT_S  := 300
CI_STEPS       := lint test elab coverage formal mutants

# make ci runs its steps at once, longest first, and every step then takes
# its jobs from the one jobserver of JOBS slots. A step's own -j would start
# a second pool, so it is left out there.
CI_START       := coverage test mutants formal lint elab
CI_SHARED      ?=
STEP_JOBS       = $(if $(CI_SHARED),,-j$(1))

# Folders of each step, whose disk make ci samples and reports at its end
CI_DISK        := lint=build/lint test=build/test+build/sim-cache elab=build/elab \
                  coverage=build/coverage formal=build/formal mutants=build/mutants
CI_DISK_EVERY  ?= 5
step_folders    = $(subst +, ,$(patsubst $(1)=%,%,$(filter $(1)=%,$(CI_DISK))))

# Modules that synthesis lint must keep as black boxes (clock gate cell)
ELAB_BLACKBOX  ?=

# Synthesis: unit tops, then the whole block, at the slow corner
SYNTH_BUILD    ?= default
SYNTH_UNITS    ?= ebl_rx_parser ebl_func_mgr ebl_mmio ebl_msix ebl_err_log \
                  ebl_dma_req ebl_cpl_buf ebl_tlb ebl_ctx_cache ebl_walker \
                  ebl_inval ebl_tx_arb
SYNTH_WHOLE    ?= $(TOP)
SYNTH_JOBS     ?= $(shell n=$$(nproc); echo $$(( n > 8 ? 4 : (n + 1) / 2 )))
SYNTH_LIMIT_S  ?= 3600
SYNTH_SDC      ?= syn/ebl_hif.sdc
SYNTH_RTL_DEFINES := EBL_RAM_MACROS

PLATFORM_DIR   ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR  := $(PLATFORM_DIR)/lib/NLDM
SYNTH_STD_LIBS := $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_MACROS   := fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
SYNTH_TECH_LEFS := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
                  $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SYNTH_DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Layout: the block is synthesized once at a reduced build, and each unit
# is laid out on its own, smallest and timing-clean ones first.
PNR_PARAMETERS ?= NUM_VFS=3 TLB_ENTRIES=32 NUM_TAGS=128 RDBUF_BYTES=32768
PNR_UNITS      ?= ebl_func_mgr ebl_msix ebl_inval ebl_err_log ebl_rx_parser \
                  ebl_tlb ebl_tx_arb ebl_mmio ebl_ctx_cache ebl_walker \
                  ebl_dma_req ebl_cpl_buf
PNR_CONFIG     ?= syn/config.mk
PNR_CORES      ?= 4
PNR_LIMIT_S    ?= 5400
PNR_SETTINGS   ?=
# 8,874 port bits need about 570 um of edge, more than 40% utilization gives
PNR_SETTINGS_ebl_tx_arb ?= CORE_UTILIZATION=25
# Hold padding at flops fed from ports needs room, and the padding must not
# use up the setup slack that extraction takes later. Register files against
# the core edge leave M4 faults at their pins with a 10 um halo, so the units
# with most of them keep 20 um (the DMA requester 24 um, because 20 left M4
# faults at one of its register files), and the two largest also keep their
# macros 25 um inside the core edge. The descriptor store's logic crowds
# round its register files at 35% utilization, so the DMA requester is laid
# out at 25%. The register files of the units that let the macro placer set
# them are then moved onto the routing tracks, and the invalidation unit
# places its own by hand. The DMA requester also keeps M5 off the pin columns
# of its register files, because the router left end-of-line faults between
# the M5 stubs of two neighbouring pins there.
PNR_SETTINGS_ebl_dma_req ?= CORE_UTILIZATION=25 PLACE_DENSITY=0.55 SETUP_SLACK_MARGIN=30 \
                            EBL_MACRO_HALO=24 EBL_MACRO_INSET=25 \
                            POST_MACRO_PLACE_TCL=$(abspath syn/macro_tracks.tcl) \
                            PRE_GLOBAL_ROUTE_TCL=$(abspath syn/pin_strips.tcl)
PNR_SETTINGS_ebl_cpl_buf ?= CORE_UTILIZATION=35 PLACE_DENSITY=0.55 SETUP_SLACK_MARGIN=30 \
                            EBL_MACRO_HALO=20 EBL_MACRO_INSET=25 \
                            POST_MACRO_PLACE_TCL=$(abspath syn/macro_tracks.tcl)
PNR_SETTINGS_ebl_msix   ?= POST_MACRO_PLACE_TCL=$(abspath syn/macro_tracks.tcl)
PNR_SETTINGS_ebl_inval  ?= CORE_UTILIZATION=20 EBL_MACRO_HALO=20 \
                           MACRO_PLACEMENT_TCL=$(abspath syn/ebl_inval_macros.tcl)
# The MMIO target keeps every register in the layout synthesis, also those
# that are constant from reset on or that nothing reads, so that its proof
# against the RTL finds a partner for each. Its layout holds them through
# the floorplan step, which would remove the unread ones.
PNR_KEEP_REGISTERS      ?= ebl_mmio
PNR_SETTINGS_ebl_mmio   ?= PRE_FLOORPLAN_TCL=$(abspath syn/keep_registers.tcl) \
                           POST_FLOORPLAN_TCL=$(abspath syn/keep_registers.tcl)
PNR_LIMIT_S_ebl_dma_req  ?= 9000
PNR_LIMIT_S_ebl_cpl_buf  ?= 14400
PNR_EQUIV_LIMIT_S_ebl_dma_req ?= 7200
PNR_EQUIV_LIMIT_S_ebl_cpl_buf ?= 10800
PNR_GATE_TB    ?= rtl/pkg/ebl_pkg.sv -F rtl/ebl_macros.f -F dv/tb/ebl_tb.f \
                  syn/ebl_gate_check.sv dv/tests/ebl_smoke.sv

include tools/tools.mk

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
# $(call check,LABEL,LOG,COMMAND): one check; writes pass or fail to $@
define check
mkdir -p $(dir $@); \
if ( $(3) ) > $(2) 2>&1; then \
  echo pass > $@; echo "PASS  $(1)"; \
else \
  echo fail > $@; echo "FAIL  $(1)  ($(2))"$$'\n'"$$(tail -n 8 $(2) | sed 's/^/      /')"; \
fi
endef

# $(call summary,DIR,COUNT): counts the checks of DIR, fails on a failure,
# on none, and on fewer results than the COUNT checks started, because a
# check that could not write its result has not passed
define summary
passed=$$(grep -lx pass $(1)/*.result 2>/dev/null | wc -l); \
total=$$(ls $(1)/*.result 2>/dev/null | wc -l); \
[ $$total -ge $(or $(2),1) ] || total=$(or $(2),1); \
failed=$$(( total - passed )); [ $$total -gt 0 ] || failed=1; \
echo "$$passed $$failed" > $(1)/counts; \
echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
endef

need = for file in $(1); do test -f $$file || { echo "missing $$file"; exit 1; }; done

.PHONY: help lint elab test test-verilator coverage formal model mutants mutant-equiv vectors \
        ci synth pnr pnr-synth pnr-layout pnr-equiv pnr-gate pnr-report random-long perf-full \
        tool-versions clean FORCE

help:
	@echo "targets: lint elab test test-verilator coverage formal model mutants vectors ci"
	@echo "         synth pnr random-long perf-full tool-versions clean"

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint_command = $(call need,rtl/build_$*.f $(CHECKERS_F)) && \
  $(VERILATOR) --lint-only -Wall --top-module $(TOP) -F rtl/build_$*.f -F $(CHECKERS_F) && \
  $(SLANG) -q -Werror --top $(TOP) -F rtl/build_$*.f -F $(CHECKERS_F)

build/lint/%.result: FORCE
	@$(call check,lint $*,build/lint/$*.log,$(lint_command))

lint:
	@rm -rf build/lint
	+@$(MAKE) --no-print-directory -O $(call STEP_JOBS,$(JOBS)) $(BUILDS:%=build/lint/%.result)
	@$(call summary,build/lint,$(words $(BUILDS)))

# ----------------------------------------------------------------------------
# Synthesis lint
# ----------------------------------------------------------------------------
elab_command = $(ELAB_CHECK) --top $(TOP) --filelist rtl/build_$*.f \
  --record build/elab/$*.record.json $(ELAB_BLACKBOX:%=--blackbox %)

build/elab/%.result: FORCE
	@$(call check,elab $*,build/elab/$*.log,$(elab_command))

elab:
	@rm -rf build/elab
	+@$(MAKE) --no-print-directory -O $(call STEP_JOBS,$(JOBS)) $(BUILDS:%=build/elab/%.result)
	@$(call summary,build/elab,$(words $(BUILDS)))

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
# Tests of one source set share their compiled design through a folder of
# SIM_CACHE_DIR, which goes when the last of them ends, and one set is cached
# for every two job slots at most. TEST_ARGS=--keep-cache keeps the folders
# for reruns by hand. TEST_ARGS="--save-times dv/scripts/test_times.txt"
# renews the table of durations by which the runners order the tests.
SIM_CACHE_DIR  ?= build/sim-cache
TEST_ARGS      ?=

test:
	+@$(PYTHON) dv/scripts/run_tests.py --list $(TEST_LIST) --jobs $(JOBS) \
	  --cache $(SIM_CACHE_DIR) $(TEST_ARGS) $(TESTS)

# Long constrained-random runs, outside CI
RANDOM_SEEDS   ?= 101 102 103 104 105 106 107 108
RANDOM_CYCLES  ?= 600000

random-long:
	@mkdir -p build/random-long
	@for seed in $(RANDOM_SEEDS); do \
	  echo "ebl_random_long_$$seed default dv/tb/ebl_tb.f tb_top $$seed dv/tests/ebl_random.sv" \
	       "random=ebl_hif timeout=7200 +cycles=$(RANDOM_CYCLES) +watchdog=20000000"; \
	done > build/random-long/tests.txt
	@$(PYTHON) dv/scripts/run_tests.py --list build/random-long/tests.txt --out build/random-long \
	  --jobs $(JOBS)

# Full sizes of the measured targets, outside CI, with their figures at the end
perf-full:
	@status=0; $(PYTHON) dv/scripts/run_tests.py --list $(FULL_LIST) --out build/perf-full \
	  --jobs $(JOBS) $(TESTS) || status=$$?; \
	grep -h "^EBL_FIGURE" build/perf-full/*.log; exit $$status

# Warnings are printed but not fatal here: this build only shows that the
# testbench compiles for coverage, and the RTL is linted by the lint target.
test-verilator:
	@$(call need,rtl/build_default.f $(CHECKERS_F) $(TB_F) $(TB_TEST))
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j $(JOBS) \
	  --Mdir build/verilator --top-module $(TB_TOP) \
	  -F rtl/build_default.f -F $(CHECKERS_F) -F $(TB_F) $(TB_TEST)

# Proofs that surviving mutants are equivalent, outside CI
EQUIV_PROOFS := $(wildcard dv/mutants/equiv/*.ys)

mutant-equiv:
	@$(PYTHON) dv/mutants/run.py --copy-only
	@status=0; mkdir -p build/equiv; for proof in $(EQUIV_PROOFS); do \
	  id=$$(basename $$proof .ys); \
	  if yosys -q -l build/equiv/$$id.log $$proof > /dev/null 2>&1 && \
	     grep -q "Equivalence successfully proven" build/equiv/$$id.log; then \
	    echo "PASS  $$id equivalent"; \
	  else echo "FAIL  $$id  (build/equiv/$$id.log)"; status=1; fi; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# Every test of the list runs under Verilator with line, branch and cover
# point coverage. The top-level tests of a build share one binary. Builds
# and runs share COVER_JOBS job slots.
COVER_JOBS     ?= $(JOBS)

coverage:
	+@VERILATOR=$(VERILATOR) $(PYTHON) dv/cover/run_coverage.py --list $(TEST_LIST) \
	  --jobs $(COVER_JOBS) --out build/coverage $(TESTS)

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------
# One SymbiYosys job a proof, each with a prove task and a cover task that
# shows the property's trigger is reachable. A job passes only when both
# tasks pass, so a failed, undecided or timed-out proof fails its check.
FORMAL_PROOFS  := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_JOBS    ?= 2

formal_command = cd dv/formal && $(SBY) -f --prefix ../../build/formal/$* $*.sby && \
  grep -q "DONE (PASS" ../../build/formal/$*_prove/logfile.txt && \
  grep -q "DONE (PASS" ../../build/formal/$*_cover/logfile.txt

build/formal/%.result: FORCE
	@$(call check,formal $*,build/formal/$*.log,$(formal_command))

formal:
	@rm -rf build/formal; mkdir -p build/formal
	@test -n "$(FORMAL_PROOFS)" || echo fail > build/formal/none.result
	+@$(MAKE) --no-print-directory -O $(call STEP_JOBS,$(FORMAL_JOBS)) \
	  $(FORMAL_PROOFS:%=build/formal/%.result)
	@for proof in $(FORMAL_PROOFS); do \
	  grep -h "DONE\|summary: successful\|summary: engine_0 returned\|reached" \
	    build/formal/$${proof}_*/logfile.txt 2>/dev/null | sed "s/^/      /"; \
	done
	@$(call summary,build/formal,$(words $(FORMAL_PROOFS)))

# ----------------------------------------------------------------------------
# Protocol models
# ----------------------------------------------------------------------------
# Each model needs its own deadlock mode, so the models' runner is used
model:
	@dv/murphi/run_models.sh

# ----------------------------------------------------------------------------
# Mutants and vectors
# ----------------------------------------------------------------------------
# Under make ci the unchanged runs that decide a kill are the test step's
# own, because it runs the same tests on the same tree.
MUTANT_BASELINE = $(if $(and $(CI_SHARED),$(filter test,$(CI_START))),\
                    --baseline-from build/test --baseline-until build/ci/test.done)

mutants:
	+@$(PYTHON) dv/mutants/run.py --list $(TEST_LIST) --jobs $(JOBS) $(MUTANT_BASELINE) \
	  $(MUTANT_ARGS)

$(VENV)/ready:
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet cocotbext-pcie==0.2.16
	touch $@

vectors: $(VENV)/ready
	@mkdir -p build/vectors
	$(VENV)/bin/python dv/scripts/gen_tlp_vectors.py --out build/vectors/tlp_vectors.txt
	@diff -u dv/tests/cases/tlp_vectors.txt build/vectors/tlp_vectors.txt \
	  && echo "PASS  vectors match dv/tests/cases/tlp_vectors.txt" \
	  || { echo "FAIL  vectors differ from the committed ones"; exit 1; }

# ----------------------------------------------------------------------------
# Continuous integration
# ----------------------------------------------------------------------------
ci:
	@rm -rf build/ci; mkdir -p build/ci; rm -f $(CI_STEPS:%=build/%/counts) build/test/*.verdict
	@date +%s > build/ci/started
	+@$(PYTHON) dv/scripts/disk_use.py watch --out build/ci/disk.json --every $(CI_DISK_EVERY) \
	  $(foreach step,$(CI_STEPS),$(filter $(step)=%,$(CI_DISK))) & watcher=$$!; \
	  $(MAKE) --no-print-directory -j$(JOBS) $(CI_START:%=build/ci/%.done); status=$$?; \
	  kill $$watcher 2> /dev/null; wait $$watcher; exit $$status
	@for step in $(CI_STEPS); do \
	  echo "==== $$step"; cat build/ci/$$step.log 2>/dev/null || echo "no log of $$step"; \
	done
	@echo "steps took $$(( $$(date +%s) - $$(cat build/ci/started) )) s on $(JOBS) job slots"
	@$(PYTHON) dv/scripts/disk_use.py report --out build/ci/disk.json --every $(CI_DISK_EVERY)
	@passed=0; failed=0; \
	for step in $(CI_STEPS); do \
	  if [ -f build/$$step/counts ]; then read p f < build/$$step/counts; \
	  else echo "FAIL  $$step reported no result"; p=0; f=1; fi; \
	  echo "$$step: $$p passed, $$f failed"; \
	  passed=$$(( passed + p )); failed=$$(( failed + f )); \
	done; \
	echo "$$passed passed, $$failed failed" | tee build/ci/summary; [ $$failed -eq 0 ]

build/ci/%.done:
	+@echo "start $*"; start=$$(date +%s); \
	  $(MAKE) --no-print-directory $* CI_SHARED=1 > build/ci/$*.log 2>&1; \
	  left=$$(du -scm $(call step_folders,$*) 2>/dev/null | tail -n 1 | cut -f 1); \
	  echo "end   $* after $$(( $$(date +%s) - start )) s, $${left:-0} MB left in" \
	    "$(call step_folders,$*)"; touch $@

# ----------------------------------------------------------------------------
# Implementation
# ----------------------------------------------------------------------------
synth_command = $(SYNTH_UNIT) --top $* --filelist rtl/build_$(SYNTH_BUILD).f \
  --sdc $(SYNTH_SDC) --out build/synth/$* --limit $(SYNTH_LIMIT_S)

build/synth/%.result: FORCE
	@$(call check,synth $*,build/synth/$*.log,$(synth_command))

# The whole block is listed first, because it takes longest.
synth:
	@rm -rf build/synth; mkdir -p build/synth
	@test -d "$(PLATFORM_DIR)/lib" || { echo "FAIL  synth: no platform at '$(PLATFORM_DIR)'"; exit 1; }
	@$(MAKE) --no-print-directory -O -j$(SYNTH_JOBS) \
	  $(addprefix build/synth/,$(addsuffix .result,$(SYNTH_WHOLE) $(SYNTH_UNITS)))
	@echo; $(SYNTH_UNIT) --table build/synth $(SYNTH_WHOLE) $(SYNTH_UNITS) || true
	@echo; $(call summary,build/synth,$(words $(SYNTH_WHOLE) $(SYNTH_UNITS)))

# Layout steps; make pnr runs them all from a clean folder, one at a time.
build/pnr/synth.result: FORCE
	@$(call check,layout synthesis,build/pnr/synth.log,$(PNR_RUN) synth \
	  --filelist rtl/ebl_hif.f --sdc $(SYNTH_SDC) --out build/pnr/synth \
	  --parameters $(PNR_PARAMETERS) --units $(PNR_UNITS) \
	  --keep-registers $(PNR_KEEP_REGISTERS) --limit $(SYNTH_LIMIT_S))

build/pnr/%.layout.result: FORCE
	@$(call check,layout $*,build/pnr/$*.layout.log,$(PNR_RUN) layout --unit $* \
	  --synth build/pnr/synth --config $(PNR_CONFIG) --sdc $(SYNTH_SDC) \
	  --out build/pnr/$* --cores $(PNR_CORES) --limit $(or $(PNR_LIMIT_S_$*),$(PNR_LIMIT_S)) \
	  --settings $(PNR_SETTINGS) $(PNR_SETTINGS_$*))

build/pnr/%.equiv.result: FORCE
	@$(call check,equivalence $*,build/pnr/$*.equiv.log,$(PNR_RUN) equiv --unit $* \
	  --synth build/pnr/synth --layout build/pnr/$* --out build/pnr/equiv/$* \
	  --cores $(PNR_CORES) --limit $(or $(PNR_EQUIV_LIMIT_S_$*),$(PNR_LIMIT_S)))

build/pnr/gate.result: FORCE
	@$(call check,gate level,build/pnr/gate.log,$(PNR_RUN) gate --synth build/pnr/synth \
	  --out build/pnr/gate --parameters $(PNR_PARAMETERS) --sources "$(PNR_GATE_TB)")

pnr-synth: build/pnr/synth.result
pnr-layout: $(PNR_UNITS:%=build/pnr/%.layout.result)
pnr-equiv: $(PNR_UNITS:%=build/pnr/%.equiv.result)
pnr-gate: build/pnr/gate.result

pnr-report:
	@$(PYTHON) syn/pnr_report.py --dir build/pnr $(PNR_UNITS)

# Layout and then the proof of one unit
build/pnr/%.unit: FORCE
	@$(MAKE) --no-print-directory -j1 build/pnr/$*.layout.result build/pnr/$*.equiv.result

# The units run PNR_PARALLEL at a time, the largest first, so that the
# longest layout starts at once.
PNR_PARALLEL   ?= $(shell n=$$(( $$(nproc) / $(PNR_CORES) )); echo $$(( n > 0 ? n : 1 )))
PNR_ORDER       = $(filter $(PNR_UNITS),ebl_cpl_buf ebl_dma_req ebl_walker) \
                  $(filter-out ebl_cpl_buf ebl_dma_req ebl_walker,$(PNR_UNITS))

pnr:
	@test -d "$(PLATFORM_DIR)/lib" || { echo "FAIL  pnr: no platform at '$(PLATFORM_DIR)'"; exit 1; }
	@rm -rf build/pnr; mkdir -p build/pnr
	@git rev-parse HEAD > build/pnr/commit 2>/dev/null || echo unknown > build/pnr/commit
	@$(MAKE) --no-print-directory -j1 pnr-synth
	@$(MAKE) --no-print-directory -j$(PNR_PARALLEL) pnr-gate $(PNR_ORDER:%=build/pnr/%.unit)
	@$(MAKE) --no-print-directory pnr-report

tool-versions:
	@$(TOOL_VERSIONS); $(VERILATOR) --version; $(SLANG) --version; $(RUMUR) --version

clean:
	rm -rf build

FORCE:
