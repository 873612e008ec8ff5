# Suir-GT build and check targets.
SHELL       := /bin/bash
JOBS        ?= 2
# Test and planted-fault runs use every core unless JOBS is given.
RUN_JOBS    := $(if $(filter file,$(origin JOBS)),$(shell nproc),$(JOBS))
BUILD       := build
CENTRAL_F   := rtl/sgt_central.f
VERILATOR   ?= verilator
VFLAGS_SIM  := --cc --exe --build --assert --timing -O2 --x-assign unique --x-initial unique \
               -Wno-fatal -Wno-lint -Wno-style -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/sw" \
               -LDFLAGS -lz --prefix Vtb

.PHONY: all check lint test long elab model formal bench mutants synth pnr clean

all: check

check:
	JOBS=$(RUN_JOBS) bash syn/check.sh

lint:
	bash syn/lint.sh

elab:
	bash syn/elab.sh

test:
	JOBS=$(RUN_JOBS) bash dv/run_tests.sh

# Target runs too long for the check; a shorter run of each stays in dv/tests.list.
long:
	TEST_LIST=dv/tests_long.list TEST_TIMEOUT=3600 JOBS=$(RUN_JOBS) bash dv/run_tests.sh

# One Verilator bench: dv/tb/$(BENCH)/bench.f names its top, RTL lists, checkers and C++ files.
bench:
	@mkdir -p $(BUILD)/tb_$(BENCH)
	$(VERILATOR) $(VFLAGS_SIM) -j $(JOBS) -Mdir $(BUILD)/tb_$(BENCH) -o Vtb -f dv/tb/$(BENCH)/bench.f

model:
	bash dv/formal/run_model.sh

formal:
	bash dv/formal/run_formal.sh

mutants:
	JOBS=$(RUN_JOBS) bash dv/mutants/run_mutants.sh

# make synth [SYNTH_BUILD=central|local]
SYNTH_BUILD ?= central
synth:
	bash syn/synth.sh $(SYNTH_BUILD)

# make pnr [PNR_UNITS="sgt_dist sgt_cond"]: units of syn/pnr_units.txt through the OpenROAD flow
pnr:
	bash syn/pnr.sh $(PNR_UNITS)

clean:
	rm -rf $(BUILD)
