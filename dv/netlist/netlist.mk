# Netlist simulation of hk_tx4, hk_osc1 or hk_tx4d with the ASAP7 cells (outside CI)
NETLIST_BUILD    ?= tx4

# The tests of a build share one netlist image, so each must have the flags of
# its build. The TX4D tests run the TX4 testbench with the TX4D define.
ifeq ($(NETLIST_BUILD),osc1)
NETLIST_TOP      := hk_osc1
NETLIST_TB       := tb_hk_osc1
NETLIST_BUILD_VFLAGS = $(OSC1_VFLAGS)
NETLIST_TESTS    ?= osc1_tones_n1 osc1_cmd_flush osc1_prep_status
else ifeq ($(NETLIST_BUILD),tx4)
NETLIST_TOP      := hk_tx4
NETLIST_TB       := tb_hk_tx4
NETLIST_BUILD_VFLAGS = $(TX4_VFLAGS)
NETLIST_TESTS    ?= tx4_e2e_order2 tx4_cmd_flush tx4_load_ingress tx4_prep_status
else ifeq ($(NETLIST_BUILD),tx4d)
NETLIST_TOP      := hk_tx4d
NETLIST_TB       := tb_hk_tx4
NETLIST_BUILD_VFLAGS = $(TX4D_VFLAGS)
NETLIST_TESTS    ?= tx4d_e2e_order8 tx4d_cmd_flush tx4d_load_ingress tx4d_prep_status
else
$(error NETLIST_BUILD must be tx4, osc1 or tx4d, not $(NETLIST_BUILD))
endif

