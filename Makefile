# Makiling-NTT build and test targets. Tool-specific rules live in tools/flow.mk.

BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
PYTHON ?= python3

BUILDS := default dp1 nocarry layout
UNITS := mulmod bu twg spm swr agu crr jobq dma fstep
TOP_TESTS := $(shell cat dv/tests/top_tests.txt 2>/dev/null)


VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall +define+MK_LINT dv/lint/waivers.vlt
# Simulation binaries count line, branch and cover-point coverage, so the test
# run leaves the coverage files that make coverage merges. The unit
# testbenches are compiled without C++ optimization, which takes a fraction of
# the compile time and costs less run time than it saves. The top-level
# binaries compile their hot code at -O1: on an idle machine that took 15 %
# more compile time than -O0 and ran the large jobs of the layout build ten
# times faster (build 299 s, large_jobs 93 s, against 263 s and 963 s at
# -O0), while -O2 ran no faster and took four times as long to compile. The
# butterfly's unit testbench at -O1 did not compile in 50 minutes.
VERILATOR_SIM := $(VERILATOR) --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O1 --build-jobs $(JOBS) \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
  --coverage-line --coverage-user $(VERILATOR_SIM_EXTRA)
VERILATOR_TOP := $(subst OPT_FAST=-O0,OPT_FAST=-O1,$(VERILATOR_SIM))
COVERAGE_DIR := $(BUILD)/coverage

.PHONY: all lint test event-tests elab model fstep-model fstep-model-quick unit top-verilator coverage formal formal-deep mutants \
  unit-borders clean
all: lint test elab

include tools/flow.mk

# ---------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build, and on the step
# expander alone as a unit check
lint: $(addprefix lint-,$(BUILDS)) lint-fstep

LINT_EXTRA_dp1 := dv/lint/reduced.vlt
LINT_EXTRA_nocarry := dv/lint/reduced.vlt

lint-%:
	$(VERILATOR_LINT) $(LINT_EXTRA_$*) -f rtl/build_$*.f --top-module mk_engine
	$(SLANG) --quiet -f rtl/build_$*.f --top mk_engine

lint-fstep:
	$(VERILATOR_LINT) -f rtl/mk_fstep.f --top-module mk_fstep
	$(SLANG) --quiet -f rtl/mk_fstep.f --top mk_fstep

# ---------------------------------------------------------------------------
# Tests: reference model self-check, unit testbenches, the top-level tests of
# every build in the event simulator (rules in tools/flow.mk) and under
# Verilator for coverage, each from a random initial state, and the
# performance tests in the event simulator, which is far faster on the whole
# engine. Under Verilator the default build runs the whole list and the
# reduced builds the shorter list of dv/tests/reduced_tests.txt, which reaches
# the code that only they have. The default build also runs the jobs at
# N = 16,384 to 65,536 of dv/tests/large_tests.txt under Verilator, so those
# sizes count in coverage, and the performance tests among them are left out
# of the event simulator's run.
TOP_BUILDS := default dp1 nocarry
# Under Verilator the layout build runs the large-job list, so that coverage
# counts the chunk passes
VERILATOR_BUILDS := $(TOP_BUILDS) layout
TOP_JOBS ?= 4
REDUCED_TESTS := $(shell cat dv/tests/reduced_tests.txt 2>/dev/null)
LARGE_TESTS := $(shell cat dv/tests/large_tests.txt 2>/dev/null)
FSTEP_LIST := $(shell cat dv/tests/fstep_tests.txt 2>/dev/null)
PERF_TESTS := $(shell cat dv/tests/perf_tests.txt 2>/dev/null)

# The unit testbenches, the top-level Verilator binaries and the event
# simulator's lists run side by side, because each of them leaves cores idle
# (the Verilator front end is single-threaded)
EVENT_JOBS ?= 3

test: model fstep-model-quick
	$(MAKE) -j3 unit top-verilator event-tests
	mkdir -p $(COVERAGE_DIR)
	touch $(COVERAGE_DIR)/tests.done

event-tests:
	$(MAKE) top-event top-event-dp1 top-event-nocarry top-event-fstep perf-event TOP_JOBS=$(EVENT_JOBS) \
	  PERF_EVENT_TESTS="$(filter-out $(LARGE_TESTS),$(PERF_TESTS))"

$(BUILD)/venv/.done:
	$(PYTHON) -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/pip install --quiet galois
	touch $@

model: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/model/mk_model.py --self-check

