# build configurations: name and the defines that select it
CONFIGS := default r1 r2 r8 small
DEFS_default :=
DEFS_r1 := CHT_R=1
DEFS_r2 := CHT_R=2
DEFS_r8 := CHT_R=8
DEFS_small := CHT_WAYS=8 CHT_MSHRS=16 CHT_DOMAINS=4
DEFS_pnr := CHT_CAPACITY_KIB=256

BUILD ?= build
RTL_F := rtl/cht_llc.f
JOBS ?= 4
export TMPDIR ?= /tmp

# compiler cache for the Verilator builds
# The sloppiness setting lets ccache store the precompiled headers that Verilator makes.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
endif

.PHONY: all lint lint-format test coverage elab model synth unit-check gls pnr mutants formal clean
all: lint elab test

lint: lint-format $(addprefix lint-,$(CONFIGS))
lint-format:
	@status=0; for f in rtl/*.sv; do \
	  verible-verilog-format --flagfile=rtl/verible-format.flags $$f | diff -q $$f - >/dev/null || \
	    { echo "not formatted: $$f"; status=1; }; \
	done; exit $$status
lint-%:
	verilator --lint-only -Wall -Irtl $(addprefix +define+,$(DEFS_$*)) -f $(RTL_F) --top-module cht_llc
	slang -q -Irtl $(addprefix -D,$(DEFS_$*)) -f $(RTL_F) --top cht_llc

elab: $(addprefix elab-,$(CONFIGS))
elab-%:
	mkdir -p $(BUILD)/elab
	DEFS="$(DEFS_$*)" yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

test:
	dv/run_all.sh

coverage:
	dv/coverage/report.sh

model:
	$(MAKE) -C model

synth:
	syn/run_synth.sh

unit-check:
	syn/unit_check.sh $(UNIT)

gls:
	dv/gls/run.sh

pnr:
	syn/run_pnr.sh

mutants:
	dv/mutants/run_mutants.sh

formal:
	formal/run.sh

clean:
	rm -rf $(BUILD)
