# Rules that call the synthesis tool and the event simulator.
# Included by the top-level Makefile.

GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab test-poppy top-event top-event-macros perf-event random-long edge-long formal-sim \
  top-event-fstep perf-large

# Elaboration check: the synthesis tool reads each build whole and refuses
# latches, combinational loops, undriven and multiply driven nets.
elab: $(addprefix elab-,$(BUILDS))

elab-%: | $(BUILD)
	mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top mk_engine --rules chip --no-latches -f rtl/build_$*.f \
	  >$(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; exit 1; }
	@tail -3 $(BUILD)/elab/$*.log

# The step expander on its own as well, as a unit check
elab: elab-fstep

elab-fstep: | $(BUILD)
	mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top mk_fstep --rules chip --no-latches -f rtl/mk_fstep.f \
	  >$(BUILD)/elab/fstep.log 2>&1 || { cat $(BUILD)/elab/fstep.log; exit 1; }
	@tail -3 $(BUILD)/elab/fstep.log

# The unit testbenches again under the event simulator, from a random start
test-poppy: $(addprefix poppy-unit-,$(UNITS))

poppy-unit-%: | $(BUILD)
	$(POPPY) sim -f dv/unit/$*/files.f --top tb_mk_$* --seed $(SEED) +seed=$(SEED) $(call known_checks,unit-$*)

# The twiddle generator's testbench takes its large-job vectors as under make unit-twg
poppy-unit-twg: | $(BUILD)
	mkdir -p $(BUILD)/unit/poppy-twg
	$(PYTHON) dv/unit/twg/vectors.py $(BUILD)/unit/poppy-twg/vectors.txt --seed $(SEED)
	$(POPPY) sim -f dv/unit/twg/files.f --top tb_mk_twg --seed $(SEED) +seed=$(SEED) \
	  +vectors=$(BUILD)/unit/poppy-twg/vectors.txt

# The address generator's testbenches replay the schedule model's vectors and
# the chunk passes of the four-step model, as under make unit-agu
poppy-unit-agu: | $(BUILD)
	mkdir -p $(BUILD)/unit/poppy-agu
	$(PYTHON) dv/unit/agu/schedule.py --vectors $(abspath $(BUILD))/unit/poppy-agu/vec
	$(POPPY) sim -f dv/unit/agu/files.f --top tb_mk_agu --seed $(SEED) +seed=$(SEED) \
	  +vectors=$(abspath $(BUILD))/unit/poppy-agu/vec
	$(PYTHON) dv/unit/agu/chunk_vectors.py --agu $(abspath $(BUILD))/unit/poppy-agu/chunk
	$(POPPY) sim -f dv/unit/agu/files_chunk.f --top tb_mk_agu_chunk --seed $(SEED) +seed=$(SEED) \
	  +chunk_vectors=$(abspath $(BUILD))/unit/poppy-agu/chunk

# The switcher's testbench also reads the chunk vectors of the four-step model
poppy-unit-swr: | $(BUILD)
	$(PYTHON) dv/unit/agu/chunk_vectors.py --swr $(abspath $(BUILD))/unit/swr/chunk
	$(POPPY) sim -f dv/unit/swr/files.f --top tb_mk_swr --seed $(SEED) +seed=$(SEED) \
	  +chunk_vectors=$(abspath $(BUILD))/unit/swr/chunk

# Carry resolution's chunked products take their results from a file of Python's
poppy-unit-crr: | $(BUILD)
	mkdir -p $(BUILD)/unit/crr-poppy
	$(PYTHON) dv/unit/crr/chunked.py --seed $(SEED) --out $(abspath $(BUILD))/unit/crr-poppy/chunked.txt
	$(POPPY) sim -f dv/unit/crr/files.f --top tb_mk_crr --seed $(SEED) +seed=$(SEED) \
	  +chunk_vectors=$(abspath $(BUILD))/unit/crr-poppy/chunked.txt

# Top-level tests in the event simulator, one compile and run per test. The
# engine starts from a random two-state value on the run's seed.
EVENT_SIM := $(POPPY) sim -Irtl -f {files} -f dv/tb/files.f --top tb_top --seed {seed} \
  --two-state=random:{seed} --two-state-module mk_engine +test={test} {plusargs}
TOP_JOBS ?= 4

