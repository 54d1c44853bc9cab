# OpenROAD flow settings for every Hakodate-DSM design
export PLATFORM             = asap7
# A layout of a module at other parameters takes its own name (run_layout.sh)
export DESIGN_NICKNAME      = $(or $(HK_LAYOUT_NAME),$(DESIGN_NAME))
export VERILOG_FILES        = $(HK_SRC_FILES)
export VERILOG_INCLUDE_DIRS = $(HK_ROOT)/rtl/include
export VERILOG_DEFINES      = -DHK_ASAP7
export SDC_FILE             = $(HK_ROOT)/syn/constraint.sdc

# Synthesis
# Yosys' own ABC pass turns the wide adders into ripple chains, so it is
# skipped and only the flow's timing-driven ABC run maps the logic.
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =

# Every instance of hk_copy_reg is read as its own module and kept, so the
# register copies of one signal are not merged back into a single flop.
export SYNTH_CANONICALIZE_TCL = $(HK_ROOT)/syn/keep_copies.tcl

# Corners
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Sample memory macro
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*

# Timing repair after the clock tree and the global route may insert buffers up
# to the instance count of the design, in place of the flow's 20 %
# (repair_buffers.tcl).
export HK_MAX_BUFFER_PERCENT = 100
export PRE_CTS_TCL          = $(HK_ROOT)/syn/repair_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HK_ROOT)/syn/repair_buffers.tcl

# Floorplan
export CORE_UTILIZATION     = 40
export PLACE_DENSITY        = 0.55

# Per-design layout settings
# The macro's write data met hold before detailed routing and missed by
# 0.5 ps at BC with the extracted wires, so hk_ing repairs hold to a margin.
ifeq ($(DESIGN_NAME),hk_ing)
export HOLD_SLACK_MARGIN    = 20
endif

# The slot set piece of OSC1 has 4,402 ports, more than the pin places on the
# edge of a die at 40 % utilization, so its die is made larger.
ifeq ($(DESIGN_NAME),hk_lf_cset_slot)
export CORE_UTILIZATION     = 25
endif

# The operand and output pieces of the x-term section have more ports than the
# pin places of M4 and M5 on their die, so their pins also take M6 and M7, and
# the operand piece, with about 6,400 ports, gets a larger die as well.
ifneq ($(filter hk_lf_xselect hk_lf_xout,$(DESIGN_NAME)),)
export IO_PLACER_H          = M4 M6
export IO_PLACER_V          = M5 M7
endif
ifeq ($(DESIGN_NAME),hk_lf_xselect)
export CORE_UTILIZATION     = 20
endif

# A four-lane bank set drives about 5,000 output ports, so its pins take M4 to
# M7 as well, on a die at 30 % utilization.
ifeq ($(DESIGN_NAME),hk_lf_cset_bank)
export IO_PLACER_H          = M4 M6
export IO_PLACER_V          = M5 M7
export CORE_UTILIZATION     = 30
endif
# The bank control piece has 654 ports around a few hundred cells, so it gets
# the same pin layers on a die at 15 % utilization.
ifeq ($(DESIGN_NAME),hk_lf_cset_ctl)
export IO_PLACER_H          = M4 M6
export IO_PLACER_V          = M5 M7
export CORE_UTILIZATION     = 15
endif

# The loop closures measure their port budgets from an input register of
# their harness on the clock tree (constraint_closure.sdc)
ifeq ($(DESIGN_NAME),hk_loop_closure)
export SDC_FILE             = $(HK_ROOT)/syn/constraint_closure.sdc
export HK_REF_REGISTER      = time_phase_q*
endif
# Every loop path crosses the core of a closure, so its wires shrink with the
# core. The closures are placed at a higher utilization and density, which
# took the four-lane closure at four resonators from -102.5 ps to -32.9 ps of
# setup slack after the clock tree.
ifneq ($(filter hk_loop_closure hk_slot_closure,$(DESIGN_NAME)),)
export CORE_UTILIZATION     = 60
export PLACE_DENSITY        = 0.70
endif

ifeq ($(DESIGN_NAME),hk_slot_closure)
export SDC_FILE             = $(HK_ROOT)/syn/constraint_closure.sdc
export HK_REF_REGISTER      = time_restart_early_q*
endif
