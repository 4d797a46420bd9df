CONFIGS := default r1 r2 r8 small
CONFIG ?= default
COVERAGE ?= 0
JOBS ?= $(shell nproc)
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD := $(ROOT)/build/tb_$(CONFIG)

PARAMS_default :=
PARAMS_r1 := CHT_R=1
PARAMS_r2 := CHT_R=2
PARAMS_r8 := CHT_R=8
PARAMS_small := CHT_WAYS=8 CHT_MSHRS=16 CHT_DOMAINS=4
PARAMS := $(PARAMS_$(CONFIG))

# compiler cache
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
endif

ifeq ($(origin PARAMS_$(CONFIG)),undefined)
$(error unknown CONFIG $(CONFIG))
endif

RTL_FILES := $(if $(wildcard $(ROOT)/rtl/cht_llc.f),\
  $(shell sed -e 's/#.*//' -e '/^[[:space:]]*$$/d' $(ROOT)/rtl/cht_llc.f),\
  rtl/cht_pkg.sv $(filter-out rtl/cht_pkg.sv,$(patsubst $(ROOT)/%,%,$(wildcard $(ROOT)/rtl/*_pkg.sv))) \
  $(filter-out %_pkg.sv %_asap7.sv,$(patsubst $(ROOT)/%,%,$(wildcard $(ROOT)/rtl/*.sv))))
RTL_FILES += $(patsubst $(ROOT)/%,%,$(wildcard $(ROOT)/dv/sva/*.sv))

TB_SOURCES := $(wildcard $(ROOT)/dv/tb/*.cpp) $(wildcard $(ROOT)/dv/model/*.cpp) \
  $(filter-out $(addprefix $(ROOT)/dv/tests/,$(EXCLUDE_TESTS)),$(wildcard $(ROOT)/dv/tests/*.cpp))
TB_HEADERS := $(wildcard $(ROOT)/dv/tb/*.h) $(wildcard $(ROOT)/dv/model/*.h)

VFLAGS := --cc --exe -O3 --assert --top-module cht_llc -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --no-timing --output-split-cfuncs 2000 \
  $(addprefix +define+,$(PARAMS)) -Mdir $(BUILD) -o Vtb \
  -CFLAGS "-std=c++17 -I$(ROOT)/dv/tb -I$(ROOT)/dv/model $(addprefix -D,$(PARAMS))"

# the code that runs once per model (construction, initial values, coverage point names) is
# compiled without optimization, because optimizing it takes most of the compile time
OPT := OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2

# coverage variant: line, branch and cover points, with the bind modules of dv/coverage
COVER_FILES :=
ifeq ($(COVERAGE),1)
COVER_FILES := $(patsubst $(ROOT)/%,%,$(sort $(wildcard $(ROOT)/dv/coverage/*.sv)))
VFLAGS += --coverage-line --coverage-user
endif

# a build folder holds one variant, so switching variants starts it afresh
VARIANT := $(BUILD)/variant_$(if $(filter 1,$(COVERAGE)),coverage,plain)
$(VARIANT):
	rm -rf $(BUILD)
	mkdir -p $(BUILD)
	touch $@

# the design is verilated only when the RTL changes; testbench sources are compiled by the
# generated makefile's pattern rules
$(BUILD)/Vcht_llc.mk: $(addprefix $(ROOT)/,$(RTL_FILES) $(COVER_FILES)) $(ROOT)/dv/tb.mk $(VARIANT)
	cd $(ROOT) && verilator $(VFLAGS) $(RTL_FILES) $(COVER_FILES) $(ROOT)/dv/tb/main.cpp > $(BUILD)/verilate.log 2>&1 || \
	  { tail -40 $(BUILD)/verilate.log; exit 1; }

# under a parent make the compiles share its job limit
build: $(BUILD)/Vcht_llc.mk
	$(MAKE) -C $(BUILD) -f Vcht_llc.mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS)) $(OPT) \
	  VM_USER_CLASSES="$(basename $(notdir $(TB_SOURCES)))" \
	  VM_USER_DIR="$(sort $(dir $(TB_SOURCES)))" Vtb > $(BUILD)/build.log 2>&1 || \
	  { grep -E -A3 "error|Error" $(BUILD)/build.log | head -60; exit 1; }

# every build, each reported by dv/step.sh; run with -j to build them side by side
builds: $(addprefix build-,$(CONFIGS))
build-%:
	@$(ROOT)/dv/step.sh build:$* $(MAKE) -s -f $(ROOT)/dv/tb.mk CONFIG=$* build

.PHONY: build builds