# Four-step chunk schedule: every large job type against direct results at
# N1 = 256 and 4,096, the latter with chunks of N1 and of N1/4, and the cycle
# model of the chunk passes. The quick run in test checks N1 = 256 only and
# takes a few seconds.
fstep-model:
	$(PYTHON) dv/unit/agu/fstep_schedule.py

fstep-model-quick:
	$(PYTHON) dv/unit/agu/fstep_schedule.py --quick

# The unit testbenches build and run four at a time, sharing the compile jobs
UNIT_PARALLEL ?= 4

unit:
	$(MAKE) -j$(UNIT_PARALLEL) $(addprefix unit-,$(UNITS)) \
	  JOBS=$$(( $(JOBS) / $(UNIT_PARALLEL) > 0 ? $(JOBS) / $(UNIT_PARALLEL) : 1 ))

# The address generator's testbench replays vectors from the schedule model
# The address generator's testbench replays vectors from the schedule model.
# They depend on the model alone, so AGU_VECTORS may name a folder made
# earlier, as the mutation run does. A second testbench replays the chunk
# passes of large jobs from the four-step schedule model.
AGU_VECTORS ?=
agu_vectors = $(or $(AGU_VECTORS),$(abspath $(BUILD))/unit/agu/vec)

unit-agu: | $(BUILD)
	mkdir -p $(BUILD)/unit/agu
	$(if $(AGU_VECTORS),,$(PYTHON) dv/unit/agu/schedule.py --vectors $(agu_vectors) && touch $(agu_vectors)/.done)
	$(VERILATOR_SIM) -f dv/unit/agu/files.f --top-module tb_mk_agu -Mdir $(BUILD)/unit/agu -o sim \
	  >$(BUILD)/unit/agu.build.log 2>&1 || { tail -40 $(BUILD)/unit/agu.build.log; exit 1; }
	mkdir -p $(COVERAGE_DIR)/unit
	cd $(BUILD)/unit/agu && ./sim +vectors=$(agu_vectors) +seed=$(SEED) \
	  +verilator+coverage+file+$(abspath $(COVERAGE_DIR))/unit/agu.dat
	$(PYTHON) dv/unit/agu/chunk_vectors.py --agu $(abspath $(BUILD))/unit/agu-chunk/vec
	$(VERILATOR_SIM) -f dv/unit/agu/files_chunk.f --top-module tb_mk_agu_chunk -Mdir $(BUILD)/unit/agu-chunk \
	  -o sim >$(BUILD)/unit/agu-chunk.build.log 2>&1 || { tail -40 $(BUILD)/unit/agu-chunk.build.log; exit 1; }
	cd $(BUILD)/unit/agu-chunk && ./sim +chunk_vectors=$(abspath $(BUILD))/unit/agu-chunk/vec +seed=$(SEED) \
	  +verilator+coverage+file+$(abspath $(COVERAGE_DIR))/unit/agu-chunk.dat

# The twiddle generator's testbench checks the large-job factor forms against
# words that its vector generator computes from the four-step definitions
unit-twg: | $(BUILD)
	mkdir -p $(BUILD)/unit/twg $(COVERAGE_DIR)/unit
	$(PYTHON) dv/unit/twg/vectors.py $(BUILD)/unit/twg/vectors.txt --seed $(SEED)
	$(VERILATOR_SIM) -f dv/unit/twg/files.f --top-module tb_mk_twg -Mdir $(BUILD)/unit/twg -o sim \
	  >$(BUILD)/unit/twg.build.log 2>&1 || { tail -40 $(BUILD)/unit/twg.build.log; exit 1; }
	cd $(BUILD)/unit/twg && ./sim +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +vectors=vectors.txt +verilator+coverage+file+$(abspath $(COVERAGE_DIR))/unit/twg.dat

# Carry resolution's testbench runs at the usual store read latency, then with
# 3 and 17 more cycles and random jitter; the three coverage files are merged.
# Its products in chunks take their results from Python's integers.
CRR_READ_DELAYS := 0:0 3:4 17:8