NETLIST          ?= $(BUILD)/syn/$(NETLIST_TOP)/results/asap7/$(NETLIST_TOP)/base/1_2_yosys.v
NETLIST_DIR      := $(BUILD)/netlist/$(NETLIST_TOP)
NETLIST_XRESET_TB := tb_$(NETLIST_TOP)_xreset
ASAP7_DIR         = $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS        = $(wildcard $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v

# Verilator runs the netlist with every cell written out from its Liberty
# function (netlist_cells.py). Icarus takes the library's own cell models.
NETLIST_CELLS    := $(NETLIST_DIR)/$(NETLIST_TOP)_cells.v
NETLIST_SIM_SRC   = dv/tb/hk_tb_if.sv dv/tb/hk_tb_pkg.sv $(NETLIST_CELLS) dv/netlist/fakeregfile_128x64.v \
                    dv/tb/$(NETLIST_TB).sv
NETLIST_IMAGE    := $(NETLIST_DIR)/image/V$(NETLIST_TB)

# Larger files than the RTL image, because each one loads the precompiled
# header of all the netlist's nets, and fewer files build about twice as fast
NETLIST_JOBS     ?= 2
NETLIST_VFLAGS    = $(NETLIST_BUILD_VFLAGS) --output-split 50000 --output-split-cfuncs 2000 \
                    --build-jobs $(NETLIST_JOBS)

# Icarus needs about 14 KB per cell to compile the library's models, so the
# whole TX4 netlist would take about 14 GB. The X check therefore takes the
# largest sections of the loop filter from the RTL. In TX4 and TX4D these are
# the loop core and the x-term section, the two sections of hk_lf that
# synthesis keeps as modules (hk_lf itself is flattened). In OSC1 it is the
# slot core. An instance listed here must have the default parameters of its
# RTL module, because the netlist has no parameters left. An empty list runs
# the whole netlist.
ifeq ($(NETLIST_BUILD),osc1)
NETLIST_RTL_PATH ?= hk_osc1.u_core.u_loop.u_lf.g_one.u_slot
else
NETLIST_RTL_PATH ?= $(NETLIST_TOP).u_core.u_loop.u_lf.g_four.u_core $(NETLIST_TOP).u_core.u_loop.u_lf.g_four.u_xterm
endif
NETLIST_RTL_SRC  ?= $(sort $(wildcard rtl/hk_lf*.v)) rtl/hk_copy_reg.v rtl/hk_copy_en.v
NETLIST_PIECE    := $(NETLIST_DIR)/xreset/piece.v

.PHONY: netlist-sim netlist-tests netlist-xreset netlist-platform netlist-force

# Test list checks
# A wrong list is refused before the image is built, because the build of a
# whole netlist takes about 25 minutes.
netlist_same_text = $(and $(findstring x$(strip $(1)),x$(strip $(2))),$(findstring x$(strip $(2)),x$(strip $(1))))

netlist_flag_diff = $(strip $(filter-out $(2),$(1)) $(filter-out $(1),$(2)))
netlist_test_errors = $(if $(filter $(1),$(TESTS)),$(if $(and $($(1)_CASES),$($(1)_SEED)), \
  $(if $(filter $(NETLIST_TB),$($(1)_TOP)),,"$(1) runs on $($(1)_TOP), not $(NETLIST_TB)") \
  $(if $(call netlist_same_text,$($(1)_VFLAGS),$(NETLIST_BUILD_VFLAGS)),, \
    "$(1) has other Verilator flags than the $(NETLIST_TOP) image: $(call netlist_flag_diff,$($(1)_VFLAGS),$(NETLIST_BUILD_VFLAGS))") \
  $(if $($(1)_PREP_RUNS),$(if $(filter +prep_runs=$($(1)_PREP_RUNS),$($(1)_ARGS)),,"$(1) has STATUS runs and no +prep_runs plusarg")), \
  "$(1) has no scenario script and seed"),"$(1) is not a test")

NETLIST_ERRORS    = $(strip $(if $(NETLIST_TESTS),,"NETLIST_TESTS is empty") \
                    $(foreach t,$(NETLIST_TESTS),$(call netlist_test_errors,$(t))))

netlist-tests:
	@$(if $(NETLIST_ERRORS),printf '%s\n' $(NETLIST_ERRORS); exit 1,:)

# The work files are redone when NETLIST or the RTL paths change, since an
# older netlist file would not be newer than them
NETLIST_STAMP    := $(NETLIST_DIR)/netlist.txt
NETLIST_PATHS    := $(NETLIST_DIR)/xreset/paths.txt
update_stamp = mkdir -p $(dir $(1)) && { echo '$(2)' | cmp -s - $(1) || echo '$(2)' > $(1); }

$(NETLIST_STAMP): netlist-force
	@$(call update_stamp,$@,$(abspath $(NETLIST)))

$(NETLIST_PATHS): netlist-force
	@$(call update_stamp,$@,$(abspath $(NETLIST)) $(NETLIST_RTL_PATH))

netlist-platform:
	@test -d "$(ASAP7_DIR)/verilog/stdcell" || { echo "no ASAP7 platform under FLOW_HOME=$(FLOW_HOME)"; exit 1; }

$(NETLIST):
	@echo "no netlist $(NETLIST), run make $(if $(filter tx4,$(NETLIST_BUILD)),synth,synth-$(NETLIST_BUILD)) first"
	@exit 1

$(NETLIST_CELLS): $(NETLIST) $(NETLIST_STAMP) dv/netlist/netlist_cells.py | netlist-platform netlist-tests
	@mkdir -p $(NETLIST_DIR)
	$(PYTHON) dv/netlist/netlist_cells.py --netlist $(NETLIST) --out $@.part $(ASAP7_LIBS)
	mv -f $@.part $@

# The build is timed, because the netlist comes close to the memory of the machine.
# It leaves out the coverage of the test images, which only costs time here.
$(NETLIST_IMAGE): $(NETLIST_SIM_SRC) | netlist-tests
	@mkdir -p $(NETLIST_DIR)/image
	/usr/bin/time -v -o $(NETLIST_DIR)/image/time.txt \
	  $(VERILATOR) $(filter-out $(VFLAGS_COV),$(VFLAGS_SIM)) $(NETLIST_VFLAGS) --top-module $(NETLIST_TB) \
	  --Mdir $(NETLIST_DIR)/image/obj -o ../V$(NETLIST_TB).part $(NETLIST_SIM_SRC) \
	  > $(NETLIST_DIR)/image/build.log 2>&1 || { tail -40 $(NETLIST_DIR)/image/build.log; exit 1; }
	mv -f $@.part $@
	@grep -E "Elapsed|Maximum resident" $(NETLIST_DIR)/image/time.txt

# One test on the image
# The scenario, seed and plusargs are those of the RTL test. Its folder is
# emptied first, so a log or STATUS run file of an earlier run cannot pass it.
netlist_run = rm -rf $(NETLIST_DIR)/$(1) && mkdir -p $(NETLIST_DIR)/$(1) && cd $(NETLIST_DIR)/$(1) && \
  $(if $($(1)_PREP_RUNS),{ $(call prep_runs_hook,$(abspath $(NETLIST_IMAGE))); } &&) \
  $(PYTHON) $($(1)_CASES) $(1) --seed $($(1)_SEED) > pre.log 2>&1 \
  $(if $($(1)_PREP_RUNS),&& test -f $($(1)_PREP_RUNS)) \
  && /usr/bin/time -v -o time.txt $(abspath $(NETLIST_IMAGE)) $(SIM_PLUS) $($(1)_ARGS) > run.log 2>&1; \
  rc=$$?; if [ -f run.log ]; then tail -5 run.log; grep -E "Elapsed|Maximum resident" time.txt; \
  else tail -5 pre.log; fi; grep -q "TEST PASSED" run.log 2>/dev/null && [ $$rc -eq 0 ]

netlist-sim: netlist-tests $(NETLIST_IMAGE)
	@failed=; \
	$(foreach t,$(NETLIST_TESTS),echo "== $(t)"; \
	  if ( $(call netlist_run,$(t)) ); then echo "PASS $(t)"; else echo "FAIL $(t)"; failed="$$failed $(t)"; fi;) \
	if [ -n "$$failed" ]; then echo "netlist tests failed:$$failed"; exit 1; fi; \
	echo "$(words $(NETLIST_TESTS)) netlist tests passed"

$(NETLIST_PIECE): $(NETLIST) $(NETLIST_PATHS) dv/netlist/netlist_piece.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/netlist/netlist_piece.py --netlist $(NETLIST) $(addprefix --path ,$(NETLIST_RTL_PATH)) --out $@.part
	mv -f $@.part $@

netlist-xreset: $(NETLIST_PIECE) | netlist-platform
	@cd $(NETLIST_DIR)/xreset && \
	  /usr/bin/time -v -o compile_time.txt iverilog -g2012 -I$(CURDIR)/$(RTL_INC) -s $(NETLIST_XRESET_TB) -o xreset.vvp \
	    $(CURDIR)/dv/netlist/$(NETLIST_XRESET_TB).v piece.v $(CURDIR)/dv/netlist/fakeregfile_128x64.v \
	    $(addprefix $(CURDIR)/,$(if $(NETLIST_RTL_PATH),$(NETLIST_RTL_SRC))) $(ASAP7_CELL_MODELS) \
	    > compile.log 2>&1 || { tail -20 compile.log; exit 1; }
	@cd $(NETLIST_DIR)/xreset && \
	  /usr/bin/time -v -o run_time.txt vvp -n xreset.vvp > run.log 2>&1; rc=$$?; \
	  tail -5 run.log; grep -E "Elapsed|Maximum resident" compile_time.txt run_time.txt; \
	  grep -q "TEST PASSED" run.log && [ $$rc -eq 0 ]
