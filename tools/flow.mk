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
	mkdir -p $(BUILD)/poppy/$*
	cd $(BUILD)/poppy/$* && $(POPPY) sim -F $(CURDIR)/dv/unit/$*/files.poppy.f --top tb_mk_$* --seed $(SEED) +seed=$(SEED)

# Top-level tests in the event simulator, one compile and run per test
EVENT_SIM := $(POPPY) sim -Irtl -f {files} -f dv/tb/files.f --top tb_top --seed {seed} +test={test} {plusargs}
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
