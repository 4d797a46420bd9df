export PLATFORM = asap7
export DESIGN_NAME = $(CHT_UNIT)
export DESIGN_NICKNAME = $(CHT_UNIT)

export VERILOG_FILES = $(addprefix $(CHT_ROOT)/,$(shell cat $(CHT_ROOT)/rtl/cht_llc_syn.f))
export VERILOG_INCLUDE_DIRS = $(CHT_ROOT)/rtl
export VERILOG_DEFINES = -D CHT_ASAP7_MACROS -D CHT_CAPACITY_KIB=256
export SDC_FILE = $(CHT_ROOT)/syn/pnr/unit.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

CHT_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(CHT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(CHT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The data path's 56 macros are placed by hand in dense columns (syn/pnr/data_path_macros.tcl) on a
# die sized to them, so that its clock tree and macro wires stay short. The macro placer spread
# them over a die sized by utilization, and their clock arrived about 1 ns after the inputs.
ifeq ($(CHT_UNIT),cht_data_path)
export DIE_AREA = 0 0 245 844
export CORE_AREA = 5 5 240 839
export MACRO_PLACEMENT_TCL = $(CHT_ROOT)/syn/pnr/data_path_macros.tcl
# the ports go on the sides of the logic band, between the macro rows
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:* -exclude left:0-342 -exclude left:502-844 \
  -exclude right:0-342 -exclude right:502-844
# Its cells fill about 5 % of the space between the macros, so they are spread further than in
# the other units to keep the pins of each gcell within its routing tracks.
export PLACE_DENSITY = 0.30
# Routability-driven placement estimated a congestion of 2.5 halfway through placement, while the
# global router found 4 overflowed gcells on the finished placement, so it is left off here.
export GPL_ROUTABILITY_DRIVEN = 0
else ifeq ($(CHT_UNIT),cht_up_port)
# The upstream port's 28 small register-file macros with their 6 um halos take about 15,000 um2, so
# at 40 % the macro placer found no room for the cells (MPL-0065).
export CORE_UTILIZATION = 25
else
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.55
# A halo of 2 um left channels between the data path's macros that the power grid could not
# repair (PDN-0179), so the macros keep 6 um apart.
export MACRO_PLACE_HALO = 6 6

# Clock tree synthesis places dummy loads without regard to macros, and one that
# lands on a macro at the die edge cannot be legalized, so none are inserted.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
ifeq ($(CHT_UNIT),cht_data_path)
# Clustered data path macros 84 um apart share one leaf buffer on a long net, and buffers kept off
# the macros take long detours, so the macros are not clustered and buffers may sit over them.
export CTS_ARGS += -no_obstruction_aware -macro_clustering_max_diameter 10
endif
export GDS_ALLOW_EMPTY = fake.*

# per-corner slack and unrouted nets for the checker
export POST_FINAL_REPORT_TCL = $(CHT_ROOT)/syn/pnr/signoff.tcl
