# Hakodate-DSM build and test entry points

BUILD      ?= build
PYTHON     ?= python3
VERILATOR  ?= verilator
JOBS       ?= $(shell nproc)
SEED       ?= 1

RTL_INC    := rtl/include
TX4_F      := rtl/hk_tx4.f
TX4_TOP    := hk_tx4
OSC1_F     := rtl/hk_osc1.f
OSC1_TOP   := hk_osc1
TX4D_F     := rtl/hk_tx4d.f
TX4D_TOP   := hk_tx4d

VFLAGS_SIM := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -I$(RTL_INC) \
              --build-jobs 4 -O2

# Compiler cache for the images. The mutant copies share the cache of the tree,
# so a copy recompiles only the C++ files that its one changed line touches.
CCACHE := $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
VFLAGS_SIM += $(if $(CCACHE),-MAKEFLAGS OBJCACHE=$(CCACHE))
SIM_PLUS   := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Every test image carries line and cover-point coverage, and each run leaves
# coverage.dat in its test folder for make coverage. COVERAGE=0 builds images
# without it, as the mutants do.
COVERAGE   ?= 1
COV_VLT    := dv/coverage.vlt
VFLAGS_COV := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user $(COV_VLT))
VFLAGS_SIM += $(VFLAGS_COV)

TESTS :=
PY_TESTS := py:dv/unit/eng/test_eng_ref.py py:dv/model/tests/test_coef.py \
            py:dv/model/tests/test_loop.py py:dv/model/tests/test_loop3.py \
            py:dv/model/tests/test_osc3.py py:dv/model/tests/test_top_model.py \
            py:dv/unit/snr/test_snr_run.py