unit-crr: | $(BUILD)
	mkdir -p $(BUILD)/unit/crr $(COVERAGE_DIR)/unit
	$(PYTHON) dv/unit/crr/chunked.py --seed $(SEED) --out $(abspath $(BUILD))/unit/crr/chunked.txt
	$(VERILATOR_SIM) -f dv/unit/crr/files.f --top-module tb_mk_crr -Mdir $(BUILD)/unit/crr -o sim \
	  >$(BUILD)/unit/crr.build.log 2>&1 || { tail -40 $(BUILD)/unit/crr.build.log; exit 1; }
	set -e; cd $(BUILD)/unit/crr && for delay in $(CRR_READ_DELAYS); do \
	  extra=$${delay%:*}; jitter=$${delay#*:}; \
	  ./sim +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) +read_extra=$$extra \
	    +read_jitter=$$jitter +chunk_vectors=chunked.txt +verilator+coverage+file+coverage-$$extra.dat; \
	done
	verilator_coverage --write $(abspath $(COVERAGE_DIR))/unit/crr.dat \
	  $(foreach delay,$(CRR_READ_DELAYS),$(BUILD)/unit/crr/coverage-$(firstword $(subst :, ,$(delay))).dat)

# The step expander's testbench runs at the default MaxLogN and at the layout
# build's, whose large jobs have 2^13 and 2^14 points. The default binary has
# the usual folder, so that a failed build is told from a failed test as for
# the other units; the two coverage files are merged.
FSTEP_LOG_NS := 16 12
fstep_dir = $(BUILD)/unit/fstep$(if $(filter 16,$(1)),,-$(1))

unit-fstep: | $(BUILD)
	mkdir -p $(COVERAGE_DIR)/unit
	set -e; $(foreach logn,$(FSTEP_LOG_NS),\
	  mkdir -p $(call fstep_dir,$(logn)); \
	  $(VERILATOR_SIM) -f dv/unit/fstep/files.f -GMaxLogN=$(logn) --top-module tb_mk_fstep \
	    -Mdir $(call fstep_dir,$(logn)) -o sim >$(call fstep_dir,$(logn)).build.log 2>&1 \
	    || { tail -40 $(call fstep_dir,$(logn)).build.log; exit 1; }; \
	  (cd $(call fstep_dir,$(logn)) && ./sim +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    +verilator+coverage+file+coverage.dat);)
	verilator_coverage --write $(abspath $(COVERAGE_DIR))/unit/fstep.dat \
	  $(foreach logn,$(FSTEP_LOG_NS),$(call fstep_dir,$(logn))/coverage.dat)

# The switcher's testbench also replays the chunk loads of large jobs from
# vectors of the four-step schedule model
unit-swr: | $(BUILD)
	mkdir -p $(BUILD)/unit/swr $(COVERAGE_DIR)/unit
	$(PYTHON) dv/unit/agu/chunk_vectors.py --swr $(abspath $(BUILD))/unit/swr/chunk
	$(VERILATOR_SIM) -f dv/unit/swr/files.f --top-module tb_mk_swr -Mdir $(BUILD)/unit/swr -o sim \
	  >$(BUILD)/unit/swr.build.log 2>&1 || { tail -40 $(BUILD)/unit/swr.build.log; exit 1; }
	cd $(BUILD)/unit/swr && ./sim +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +chunk_vectors=$(abspath $(BUILD))/unit/swr/chunk \
	  +verilator+coverage+file+$(abspath $(COVERAGE_DIR))/unit/swr.dat

unit-%: | $(BUILD)
	mkdir -p $(BUILD)/unit/$* $(COVERAGE_DIR)/unit
	$(VERILATOR_SIM) -f dv/unit/$*/files.f --top-module tb_mk_$* -Mdir $(BUILD)/unit/$* -o sim \
	  >$(BUILD)/unit/$*.build.log 2>&1 || { tail -40 $(BUILD)/unit/$*.build.log; exit 1; }
	cd $(BUILD)/unit/$* && ./sim +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(abspath $(COVERAGE_DIR))/unit/$*.dat

# The scratchpad's unit test on the RAM macros' models, at the default bank
# depth (2,048 words) and at the layout build's (128 words)
unit-spm-macros: | $(BUILD)
	for logn in 16 12; do \
	  mkdir -p $(BUILD)/unit/spm-macros-$$logn && \
	  $(VERILATOR_SIM) -f dv/unit/spm/files.f +define+MK_RAM_MACROS rtl/mk_ram_sp_macro.sv rtl/asap7/fakeram7_*.sv \
	    -GMaxLogN=$$logn --top-module tb_mk_spm -Mdir $(BUILD)/unit/spm-macros-$$logn -o sim \
	    >$(BUILD)/unit/spm-macros-$$logn.build.log 2>&1 || { tail -40 $(BUILD)/unit/spm-macros-$$logn.build.log; exit 1; }; \
	  (cd $(BUILD)/unit/spm-macros-$$logn && ./sim +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)) || exit 1; \
	done