top-event: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) $(TOP_TESTS)

# The performance list measures the cycle and bus figures; its tests fail on a
# missed target. PERF_EVENT_TESTS names a part of the list to run.
PERF_EVENT_TESTS ?=

perf-event: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) --list dv/tests/perf_tests.txt $(PERF_EVENT_TESTS)

# Large jobs, one and two sizes past MaxLogN, on the layout build (N = 8,192
# and 16,384), or those named in FSTEP_TESTS, and their performance tests at
# 2^18 points on the default build
FSTEP_TESTS ?=

top-event-fstep: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) --files rtl/build_layout.f --list dv/tests/fstep_tests.txt $(FSTEP_TESTS)

perf-large: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) --list dv/tests/perf_large_tests.txt

# Random job mix on the seeds of dv/tests/random_long.txt, outside CI
random-long: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) --list dv/tests/random_long.txt

# Arithmetic edge tests at the sizes too long for CI, outside CI
edge-long: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) --list dv/tests/edge_long.txt

# Reduced builds, on the whole list or the tests named in TOP_TESTS
top-event-%: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) --files rtl/build_$*.f $(TOP_TESTS)

# The two longer lists on a reduced build (random-long-dp1, edge-long-nocarry)
random-long-%: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) --files rtl/build_$*.f --list dv/tests/random_long.txt

edge-long-%: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) --files rtl/build_$*.f --list dv/tests/edge_long.txt