include $(sort $(wildcard dv/unit/*/tests.mk))
include $(wildcard dv/tb/tests.mk)
include dv/tb/tests_osc1.mk
include dv/tb/tests_tx4d.mk
include dv/tb/tests_tx4d_events.mk
include dv/tb/tests_counts.mk

.PHONY: all lint elab test list-tests test-images clean mutants mutants-ci formal synth synth-osc1 synth-tx4d timing-loop restart-loads \
        timing-loop-closure pnr pnr-report

all: lint test elab

# Tests that share a top, sources and flags share one Verilator image. Parallel
# runs of such tests serialize the build on a lock and reuse the image. The image
# is linked under a temporary name and renamed, so a parallel make that finds the
# image never runs a half-written file.
#
# Neighbouring tests mostly share sources and flags, so a key is hashed only when
# the text differs from the test before. A shell per test made every make call
# take over a second.
define TEST_KEY
$(1)_KEY_TEXT := $$(strip $$($(1)_SRC) $$($(1)_VFLAGS) $$(VFLAGS_COV))
ifneq ($$($(1)_KEY_TEXT),$$(LAST_KEY_TEXT))
LAST_KEY_TEXT := $$($(1)_KEY_TEXT)
LAST_KEY := $$(shell printf '%s' '$$($(1)_KEY_TEXT)' | md5sum | cut -c1-12)
endif
$(1)_IMAGE := $$($(1)_TOP)-$$(LAST_KEY)
IMAGES += $$($(1)_IMAGE)
$$($(1)_IMAGE)_TEST ?= $(1)
endef
$(foreach t,$(TESTS),$(eval $(call TEST_KEY,$(t))))

# Once an image is linked its object folder is removed, because the images of
# a CI run would otherwise keep several gigabytes of objects. A rebuild
# compiles again through the compiler cache.
define IMAGE_RULES
$(BUILD)/images/$(1)/V$$($$($(1)_TEST)_TOP): $$($$($(1)_TEST)_SRC) $$(wildcard $(RTL_INC)/*.vh) \
    $$(if $$(VFLAGS_COV),$$(COV_VLT))
	@mkdir -p $(BUILD)/images/$(1)
	@flock $(BUILD)/images/$(1).lock sh -c '\
	  if [ -x $$@ ] && [ -z "$$$$(find $$^ -newer $$@ | head -1)" ]; then exit 0; fi; \
	  $(VERILATOR) $(VFLAGS_SIM) $$($$($(1)_TEST)_VFLAGS) --top-module $$($$($(1)_TEST)_TOP) \
	    --Mdir $(BUILD)/images/$(1)/obj -o ../V$$($$($(1)_TEST)_TOP).part $$($$($(1)_TEST)_SRC) \
	    > $(BUILD)/images/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/images/$(1)/build.log; exit 1; }; \
	  mv -f $$@.part $$@; rm -rf $(BUILD)/images/$(1)/obj'
endef
$(foreach i,$(sort $(IMAGES)),$(eval $(call IMAGE_RULES,$(i))))

define TEST_RULES
.PHONY: run-$(1) build-$(1) print-top-$(1)
print-top-$(1):
	@echo $$($(1)_TOP)

build-$(1): $(BUILD)/images/$$($(1)_IMAGE)/V$$($(1)_TOP)

run-$(1): $(BUILD)/images/$$($(1)_IMAGE)/V$$($(1)_TOP)
	@mkdir -p $(BUILD)/tests/$(1)
	@cd $(BUILD)/tests/$(1) && rm -f coverage.dat && $$(if $$($(1)_PRE),$$($(1)_PRE) > pre.log 2>&1 &&) \
	  $(abspath $(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP) $(SIM_PLUS) $$($(1)_ARGS) > run.log 2>&1; rc=$$$$?; \
	  tail -5 run.log; grep -q "TEST PASSED" run.log && [ $$$$rc -eq 0 ]
endef
$(foreach t,$(TESTS),$(eval $(call TEST_RULES,$(t))))

list-tests:
	@echo $(TESTS)

test-images:
	@printf '%s %s %s\n' $(foreach t,$(TESTS),$(t) $($(t)_IMAGE) $(words $($(t)_SRC)))

# Images are built first and the longest work starts first, from the seconds of
# an earlier run in dv/scripts/test_times.tsv (refreshed with TEST_TIMES_RECORD=1)
TEST_TIMES := dv/scripts/test_times.tsv

test:
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --times $(TEST_TIMES) \
	  $(if $(TEST_TIMES_RECORD),--record $(TEST_TIMES)) $(TESTS) $(PY_TESTS)

# Line, branch and cover-point coverage of the shipped RTL, merged from the
# data of every Verilator test. Tests without data of their current image are
# run first, so this also works without an earlier make test.
COV_MIN := 90

.PHONY: coverage
coverage:
	@test "$(COVERAGE)" = 1 || { echo "make coverage needs COVERAGE=1"; exit 1; }
	$(PYTHON) dv/scripts/coverage_report.py --build $(BUILD) --jobs $(JOBS) --times $(TEST_TIMES) \
	  --filelist $(TX4_F) --filelist $(OSC1_F) --filelist $(TX4D_F) --exclusions dv/coverage_exclusions.txt \
	  --known-misses dv/coverage_known_misses.txt --min-line $(COV_MIN) --min-branch $(COV_MIN) \
	  $(TESTS)

# Every build is checked whole, and each one is checked even when another fails.
# Every Verilog file of the tree must be as Verible formats it.
lint:
	@status=0; \
	$(PYTHON) dv/scripts/lint.py --filelist $(TX4_F) --top $(TX4_TOP) --include $(RTL_INC) --build $(BUILD)/lint || status=1; \
	$(PYTHON) dv/scripts/lint.py --filelist $(OSC1_F) --top $(OSC1_TOP) --include $(RTL_INC) --build $(BUILD)/lint_osc1 || status=1; \
	$(PYTHON) dv/scripts/lint.py --filelist $(TX4D_F) --top $(TX4D_TOP) --include $(RTL_INC) --build $(BUILD)/lint_tx4d || status=1; \
	$(PYTHON) dv/scripts/format_check.py || status=1; \
	exit $$status

elab:
	@status=0; \
	$(PYTHON) dv/scripts/elab.py --filelist $(TX4_F) --top $(TX4_TOP) --include $(RTL_INC) --build $(BUILD)/elab || status=1; \
	$(PYTHON) dv/scripts/elab.py --filelist $(OSC1_F) --top $(OSC1_TOP) --include $(RTL_INC) --build $(BUILD)/elab_osc1 || status=1; \
	$(PYTHON) dv/scripts/elab.py --filelist $(TX4D_F) --top $(TX4D_TOP) --include $(RTL_INC) --build $(BUILD)/elab_tx4d || status=1; \
	exit $$status

# The mutants build their own images and need no coverage
mutants mutants-ci: export COVERAGE := 0

mutants:
	$(PYTHON) dv/scripts/mutants.py run --table dv/mutants.tsv --build $(BUILD)/mutants --jobs 4 \
	  --times $(TEST_TIMES)

# Mutants of the units whose own tests pass
mutants-ci:
	$(PYTHON) dv/scripts/mutants.py run --table dv/mutants.tsv --build $(BUILD)/mutants --jobs 4 \
	  --times $(TEST_TIMES) --units-file dv/mutants_ci.txt

# SymbiYosys proofs of the overload detector and the command queue, with their
# work folders in $(BUILD)/formal
formal:
	$(PYTHON) dv/scripts/formal.py --build $(BUILD)

clean:
	rm -rf $(BUILD)

# Synthesis and timing at the ASAP7 slow corner (outside CI)
LOOP_SRC := syn/hk_loop_slice.v rtl/hk_copy_reg.v rtl/hk_copy_en.v rtl/hk_loop.v $(sort $(wildcard rtl/hk_lf*.v rtl/hk_qz*.v)) rtl/hk_stab.v

synth:
	syn/run_flow.sh hk_tx4 synth $(abspath $(shell grep -v '^#' $(TX4_F)))

synth-osc1:
	syn/run_flow.sh hk_osc1 synth $(abspath $(shell grep -v '^#' $(OSC1_F)))

synth-tx4d:
	syn/run_flow.sh hk_tx4d synth $(abspath $(shell grep -v '^#' $(TX4D_F)))

timing-loop:
	syn/run_flow.sh hk_loop_slice synth $(abspath $(LOOP_SRC))

# The four-lane loop closure (syn/hk_loop_closure.v), synthesis and timing only
LOOP_CLOSURE_F := syn/hk_loop_closure.f

timing-loop-closure:
	syn/run_flow.sh hk_loop_closure synth $(abspath $(shell grep -v '^#' $(LOOP_CLOSURE_F)))

# Restart copy loads and synchronous clears of every unit, generic netlist
restart-loads:
	$(PYTHON) syn/restart_loads.py --build $(BUILD)/restart

# Layouts on ASAP7 (outside CI). Each design is read with the file list of
# the build that holds it, two layouts at a time by default. Units too large
# to lay out whole go in pieces or at a reduced size, and every unit of the
# three builds is in the list (doc/timing.rst, section "Layout"). A design
# other than a shipped module at its defaults names its top module and
# parameters below.
PNR_TX4_UNITS  := hk_seq hk_int hk_reg hk_ing hk_time hk_out
PNR_TX4_PIECES := hk_lf_cset_bank hk_lf_cset_ctl hk_lf_engine hk_lf_xselect hk_lf_xproduct hk_lf_xproduct_g \
                  hk_lf_xsum hk_lf_xsum_g hk_lf_xout hk_obs_cic hk_nco_mix hk_obs_presum \
                  hk_obs_mix hk_obs_power hk_nco_phase hk_nco_tap
PNR_OSC1_UNITS := hk_lf_eng_slot hk_lf_cset_slot hk_obs_chan_osc1 hk_seq_osc1 hk_reg_osc1 hk_osc \
                  hk_time_osc1 hk_out_osc1
PNR_TX4D_UNITS := hk_seq_b hk_reg_tx4d hk_sum
# The loop closures go last, because they are past what the detailed router
# fits in 24 GB (see the README, Known issues).
PNR_LOOP_UNITS := hk_loop_closure hk_loop_closure_r4 hk_slot_closure
PNR_LARGE      := $(PNR_LOOP_UNITS)
PNR_UNITS      := $(PNR_TX4_UNITS) $(PNR_TX4_PIECES) $(PNR_OSC1_UNITS) $(PNR_TX4D_UNITS) \
                  $(PNR_LARGE)
PNR_JOBS       ?= 2
# PNR_STAGE=cts (or another flow target) stops every layout early, for a study
PNR_STAGE      ?= finish

hk_param = $(shell sed -n "s/^localparam .* $(1) = \(.*\);/\1/p" rtl/include/$(2))
# Width of the x-term section's G products and sums
LF_PROD_W = $(shell echo $$(( $(call hk_param,HK_X_W,hk_defs.vh) + $(call hk_param,HK_K_W,hk_defs.vh) )))

# Reduced sizes and the parameters of other builds
PNR_TOP_hk_lf_xproduct_g   := hk_lf_xproduct
PNR_PARAMS_hk_lf_xproduct_g := W $(LF_PROD_W)
PNR_TOP_hk_lf_xsum_g       := hk_lf_xsum
PNR_PARAMS_hk_lf_xsum_g    := W $(LF_PROD_W)
PNR_TOP_hk_seq_osc1        := hk_seq
PNR_PARAMS_hk_seq_osc1     := LANES 1
PNR_TOP_hk_obs_chan_osc1   := hk_obs_chan
PNR_PARAMS_hk_obs_chan_osc1 := LANES 1
PNR_TOP_hk_reg_osc1        := hk_reg
PNR_PARAMS_hk_reg_osc1     := BUILD_TYPE $(call hk_param,HK_BUILD_OSC1,hk_reg_map.vh)
PNR_TOP_hk_time_osc1       := hk_time
PNR_PARAMS_hk_time_osc1    := LANES 1
PNR_TOP_hk_out_osc1        := hk_out
PNR_PARAMS_hk_out_osc1     := LANES 1
PNR_TOP_hk_seq_b           := hk_seq
PNR_PARAMS_hk_seq_b        := SEQ_TYPES $(call hk_param,HK_CMD_TYPES_BAND_B,hk_defs.vh)
PNR_TOP_hk_reg_tx4d        := hk_reg
PNR_PARAMS_hk_reg_tx4d     := BUILD_TYPE $(call hk_param,HK_BUILD_TX4D,hk_reg_map.vh)
PNR_TOP_hk_loop_closure_r4 := hk_loop_closure
PNR_PARAMS_hk_loop_closure_r4 := RES 4

# File lists
PNR_OSC1_LIST  := $(PNR_OSC1_UNITS)
PNR_TX4D_LIST  := $(PNR_TX4D_UNITS)
PNR_FILES_hk_loop_closure    := $(LOOP_CLOSURE_F)
PNR_FILES_hk_loop_closure_r4 := $(LOOP_CLOSURE_F)
PNR_FILES_hk_slot_closure    := syn/hk_slot_closure.f
pnr_filelist = $(or $(PNR_FILES_$(1)),$(if $(filter $(1),$(PNR_OSC1_LIST)),$(OSC1_F),$(if $(filter $(1),$(PNR_TX4D_LIST)),$(TX4D_F),$(TX4_F))))

# The closures keep the flow's snapshot of the clock tree before its timing
# repair, and report the loop path groups at each placement stage
# (syn/stage_report.tcl) in build/pnr/<name>/reports/.../hk_stage_*.txt.
LOOP_STAGE_REPORTS := 3_place 4_1_pre_repair_hold_setup 4_1_cts
pnr_env = $(if $(filter $(1),$(PNR_LOOP_UNITS)),CTS_SNAPSHOTS=1 HK_STAGE_REPORTS="$(LOOP_STAGE_REPORTS)")

.PHONY: $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-layout-,$(PNR_UNITS))

$(addprefix pnr-layout-,$(PNR_UNITS)): pnr-layout-%:
	$(call pnr_env,$*) HK_TOP=$(or $(PNR_TOP_$*),$*) HK_TOP_PARAMS="$(PNR_PARAMS_$*)" \
	  syn/run_layout.sh $* $(call pnr_filelist,$*) $(PNR_STAGE)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: pnr-layout-%
	$(PYTHON) syn/layout_report.py $*

# The table is printed even when a layout stops, and then lists it as an error
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-layout-,$(PNR_UNITS)) || status=1; \
	$(PYTHON) syn/layout_report.py $(PNR_UNITS) || status=1; \
	exit $$status

pnr-report:
	$(PYTHON) syn/layout_report.py $(PNR_UNITS)

# Netlist simulation (outside CI)
include dv/netlist/netlist.mk