# Checks of a unit testbench listed as known failures, as its plusargs
known_checks = $(shell awk '!/^\#/ && split($$1, name, ":") == 2 && name[1] == "$(1)" \
  { printf "+known_%s ", name[2] }' dv/tests/known_failures.txt)

# The DMA's unit test, with the large-job passes' lane and store runs taken
# from the schedule model
unit-dma: | $(BUILD)
	mkdir -p $(BUILD)/unit/dma $(COVERAGE_DIR)/unit
	$(PYTHON) dv/unit/dma/chunk_vectors.py $(BUILD)/unit/dma/chunk_vectors.txt
	$(VERILATOR_SIM) -f dv/unit/dma/files.f --top-module tb_mk_dma -Mdir $(BUILD)/unit/dma -o sim \
	  >$(BUILD)/unit/dma.build.log 2>&1 || { tail -40 $(BUILD)/unit/dma.build.log; exit 1; }
	cd $(BUILD)/unit/dma && ./sim +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  $(call known_checks,unit-dma) +verilator+coverage+file+$(abspath $(COVERAGE_DIR))/unit/dma.dat

# The DMA's unit test at the layout build's MaxLogN of 12, which runs a
# shorter sequence of its own
unit-dma-layout: | $(BUILD)
	mkdir -p $(BUILD)/unit/dma-layout
	$(PYTHON) dv/unit/dma/chunk_vectors.py $(BUILD)/unit/dma-layout/chunk_vectors.txt
	$(VERILATOR_SIM) -f dv/unit/dma/files.f -GMaxLogN=12 --top-module tb_mk_dma -Mdir $(BUILD)/unit/dma-layout -o sim \
	  >$(BUILD)/unit/dma-layout.build.log 2>&1 || { tail -40 $(BUILD)/unit/dma-layout.build.log; exit 1; }
	cd $(BUILD)/unit/dma-layout && ./sim +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# The DMA's unit test on the register-file macros' models, whose read slots
# are built from banks of 64 words
unit-dma-macros: | $(BUILD)
	mkdir -p $(BUILD)/unit/dma-macros
	$(PYTHON) dv/unit/dma/chunk_vectors.py $(BUILD)/unit/dma-macros/chunk_vectors.txt
	$(VERILATOR_SIM) -f dv/unit/dma/files.f +define+MK_RAM_MACROS rtl/mk_ram_2p_macro.sv rtl/asap7/fakeregfile_*.sv \
	  --top-module tb_mk_dma -Mdir $(BUILD)/unit/dma-macros -o sim \
	  >$(BUILD)/unit/dma-macros.build.log 2>&1 || { tail -40 $(BUILD)/unit/dma-macros.build.log; exit 1; }
	cd $(BUILD)/unit/dma-macros && ./sim +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  $(call known_checks,unit-dma)

# Top-level tests under Verilator: one binary per build, each built once and
# running the whole list TOP_JOBS tests at a time. The builds run side by side
# and share the compile jobs.
TOP_PARALLEL ?= 4

top-verilator:
	$(MAKE) -j$(TOP_PARALLEL) $(addprefix top-verilator-,$(VERILATOR_BUILDS)) \
	  JOBS=$$(( $(JOBS) / $(TOP_PARALLEL) > 0 ? $(JOBS) / $(TOP_PARALLEL) : 1 ))

# A test list given on the command line applies to every build. The long
# tests go first, so that a parallel run does not wait on one started last.
verilator_tests = $(if $(filter command line,$(origin TOP_TESTS)),$(TOP_TESTS),$(if $(filter default,$*),$(LARGE_TESTS) $(TOP_TESTS),$(if $(filter layout,$*),$(FSTEP_LIST),$(REDUCED_TESTS))))

top-verilator-%: $(BUILD)/venv/.done $(BUILD)/top/%/Vtb_top
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --seed $(SEED) --jobs $(TOP_JOBS) \
	  --files rtl/build_$*.f --coverage $(COVERAGE_DIR)/top-$* $(verilator_tests)

# A binary is rebuilt only when a file its lists name, an include or the
# compile options change. The options file leaves out the build jobs, which
# top-verilator sets from the number of builds.
f_sources = $(1) $(foreach entry,$(shell grep -v '^//' $(1)),$(if $(filter %.f,$(entry)),$(call f_sources,$(entry)),$(filter %.sv %.svh,$(entry))))
TOP_OPTIONS := $(filter-out --build-jobs $(JOBS),$(VERILATOR_TOP))

