export PLATFORM = asap7
export DESIGN_NAME = cht_llc
export DESIGN_NICKNAME = cht_llc_$(CHT_BUILD)

export VERILOG_FILES = $(addprefix $(CHT_ROOT)/,$(shell cat $(CHT_ROOT)/rtl/cht_llc_syn.f))
export VERILOG_INCLUDE_DIRS = $(CHT_ROOT)/rtl
export VERILOG_DEFINES = -D CHT_ASAP7_MACROS $(CHT_SYN_DEFINES)
export SDC_FILE = $(CHT_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Each unit is kept as one module and flattened inside, as the unit layouts synthesize it, so
# that the per-unit cell counts of both flows agree.
export SYNTH_HIERARCHICAL ?= 0
# slang names each module instance by its path
export SYNTH_KEEP_MODULES ?= cht_up_port$$cht_llc.u_up cht_tag_pipe$$cht_llc.u_tag cht_mshr$$cht_llc.u_mshr \
  cht_data_path$$cht_llc.u_dp cht_salt_mgr$$cht_llc.u_salt cht_apb_regs$$cht_llc.u_regs
export ADDER_MAP_FILE :=

CHT_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(CHT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(CHT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
