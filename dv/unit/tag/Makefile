ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/tag
CONFIG ?= default
SEED ?= 1
JOBS ?= 4

DEFS_default :=
DEFS_r1 := CHT_R=1
DEFS_r2 := CHT_R=2
DEFS_r8 := CHT_R=8
DEFS_small := CHT_WAYS=8 CHT_MSHRS=16 CHT_DOMAINS=4
CONFIGS := default r1 r2 r8 small

RTL := $(addprefix $(ROOT)/rtl/,cht_pkg.sv cht_hash.sv cht_dom_alloc.sv cht_ram_1rw.sv \
  cht_ram_1r1w.sv cht_tag_arb.sv cht_tag_lfsr.sv cht_tag_compare.sv cht_tag_decide.sv cht_tag_prep.sv cht_tag_pipe.sv)
TB := tb_cht_tag_pipe.sv
TB_INC :=

VFLAGS := --binary -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -I$(ROOT)/rtl -I$(CURDIR) --top-module tb_cht_tag_pipe

.PHONY: all run configs clean
all: run

run: $(BUILD)/$(CONFIG)/Vtb_cht_tag_pipe
	$< +verilator+seed+$(SEED) +verilator+rand+reset+2

$(BUILD)/%/Vtb_cht_tag_pipe: $(RTL) $(TB) $(TB_INC)
	mkdir -p $(BUILD)/$*
	verilator $(VFLAGS) $(addprefix +define+,$(DEFS_$*)) -Mdir $(BUILD)/$* $(RTL) $(TB) > $(BUILD)/$*/build.log 2>&1 \
	  || (cat $(BUILD)/$*/build.log; exit 1)

configs:
	for c in $(CONFIGS); do $(MAKE) run CONFIG=$$c || exit 1; done

clean:
	rm -rf $(BUILD)
