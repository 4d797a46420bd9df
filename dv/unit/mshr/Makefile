ROOT     := ../../..
BUILD    := $(ROOT)/build/mshr
DEFINES  ?=
SEED     ?= 1
REQUESTS ?= 4000
PLUSARGS ?=
RTL      := $(ROOT)/rtl/cht_pkg.sv $(ROOT)/rtl/cht_ram_1r1w.sv $(ROOT)/rtl/cht_mshr_pick.sv $(ROOT)/rtl/cht_order_tickets.sv \
            $(ROOT)/rtl/cht_mshr_entry.sv $(ROOT)/rtl/cht_mshr_offer.sv $(ROOT)/rtl/cht_mshr_serve.sv $(ROOT)/rtl/cht_mshr.sv
TB       := tb_cht_mshr.sv
SMALL    := +define+CHT_WAYS=8+CHT_MSHRS=16+CHT_DOMAINS=4
CONFIG   := $(if $(DEFINES),$(subst +,_,$(subst =,_,$(DEFINES))),default)
OBJ      := $(BUILD)/$(CONFIG)

.PHONY: all run regress lint xcheck clean

all: run

$(OBJ)/Vtb_cht_mshr: $(RTL) $(TB)
	mkdir -p $(OBJ)
	verilator --binary -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl $(DEFINES) $(RTL) $(TB) --top-module tb_cht_mshr \
	  -Mdir $(OBJ) -o Vtb_cht_mshr

run: $(OBJ)/Vtb_cht_mshr
	$(OBJ)/Vtb_cht_mshr +seed=$(SEED) +requests=$(REQUESTS) $(PLUSARGS)

# several seeds, a crowded line pool with slow memory, and the small build
regress:
	$(MAKE) run SEED=2 REQUESTS=6000
	$(MAKE) run SEED=3 REQUESTS=6000
	$(MAKE) run SEED=4 REQUESTS=6000 PLUSARGS="+lines=64 +fill_max=300 +sparse"
	$(MAKE) run SEED=5 REQUESTS=6000 PLUSARGS="+lines=4"
	$(MAKE) run SEED=6 REQUESTS=6000 DEFINES=$(SMALL)
	$(MAKE) run SEED=7 REQUESTS=6000 DEFINES=$(SMALL) PLUSARGS="+lines=64 +fill_max=300 +sparse"
	$(MAKE) run SEED=8 REQUESTS=0 DEFINES=+define+CHT_R=1
	$(MAKE) run SEED=9 REQUESTS=0 DEFINES=+define+CHT_R=2
	$(MAKE) run SEED=10 REQUESTS=0 DEFINES=+define+CHT_R=8

lint:
	./lint.sh

xcheck:
	./xcheck.sh

clean:
	rm -rf $(BUILD)/default $(BUILD)/_define_*