# The layout build with the RAM wrappers on the macros' simulation models
MACRO_MODELS := $(sort $(wildcard rtl/asap7/*.sv))

top-event-macros: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(subst -f {files},-f {files} $(MACRO_MODELS),$(EVENT_SIM))' \
	  --seed $(SEED) --jobs $(TOP_JOBS) --files rtl/build_layout_macros.f $(TOP_TESTS)

# The proof harnesses' properties as concurrent assertions, one run per harness
FORMAL_SIMS := agu backlog fstep jobq seq swr

formal-sim: $(addprefix formal-sim-,$(FORMAL_SIMS))

formal-sim-%: | $(BUILD)
	$(POPPY) sim -f dv/formal/$*/files.f --top tb_fv_$* --seed $(SEED)

# ---------------------------------------------------------------------------
# Synthesis at the slow corner of ASAP7 with the RVT cells alone, as the flow
# uses by default, and its barred cells. The RAM wrappers stay black boxes.
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS ?= $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_SDC ?= syn/mk_engine.sdc
SYN_THREADS ?= $(JOBS)
SYN_RUN = env SYN_LIBS='$(SYN_LIBS)' SYN_DONT_USE='$(SYN_DONT_USE)' SYN_THREADS=$(SYN_THREADS) RESET_UNTIMED=1 \
  $(GATESYN) tools/synth.tcl

# make synth BUILD_SEL=default|dp1|nocarry|layout; the run's time and peak memory go to time.txt
BUILD_SEL ?= default
SYN_TIME := /usr/bin/time -f 'elapsed_s %e peak_kib %M'

# A build is synthesized from the netlists of its laid-out units, each built
# alone as top against the port budgets of the constraints, with the
# settings of its layout run. The reference of the build, with those units as
# boxes named by their parameters, lists the unit runs. A wrapper with each
# unit's name, parameters and ports then stands for its RTL and instantiates
# the netlist of its parameters, which the whole run keeps as it is. The route
# of datapath 0 is kept apart too: built with the top, its select drove over a
# thousand loads through one gate. Datapath 1's feed, the store select and the
# DMA's chunk order hold the logic of the two top levels, which are left with
# wiring alone.
SYN_BUILD_KEEP := mk_agu mk_jobq mk_seq mk_fstep mk_mulmod mk_crr mk_spm mk_swr mk_bu mk_twg \
  mk_dma_rd mk_dma_wr mk_dma_issue mk_dma_unpack mk_dma_order mk_dp_route mk_dp1_route mk_store_select
# The no-carry build has no carry resolution to keep, and the one-datapath
# build no feed of datapath 1
SYN_BUILD_KEEP_nocarry := $(filter-out mk_crr,$(SYN_BUILD_KEEP))
SYN_BUILD_KEEP_dp1 := $(filter-out mk_dp1_route,$(SYN_BUILD_KEEP))
SYN_KEEP_LIST = $(or $(SYN_BUILD_KEEP_$(BUILD_SEL)),$(SYN_BUILD_KEEP))
SYN_CACHE_DIR ?= $(abspath $(BUILD))/synth/cache
SYN_KEPT_DIR = $(BUILD)/synth/kept
SYN_OUT = $(BUILD)/synth/$(BUILD_SEL)
# A unit run is made again when any source, the constraints or these rules change
SYN_KEPT_DEPS := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f) $(SYN_SDC) tools/synth.tcl tools/flow.mk
# Cell types whose counts in a unit may differ between its own run and the whole
# one: the whole run adds buffers and inverter pairs on output ports and on
# nets inside a unit that drive many pins, and it takes the kit's clock
# inverters (CKINVDC) for some of those inverters too
SYN_KEPT_ALLOW ?= ^(BUF|INV|CKINV|HB[0-9])

.PHONY: synth synth-kept synth-flat synth-units synth-builds
synth-kept: | $(BUILD)
	rm -rf $(SYN_KEPT_DIR)/$(BUILD_SEL)-boxes && mkdir -p $(SYN_KEPT_DIR)/$(BUILD_SEL)-boxes
	$(GATESYN) ref --top mk_engine $(addprefix --blackbox ,$(SYN_KEEP_LIST) mk_ram_sp mk_ram_2p) --boxes-by-parameters \
	  --ignore-assertions -f rtl/build_$(BUILD_SEL).f -o $(SYN_KEPT_DIR)/$(BUILD_SEL)-boxes/ref.v \
	  >$(SYN_KEPT_DIR)/$(BUILD_SEL)-boxes/ref.log 2>&1 || { tail -20 $(SYN_KEPT_DIR)/$(BUILD_SEL)-boxes/ref.log; exit 1; }
	$(PYTHON) syn/unit_wrappers.py runs $(SYN_KEPT_DIR)/$(BUILD_SEL)-boxes/ref.v.boxes $(SYN_KEEP_LIST) \
	  >$(SYN_KEPT_DIR)/$(BUILD_SEL).txt
	while read -r name module params; do \
	  $(MAKE) --no-print-directory $(SYN_KEPT_DIR)/$$name/done SYN_KEPT_TOP=$$module SYN_KEPT_PARAMS="$$params" || exit 1; \
	done <$(SYN_KEPT_DIR)/$(BUILD_SEL).txt

$(SYN_KEPT_DIR)/%/done: $(SYN_KEPT_DEPS)
	test -n '$(SYN_KEPT_TOP)' || { echo "$@ is made by make synth-kept"; exit 1; }
	rm -rf $(@D) && mkdir -p $(@D)
	$(SYN_TIME) -o $(@D)/time.txt env SYN_KEEP='$(SYN_KEEP_$(SYN_KEPT_TOP:mk_%=%))' SYN_CACHE=$(SYN_CACHE_DIR) \
	  $(SYN_RUN) $(SYN_KEPT_TOP) $(@D) $(SYN_SDC) rtl/mk_engine.f $(SYN_KEPT_PARAMS) \
	  >$(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }
	@bash tools/synth_summary.sh $(@D)
	touch $@

synth: synth-kept
	rm -rf $(SYN_OUT) && mkdir -p $(SYN_OUT)
	$(PYTHON) syn/unit_wrappers.py wrap --runs $(SYN_KEPT_DIR)/$(BUILD_SEL).txt --units $(SYN_KEPT_DIR) \
	  --files rtl/build_$(BUILD_SEL).f --out $(SYN_OUT)/wrap
	$(SYN_TIME) -o $(SYN_OUT)/time.txt env SYN_KEEP="$$(cat $(SYN_OUT)/wrap/keep.txt)" SYN_CACHE=$(SYN_CACHE_DIR) \
	  SYN_UNIT_REPORTS=1 $(SYN_RUN) mk_engine $(SYN_OUT) $(SYN_SDC) $(SYN_OUT)/wrap/files.f \
	  >$(SYN_OUT)/synth.log 2>&1 || { tail -20 $(SYN_OUT)/synth.log; exit 1; }
	@bash tools/synth_summary.sh $(SYN_OUT)
	@grep -h 'FLOW-040' $(SYN_OUT)/synth.log || { echo "no FLOW-040 estimate in $(SYN_OUT)/synth.log"; exit 1; }
	@bash tools/synth_paths.sh $(SYN_OUT)
	@$(PYTHON) tools/synth_misses.py $(SYN_OUT)
	$(PYTHON) syn/unit_wrappers.py compare --runs $(SYN_KEPT_DIR)/$(BUILD_SEL).txt --units $(SYN_KEPT_DIR) \
	  --netlist $(SYN_OUT)/mk_engine.v --allow '$(SYN_KEPT_ALLOW)' --out $(SYN_OUT)/kept_cells.tsv
	@grep -h 'FLOW-110' $(SYN_OUT)/synth.log || true
	@cat $(SYN_OUT)/time.txt

# The same build flat, as one module, into $(BUILD)/synth/<build>-flat/
synth-flat: | $(BUILD)
	mkdir -p $(BUILD)/synth/$(BUILD_SEL)-flat
	$(SYN_TIME) -o $(BUILD)/synth/$(BUILD_SEL)-flat/time.txt \
	  $(SYN_RUN) mk_engine $(BUILD)/synth/$(BUILD_SEL)-flat $(SYN_SDC) rtl/build_$(BUILD_SEL).f \
	  >$(BUILD)/synth/$(BUILD_SEL)-flat/synth.log 2>&1 || { tail -20 $(BUILD)/synth/$(BUILD_SEL)-flat/synth.log; exit 1; }
	@bash tools/synth_summary.sh $(BUILD)/synth/$(BUILD_SEL)-flat
	@cat $(BUILD)/synth/$(BUILD_SEL)-flat/time.txt

# Every build in turn, one at a time for memory
synth-builds:
	for build in $(BUILDS); do $(MAKE) synth BUILD_SEL=$$build || exit 1; done

# The unit runs of the default build, as make synth takes them
synth-units:
	$(MAKE) synth-kept BUILD_SEL=default
	@bash tools/synth_summary.sh $$(awk '{print "$(SYN_KEPT_DIR)/" $$1}' $(SYN_KEPT_DIR)/default.txt)

# The step expander from its own file list, since no build holds it yet
synth-unit-fstep: | $(BUILD)
	mkdir -p $(BUILD)/synth/units/mk_fstep
	$(SYN_RUN) mk_fstep $(BUILD)/synth/units/mk_fstep $(SYN_SDC) rtl/mk_fstep.f \
	  >$(BUILD)/synth/units/mk_fstep/synth.log 2>&1 || { tail -20 $(BUILD)/synth/units/mk_fstep/synth.log; exit 1; }
	@bash tools/synth_summary.sh $(BUILD)/synth/units/mk_fstep

synth-unit-%: | $(BUILD)
	mkdir -p $(BUILD)/synth/units/mk_$*
	$(SYN_RUN) mk_$* $(BUILD)/synth/units/mk_$* $(SYN_SDC) rtl/build_default.f \
	  >$(BUILD)/synth/units/mk_$*/synth.log 2>&1 || { tail -20 $(BUILD)/synth/units/mk_$*/synth.log; exit 1; }

# ---------------------------------------------------------------------------
# Layout of single units of the layout build: synthesis with its steps kept for
# the equivalence checker, then the stock flow on the router with syn/config.mk.
LAYPNR ?= laypnr
comma := ,
empty :=
space := $(empty) $(empty)
EQCHECK ?= eqcheck
# The DMA is laid out as its sub-units: the read path with its slot RAMs, the
# write path with the point packer, one load control and one unpacker, each
# of the two alike, and the chunk order. The two address generators differ by
# Index, so the second is a unit of its own (agu1), and the route of
# datapath 0 takes NumDatapaths from the engine, whose default differs from
# its own.
PNR_UNITS ?= agu agu1 jobq seq mulmod spm crr swr bu twg dma_issue dma_unpack dma_rd dma_wr dma_order fstep \
  dp_route dp1_route store_select
PNR_JOBS ?= $(JOBS)
PNR_DIR = $(abspath $(BUILD))/pnr/mk_$*
# RTL module of a unit not named mk_<unit>, and the parameters that the layout
# build gives a unit beyond those of its file list, as NAME=VALUE words
PNR_MODULE_agu1 := mk_agu
PNR_PARAMS_agu1 := Index=1
PNR_PARAMS_dp_route := NumDatapaths=2
pnr_module = $(or $(PNR_MODULE_$(1)),mk_$(1))
PNR_MODULE = $(call pnr_module,$*)
# The flow up to its final report; PNR_TARGET=finish also merges the GDS
PNR_TARGET ?= $(PNR_DIR)/logs/asap7/mk_$*/base/6_report.log
# Units with RAMs take their wrappers on the PDK's macros, and these macros
PNR_MACROS_spm := fakeram7_128x64
PNR_MACROS_crr := fakeregfile_32x46
PNR_MACROS_swr := fakeregfile_32x46
PNR_MACROS_twg := fakeregfile_32x46 fakeregfile_64x64
PNR_MACROS_dma_rd := fakeregfile_64x64
PNR_MACROS_dma_wr := fakeregfile_32x46
PNR_MACROS_dma_pack := fakeregfile_32x46
PNR_MACRO_LIBS = $(foreach m,$(PNR_MACROS_$*),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
# Units without the MaxLogN parameter read the sources without the build's setting
PNR_PLAIN_UNITS := mulmod bu crr swr twg dma_rd dma_wr dma_pack dma_order dp_route dp1_route store_select
pnr_files = $(or $(PNR_FILES_$(1)),$(if $(filter $(1),$(PNR_PLAIN_UNITS)),rtl/mk_engine,rtl/build_layout)$(if $(PNR_MACROS_$(1)),_macros).f)
PNR_FILES = $(call pnr_files,$*)
# The step expander is in no build yet, so it reads its own list at the layout build's MaxLogN
PNR_FILES_fstep := syn/mk_fstep_layout.f
# Units synthesized with these modules kept apart, each built once with the
# ports of its text, so that the netlist is proved module by module
SYN_KEEP_twg := mk_twg_base mk_twg_shift mk_twg_queue mk_twg_load
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(PNR_DIR) OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_JOBS) \
  PNR_TOP=$(PNR_MODULE) PNR_NAME=mk_$* PNR_NETLIST=$(PNR_DIR)/syn/$(PNR_MODULE).v PNR_MACROS='$(PNR_MACROS_$*)'

# Every unit in turn, one at a time for memory, on past a unit that fails, and
# then the summary of all. A unit fails on a failed or timed-out flow, and the
# summary on a missing report or a missed check. PNR_UNIT_TIMEOUT_S bounds
# each unit's synthesis and flow together, against a hung run. timeout puts
# the unit's run in a process group of its own, which an interrupt at the
# terminal does not reach, so the loop passes it on.
PNR_UNIT_TIMEOUT_S ?= 14400
PNR_CHECK_DIR = $(abspath $(BUILD))/pnr/units

.PHONY: pnr pnr-summary pnr-check-units
pnr: | $(BUILD)
	@failed=; \
	$(MAKE) --no-print-directory pnr-check-units || failed="$$failed unit-list"; \
	for unit in $(PNR_UNITS); do \
	  start=$$(date +%s); \
	  timeout $(PNR_UNIT_TIMEOUT_S) $(MAKE) --no-print-directory pnr-unit-$$unit & run=$$!; \
	  trap 'kill -TERM $$run 2>/dev/null; wait $$run; exit 130' INT TERM; \
	  wait $$run; status=$$?; \
	  trap - INT TERM; \
	  echo "mk_$$unit: exit $$status after $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -eq 124 ]; then echo "mk_$$unit: timed out after $(PNR_UNIT_TIMEOUT_S) s"; fi; \
	  if [ $$status -ne 0 ]; then failed="$$failed mk_$$unit"; fi; \
	done; \
	bash tools/pnr_summary.sh $(addprefix $(abspath $(BUILD))/pnr/mk_,$(PNR_UNITS)) || failed="$$failed summary"; \
	if [ -n "$$failed" ]; then echo "make pnr failed:$$failed"; exit 1; fi

pnr-summary:
	@bash tools/pnr_summary.sh $(addprefix $(abspath $(BUILD))/pnr/mk_,$(PNR_UNITS))

# The units of PNR_UNITS against the unit runs of the layout build, each
# module with the parameters that the build gives it
pnr-check-units: | $(BUILD)
	rm -rf $(PNR_CHECK_DIR) && mkdir -p $(PNR_CHECK_DIR)
	$(GATESYN) ref --top mk_engine $(addprefix --blackbox ,$(SYN_BUILD_KEEP) mk_ram_sp mk_ram_2p) --boxes-by-parameters \
	  --ignore-assertions -f rtl/build_layout.f -o $(PNR_CHECK_DIR)/ref.v \
	  >$(PNR_CHECK_DIR)/ref.log 2>&1 || { tail -20 $(PNR_CHECK_DIR)/ref.log; exit 1; }
	$(PYTHON) syn/unit_wrappers.py runs $(PNR_CHECK_DIR)/ref.v.boxes $(SYN_BUILD_KEEP) >$(PNR_CHECK_DIR)/layout.txt
	$(PYTHON) syn/layout_units.py $(PNR_CHECK_DIR)/layout.txt --files rtl/build_layout.f \
	  $(foreach unit,$(PNR_UNITS),--unit $(unit):$(call pnr_module,$(unit)):$(call pnr_files,$(unit)):$(subst $(space),$(comma),$(PNR_PARAMS_$(unit))))

pnr-unit-%: | $(BUILD)
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)/syn
	$(SYN_TIME) -o $(PNR_DIR)/syn/time.txt env SYN_STAGES=$(PNR_DIR)/syn/stages SYN_MACRO_LIBS='$(PNR_MACRO_LIBS)' \
	  SYN_KEEP='$(SYN_KEEP_$*)' \
	  $(SYN_RUN) $(PNR_MODULE) $(PNR_DIR)/syn $(SYN_SDC) $(PNR_FILES) $(PNR_PARAMS_$*) \
	  >$(PNR_DIR)/syn/synth.log 2>&1 || { tail -20 $(PNR_DIR)/syn/synth.log; exit 1; }
	$(SYN_TIME) -o $(PNR_DIR)/time.txt $(PNR_FLOW) $(PNR_TARGET) >$(PNR_DIR)/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/flow.log; exit 1; }
	@bash tools/pnr_summary.sh $(PNR_DIR)

