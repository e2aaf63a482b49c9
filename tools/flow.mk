# Rules that call the synthesis tool and the event simulator.
# Included by the top-level Makefile.

GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab test-poppy top-event perf-event

# Elaboration check: the synthesis tool reads each build whole and refuses
# latches, combinational loops, undriven and multiply driven nets.
elab: $(addprefix elab-,$(BUILDS))

elab-%: | $(BUILD)
	mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top mk_engine --rules chip --no-latches -f rtl/build_$*.f \
	  >$(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; exit 1; }
	@tail -3 $(BUILD)/elab/$*.log

# The unit testbenches again under the event simulator, from a random start
test-poppy: $(addprefix poppy-unit-,$(UNITS))

poppy-unit-%: | $(BUILD)
	$(POPPY) sim -f dv/unit/$*/files.f --top tb_mk_$* --seed $(SEED) +seed=$(SEED)

# Top-level tests in the event simulator, one compile and run per test. The
# engine starts from a random two-state value on the run's seed.
EVENT_SIM := $(POPPY) sim -Irtl -f {files} -f dv/tb/files.f --top tb_top --seed {seed} \
  --two-state=random:{seed} --two-state-module mk_engine +test={test} {plusargs}
TOP_JOBS ?= 4

top-event: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) $(TOP_TESTS)

# The performance list measures the cycle and bus figures; its tests fail on a missed target
perf-event: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) --list dv/tests/perf_tests.txt

# Reduced builds
top-event-%: $(BUILD)/venv/.done
	$(BUILD)/venv/bin/python dv/tb/run_top.py --build $(BUILD) --sim '$(EVENT_SIM)' --seed $(SEED) \
	  --jobs $(TOP_JOBS) --files rtl/build_$*.f

# The proof harness's properties as concurrent assertions in simulation
formal-sim: | $(BUILD)
	$(POPPY) sim -f dv/formal/agu/files.f --top tb_fv_agu --seed $(SEED)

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
SYN_UNITS := mulmod bu twg swr agu spm dma crr jobq seq
SYN_RUN = SYN_LIBS='$(SYN_LIBS)' SYN_DONT_USE='$(SYN_DONT_USE)' SYN_THREADS=$(JOBS) RESET_UNTIMED=1 \
  $(GATESYN) tools/synth.tcl

.PHONY: synth synth-units
synth: | $(BUILD)
	mkdir -p $(BUILD)/synth
	$(SYN_RUN) mk_engine $(BUILD)/synth $(SYN_SDC) rtl/build_default.f >$(BUILD)/synth/synth.log 2>&1 \
	  || { tail -20 $(BUILD)/synth/synth.log; exit 1; }
	@bash tools/synth_summary.sh $(BUILD)/synth

synth-units: $(addprefix synth-unit-,$(SYN_UNITS))
	@bash tools/synth_summary.sh $(addprefix $(BUILD)/synth/units/mk_,$(SYN_UNITS))

synth-unit-%: | $(BUILD)
	mkdir -p $(BUILD)/synth/units/mk_$*
	$(SYN_RUN) mk_$* $(BUILD)/synth/units/mk_$* $(SYN_SDC) rtl/build_default.f \
	  >$(BUILD)/synth/units/mk_$*/synth.log 2>&1 || { tail -20 $(BUILD)/synth/units/mk_$*/synth.log; exit 1; }