$(foreach build,$(VERILATOR_BUILDS),$(eval $(BUILD)/top/$(build)/Vtb_top: $(call f_sources,rtl/build_$(build).f)))

.PRECIOUS: $(BUILD)/top/%/options
$(BUILD)/top/%/options: FORCE
	@mkdir -p $(@D)
	@echo '$(TOP_OPTIONS)' | cmp -s - $@ || echo '$(TOP_OPTIONS)' >$@

$(BUILD)/top/%/Vtb_top: $(call f_sources,dv/tb/files.f) $(wildcard rtl/*.svh) $(BUILD)/top/%/options | $(BUILD)
	mkdir -p $(BUILD)/top/$*
	@start=$$(date +%s); \
	$(VERILATOR_TOP) -f rtl/build_$*.f -f dv/tb/files.f --top-module tb_top \
	  -Mdir $(BUILD)/top/$* -o Vtb_top >$(BUILD)/top/$*.build.log 2>&1 \
	  || { tail -40 $(BUILD)/top/$*.build.log; exit 1; }; \
	touch $@; \
	echo "top-verilator-$*: built in $$(( $$(date +%s) - start )) s"

# ---------------------------------------------------------------------------
# Coverage: merges the coverage files that make test leaves and prints the
# table per unit and the cover points. The tests run first only when their
# files are older than the sources.
COVERAGE_SOURCES := $(wildcard rtl/*.sv rtl/*.f dv/tb/* dv/unit/*/* dv/model/*.py dv/tests/*.txt)

coverage: $(COVERAGE_DIR)/tests.done
	$(PYTHON) dv/coverage/report.py --build $(BUILD) --builds "$(VERILATOR_BUILDS)" --units "$(UNITS)" \
	  --tests "$(LARGE_TESTS) $(TOP_TESTS)" --reduced-tests "$(REDUCED_TESTS)" --layout-tests "$(FSTEP_LIST)"

$(COVERAGE_DIR)/tests.done: $(COVERAGE_SOURCES)
	$(MAKE) unit top-verilator
	touch $@

# ---------------------------------------------------------------------------
# Mutation run: each row of dv/mutants/mutants.tsv is applied to a scratch copy
# of the tree and run against its unit test or top-event, with as many rows
# at once as there are cores. A survivor or time-out fails the target unless it
# is listed in dv/mutants/proved.tsv or dv/mutants/waivers.tsv.
MUT_JOBS ?= $(shell nproc)

mutants:
	MUT_BUILD=$(abspath $(BUILD))/mut MUT_JOBS=$(MUT_JOBS) AGU_VECTORS=$(abspath $(BUILD))/unit/agu/vec \
	  dv/mutants/run.sh

$(BUILD):
	mkdir -p $(BUILD)

FORCE:

# Proofs: make formal runs the CI set, make formal-deep the proofs listed in
# dv/formal/deep.txt, FORMAL_JOBS at a time. Each proof has its own time
# limit, and an undecided or timed-out proof fails. dv/formal/README.rst
# lists every proof with its depth and last result.
FORMAL_JOBS ?= 3

formal: | $(BUILD)
	nice bash dv/formal/run.sh $(CURDIR)/$(BUILD)/formal $(FORMAL_JOBS) ci

formal-deep: | $(BUILD)
	nice bash dv/formal/run.sh $(CURDIR)/$(BUILD)/formal $(FORMAL_JOBS) deep

# Logic depth of every signal between units, from the netlist of make synth
# BUILD_SEL=<build> (Synthesis and layout, section Unit borders)
unit-borders:
	test -s $(BUILD)/synth/$(BUILD_SEL)/mk_engine.v || { echo "no netlist: run make synth BUILD_SEL=$(BUILD_SEL)"; exit 1; }
	$(PYTHON) syn/unit_borders.py $(BUILD)/synth/$(BUILD_SEL)/mk_engine.v mk_engine $(SYN_LIBS) \
	  >$(BUILD)/synth/$(BUILD_SEL)/unit_borders.tsv
	@echo "open borders: $$(grep -c ^open $(BUILD)/synth/$(BUILD_SEL)/unit_borders.tsv)"
	@head -16 $(BUILD)/synth/$(BUILD_SEL)/unit_borders.tsv | column -t -s '	'

clean:
	rm -rf $(BUILD)