# The flow again from the last stage it finished, on the same netlist, after a
# run was stopped (the machine's memory, say). The -o options keep the flow
# from starting over at its netlist.
pnr-resume-%: | $(BUILD)
	test -s $(PNR_DIR)/results/asap7/mk_$*/base/1_2_yosys.v || { echo "no layout run in $(PNR_DIR)"; exit 1; }
	$(SYN_TIME) -o $(PNR_DIR)/time_resume.txt $(PNR_FLOW) \
	  -o $(PNR_DIR)/results/asap7/mk_$*/base/1_2_yosys.v -o $(PNR_DIR)/results/asap7/mk_$*/base/1_2_yosys.sdc \
	  $(PNR_TARGET) >$(PNR_DIR)/flow_resume.log 2>&1 || { tail -30 $(PNR_DIR)/flow_resume.log; exit 1; }
	@bash tools/pnr_summary.sh $(PNR_DIR)

# Equivalence of each routed netlist with its RTL, in two proofs that chain:
# the synthesized netlist against the reference with the synthesis steps as
# hints, then the routed netlist against the synthesized one, which differ
# only by the flow's buffers, sizing and hold cells. Mode replace is one way
# (each power-up of the candidate acts as one of the golden), so the two make
# the routed netlist equal to the RTL. The first proof needs no layout and
# can start as soon as synthesis ends. Each job's inputs lie one folder
# below the checker's working folder, as it requires.
EQ_BUDGET_S ?= 1800
EQ_ROUTE_BUDGET_S ?= $(EQ_BUDGET_S)
EQ_THREADS ?= $(JOBS)
EQ_DIR = $(abspath $(BUILD))/pnr/mk_$*/eq
EQ_ROUTE_DIR = $(abspath $(BUILD))/pnr/mk_$*/eq_route
EQ_LIBS = [$(subst $(space),$(comma)$(space),$(patsubst %,'%',$(SYN_LIBS) $(PNR_MACRO_LIBS)))]
EQ_RUN = $(SYN_TIME) -o time.txt $(EQCHECK) --config job.yaml >eqcheck.log 2>&1; status=$$?; tail -5 eqcheck.log; \
  cat time.txt; echo "eqcheck mk_$* exit $$status"; test $$status -eq 0

