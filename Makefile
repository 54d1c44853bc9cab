# Hakodate-DSM build and test entry points

BUILD      ?= build
PYTHON     ?= python3
VERILATOR  ?= verilator
JOBS       ?= $(shell nproc)
SEED       ?= 1

RTL_INC    := rtl/include
TX4_F      := rtl/hk_tx4.f
TX4_TOP    := hk_tx4

VFLAGS_SIM := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -I$(RTL_INC) \
              --build-jobs 4 -O2
SIM_PLUS   := +verilator+rand+reset+2 +verilator+seed+$(SEED)

TESTS :=
include $(sort $(wildcard dv/unit/*/tests.mk))
include $(wildcard dv/tb/tests.mk)

.PHONY: all lint elab test list-tests clean mutants mutants-ci synth timing-loop

all: lint test elab

# One Verilator build per test: $(1) test name
define TEST_RULES
$(BUILD)/tests/$(1)/V$$($(1)_TOP): $$($(1)_SRC) $$(wildcard $(RTL_INC)/*.vh)
	@mkdir -p $(BUILD)/tests/$(1)
	$(VERILATOR) $(VFLAGS_SIM) $$($(1)_VFLAGS) --top-module $$($(1)_TOP) \
	  --Mdir $(BUILD)/tests/$(1)/obj -o ../V$$($(1)_TOP) $$($(1)_SRC) \
	  > $(BUILD)/tests/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/tests/$(1)/build.log; exit 1)

.PHONY: run-$(1) print-top-$(1)
print-top-$(1):
	@echo $$($(1)_TOP)

run-$(1): $(BUILD)/tests/$(1)/V$$($(1)_TOP)
	@cd $(BUILD)/tests/$(1) && $$(if $$($(1)_PRE),$$($(1)_PRE) > pre.log 2>&1 &&) \
	  ./V$$($(1)_TOP) $(SIM_PLUS) $$($(1)_ARGS) > run.log 2>&1; rc=$$$$?; \
	  tail -5 run.log; grep -q "TEST PASSED" run.log && [ $$$$rc -eq 0 ]
endef
$(foreach t,$(TESTS),$(eval $(call TEST_RULES,$(t))))

list-tests:
	@echo $(TESTS)

test:
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) $(TESTS) $(PY_TESTS)

lint:
	$(PYTHON) dv/scripts/lint.py --filelist $(TX4_F) --top $(TX4_TOP) --include $(RTL_INC) --build $(BUILD)/lint

elab:
	$(PYTHON) dv/scripts/elab.py --filelist $(TX4_F) --top $(TX4_TOP) --include $(RTL_INC) --build $(BUILD)/elab

mutants:
	$(PYTHON) dv/scripts/mutants.py run --table dv/mutants.tsv --build $(BUILD)/mutants --jobs 4

# Mutants of the units whose own tests pass
mutants-ci:
	$(PYTHON) dv/scripts/mutants.py run --table dv/mutants.tsv --build $(BUILD)/mutants --jobs 4 \
	  --units $(shell grep -v '^#' dv/mutants_ci.txt)

clean:
	rm -rf $(BUILD)

# Synthesis and timing at the ASAP7 slow corner (outside CI)
LOOP_SRC := syn/hk_loop_slice.v $(sort $(wildcard rtl/hk_lf*.v rtl/hk_qz*.v)) rtl/hk_stab.v

synth:
	syn/run_flow.sh hk_tx4 synth $(abspath $(shell grep -v '^#' $(TX4_F)))

timing-loop:
	syn/run_flow.sh hk_loop_slice synth $(abspath $(LOOP_SRC))
