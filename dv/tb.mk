CONFIG ?= default
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD := $(ROOT)/build/tb_$(CONFIG)

PARAMS_default :=
PARAMS_r1 := CHT_R=1
PARAMS_r2 := CHT_R=2
PARAMS_r8 := CHT_R=8
PARAMS_small := CHT_WAYS=8 CHT_MSHRS=16 CHT_DOMAINS=4
PARAMS := $(PARAMS_$(CONFIG))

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
  --x-assign unique --x-initial unique --no-timing \
  $(addprefix +define+,$(PARAMS)) -Mdir $(BUILD) -o Vtb \
  -CFLAGS "-O2 -std=c++17 -I$(ROOT)/dv/tb -I$(ROOT)/dv/model $(addprefix -D,$(PARAMS))"

# the design is verilated only when the RTL changes; testbench sources are compiled by the
# generated makefile's pattern rules
$(BUILD)/Vcht_llc.mk: $(addprefix $(ROOT)/,$(RTL_FILES)) $(ROOT)/dv/tb.mk
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VFLAGS) $(RTL_FILES) $(ROOT)/dv/tb/main.cpp > $(BUILD)/verilate.log 2>&1 || \
	  { tail -40 $(BUILD)/verilate.log; exit 1; }

build: $(BUILD)/Vcht_llc.mk
	$(MAKE) -C $(BUILD) -f Vcht_llc.mk -j 4 \
	  VM_USER_CLASSES="$(basename $(notdir $(TB_SOURCES)))" \
	  VM_USER_DIR="$(sort $(dir $(TB_SOURCES)))" Vtb > $(BUILD)/build.log 2>&1 || \
	  { grep -E -A3 "error|Error" $(BUILD)/build.log | head -60; exit 1; }

.PHONY: build