.PHONY: equiv
equiv: $(addprefix equiv-unit-,$(PNR_UNITS))

equiv-unit-%:
	$(MAKE) equiv-syn-unit-$*
	$(MAKE) equiv-route-unit-$*

# The reference and the synthesized netlist
equiv-syn-unit-%: | $(BUILD)
	rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	cp $(PNR_DIR)/syn/$(PNR_MODULE).v $(EQ_DIR)/in/net.v
	cp -r $(PNR_DIR)/syn/stages $(EQ_DIR)/in/stages
	$(GATESYN) ref --top $(PNR_MODULE) $(addprefix -G ,$(PNR_PARAMS_$*)) $(addprefix --lib ,$(SYN_LIBS) $(PNR_MACRO_LIBS)) \
	  --ignore-assertions --findings $(EQ_DIR)/in/findings.txt \
	  -f $(PNR_FILES) -o $(EQ_DIR)/in/ref.v >$(EQ_DIR)/ref.log 2>&1 || { tail -20 $(EQ_DIR)/ref.log; exit 1; }
	printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(PNR_MODULE)'" "verilog_design2_top: '$(PNR_MODULE)'" "liberty_files: $(EQ_LIBS)" \
	  "mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk_i']" "hints: ['in/stages']" \
	  "threads: $(EQ_THREADS)" "budget_wall_s: $(EQ_BUDGET_S)" "report_json: report.json" >$(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && $(EQ_RUN)

# A unit whose synthesis keeps modules apart (SYN_KEEP_<unit>) is proved part
# by part instead: each kept module against its RTL with the kept modules
# below it as boxes, up to the top. Each part is name:instance path:RTL
# module:parameters, the top's path being '.', and the cover check then asks
# that every box of every proof is itself proved, with the same parameters,
# and that each proved module is still the one in the netlist.
EQ_PARTS_twg := top:.:mk_twg: load:g_load[0].u_load:mk_twg_load:FifoDepth=8,ClaimLatency=1 \
  base:g_lane[0].u_base:mk_twg_base: shift:g_lane[0].u_shift:mk_twg_shift: \
  queue:u_queue:mk_twg_queue:Depth=64,Latency=16,ClaimLatency=1 \
  load_queue:g_load[0].u_load/u_queue:mk_twg_queue:Depth=8,Latency=15,ClaimLatency=1
EQ_PART_BUDGET_S ?= 1200
EQ_PART_RSS_GB ?= 6
EQ_PARTS_DIR = $(abspath $(BUILD))/pnr/mk_$*/eq_parts

equiv-parts-%: | $(BUILD)
	test -s $(PNR_DIR)/syn/mk_$*.v || { echo "no netlist in $(PNR_DIR)/syn: run make pnr-unit-$*"; exit 1; }
	test -n '$(EQ_PARTS_$*)' || { echo "mk_$* has no parts"; exit 1; }
	rm -rf $(EQ_PARTS_DIR) && mkdir -p $(EQ_PARTS_DIR)
	$(SYN_TIME) -o $(EQ_PARTS_DIR)/time.txt sh -c 'set -f; status=0; for part in $(EQ_PARTS_$*); do \
	  set -- $$(echo "$$part" | tr ":" " "); \
	  env EQ_KEEP="$(SYN_KEEP_$*)" EQ_LIB_FILES="$(SYN_LIBS) $(PNR_MACRO_LIBS)" EQ_THREADS=$(EQ_THREADS) \
	    EQ_BUDGET_S=$(EQ_PART_BUDGET_S) EQ_RSS_GB=$(EQ_PART_RSS_GB) \
	    bash tools/equiv_part.sh $(EQ_PARTS_DIR)/$$1 $(PNR_DIR)/syn/mk_$*.v mk_$* "$$2" $$3 "$${4:-}" $(PNR_FILES) \
	    || status=1; \
	done; exit $$status' || { cat $(EQ_PARTS_DIR)/time.txt; exit 1; }
	python3 syn/netlist_part.py cover $(PNR_DIR)/syn/mk_$*.v --top mk_$* $(EQ_PARTS_DIR)/*/proved.json
	@cat $(EQ_PARTS_DIR)/time.txt

# The twiddle generator's synthesized netlist is proved by its parts. The
# route proof takes the box file of a part with no kept module below it,
# which declares no box because the RAM macros are library cells.
equiv-syn-unit-twg: equiv-parts-twg
	rm -rf $(abspath $(BUILD))/pnr/mk_twg/eq && mkdir -p $(abspath $(BUILD))/pnr/mk_twg/eq/in
	! grep -q '^module' $(abspath $(BUILD))/pnr/mk_twg/eq_parts/queue/in/ref.v.boxes
	cp $(abspath $(BUILD))/pnr/mk_twg/eq_parts/queue/in/ref.v.boxes $(abspath $(BUILD))/pnr/mk_twg/eq/in/ref.v.boxes

# The synthesized netlist and the routed one, both in the kit's cells
equiv-route-unit-%: | $(BUILD)
	test -s $(EQ_DIR)/in/ref.v.boxes || { echo "no reference in $(EQ_DIR): run make equiv-syn-unit-$*"; exit 1; }
	rm -rf $(EQ_ROUTE_DIR) && mkdir -p $(EQ_ROUTE_DIR)/in
	cp $(PNR_DIR)/syn/$(PNR_MODULE).v $(EQ_ROUTE_DIR)/in/syn.v
	cp $(PNR_DIR)/results/asap7/mk_$*/base/6_final.v $(EQ_ROUTE_DIR)/in/net.v
	cp $(EQ_DIR)/in/ref.v.boxes $(EQ_ROUTE_DIR)/in/boxes
	printf '%s\n' "input_paths:" "  - ['in/syn.v', 'in/boxes']" "  - ['in/net.v', 'in/boxes']" \
	  "verilog_design1_top: '$(PNR_MODULE)'" "verilog_design2_top: '$(PNR_MODULE)'" "liberty_files: $(EQ_LIBS)" \
	  "mode: replace" "golden_x: free" "clock: ['clk_i']" \
	  "threads: $(EQ_THREADS)" "budget_wall_s: $(EQ_ROUTE_BUDGET_S)" "report_json: report.json" >$(EQ_ROUTE_DIR)/job.yaml
	cd $(EQ_ROUTE_DIR) && $(EQ_RUN)

# ---------------------------------------------------------------------------
# Gate level: the synthesized netlist of the whole engine (layout build, from
# make synth BUILD_SEL=layout) with the kit's cell models, under the engine's
# name, in the event simulator from unknown register values.
GATE_NETLIST ?= $(BUILD)/synth/layout/mk_engine.v
GATE_TEST ?= int_mul_256_rand
GATE_THREADS ?= $(JOBS)
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM = $(POPPY) sim -nospecify --threads $(GATE_THREADS) -f dv/gate/files.f \
  $(abspath $(BUILD))/gate/mk_engine_gates.v $(ASAP7_CELL_MODELS)

.PHONY: gate-top gate-reset
$(BUILD)/gate/mk_engine_gates.v: $(GATE_NETLIST)
	mkdir -p $(BUILD)/gate
	test -s $< || { echo "no netlist at $<: run make synth BUILD_SEL=layout"; exit 1; }
	sed 's/^module mk_engine(/module mk_engine_gates(/' $< >$@
	grep -q '^module mk_engine_gates(' $@

gate-top: $(BUILD)/venv/.done $(BUILD)/gate/mk_engine_gates.v
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --files rtl/build_layout.f --seed $(SEED) \
	  --sim '$(GATE_SIM) -f dv/gate/top_files.f --top tb_top -GMaxLogN=12 --seed {seed} +test={test} {plusargs}' \
	  $(GATE_TEST)

gate-reset: $(BUILD)/gate/mk_engine_gates.v
	$(GATE_SIM) dv/gate/tb_gate_reset.sv --top tb_gate_reset --seed $(SEED) >$(BUILD)/gate/reset.log 2>&1; \
	  status=$$?; tail -20 $(BUILD)/gate/reset.log; grep -q '^gate reset: every control output known' $(BUILD)/gate/reset.log && test $$status -eq 0

# The flow's final report step again, after a change of syn/signoff.tcl
pnr-report-%:
	$(PNR_FLOW) do-6_report >$(PNR_DIR)/report.log 2>&1 || { tail -30 $(PNR_DIR)/report.log; exit 1; }
	@bash tools/pnr_summary.sh $(PNR_DIR)
