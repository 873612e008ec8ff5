# Suir-GT build and check targets.
SHELL       := /bin/bash
JOBS        ?= 2
# Test and planted-fault runs use every core unless JOBS is given.
RUN_JOBS    := $(if $(filter file,$(origin JOBS)),$(shell nproc),$(JOBS))
BUILD       := build
CENTRAL_F   := rtl/sgt_central.f
VERILATOR   ?= verilator
# The cold code runs once and is compiled without optimization, since the coverage set-up alone is about
# 24,000 calls in the top bench. Generated functions are split at 2,000 statements, because gcc time grows
# faster than the size of a function and the evaluation steps are otherwise functions of 2 MB each.
BENCH_OPT   := OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0
VFLAGS_SIM  := --cc --exe --build --assert --timing -O2 --output-split-cfuncs 2000 --x-assign unique --x-initial unique \
               -Wno-fatal -Wno-lint -Wno-style -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/coverage -I$(CURDIR)/sw" \
               -MAKEFLAGS "$(BENCH_OPT)" -LDFLAGS -lz --prefix Vtb
# Test benches count line and branch coverage and the checkers' cover properties (COVERAGE=0 to leave out).
COVERAGE    ?= 1
VFLAGS_COV  := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)

.PHONY: all check lint test coverage long elab model formal bench bench_sources bench_build mutants synth place_top unit_sta pnr pnr_mapped gate_top clean

all: check

check:
	JOBS=$(RUN_JOBS) bash syn/check.sh

lint:
	bash syn/lint.sh

elab:
	bash syn/elab.sh

test:
	JOBS=$(RUN_JOBS) bash dv/run_tests.sh

# The test run with coverage, then the line, branch and cover-point figures of dv/coverage/.
coverage:
	JOBS=$(RUN_JOBS) bash dv/run_tests.sh; bash dv/coverage/report.sh

# Target runs too long for the check; a shorter run of each stays in dv/tests.list.
long:
	TEST_LIST=dv/tests_long.list TEST_TIMEOUT=3600 JOBS=$(RUN_JOBS) bash dv/run_tests.sh

# One Verilator bench: dv/tb/$(BENCH)/bench.f names its top, RTL lists, checkers and C++ files. Each
# generated file is compiled alone, because Verilator would otherwise join them in JOBS files, one at
# JOBS=1, and a planted fault's build would miss the compiler cache for all of the top bench's code.
bench:
	@mkdir -p $(BUILD)/tb_$(BENCH)
	$(VERILATOR) $(VFLAGS_SIM) $(VFLAGS_COV) -j $(JOBS) --output-groups 0 -Mdir $(BUILD)/tb_$(BENCH) -o Vtb \
	  -f dv/tb/$(BENCH)/bench.f

# The same for test runs: bench_build runs Verilator for each bench of BENCHES in one pool of JOBS
# processes and compiles a bench as soon as its own C++ is written, so the compiles fill the cores while
# the large benches are still in Verilator. The C++ goes in twice JOBS files, so that no one file holds
# the tail of the pool.
bench_sources:
	@mkdir -p $(BUILD)/tb_$(BENCH)
	$(VERILATOR) $(filter-out --build,$(VFLAGS_SIM)) $(VFLAGS_COV) --output-groups $$(($(JOBS) * 2)) -Mdir $(BUILD)/tb_$(BENCH) \
	  -o Vtb -f dv/tb/$(BENCH)/bench.f

bench_build: $(addprefix bench_build_,$(BENCHES))

bench_build_%:
	@$(MAKE) --no-print-directory bench_sources BENCH=$* >$(BUILD)/bench_$*.log 2>&1
	+@$(MAKE) --no-print-directory -C $(BUILD)/tb_$* -f Vtb.mk $(BENCH_OPT) >>$(BUILD)/bench_$*.log 2>&1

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

# make place_top [SYNTH_BUILD=central|local] [PLACE_REPAIR=1]: the build of make synth placed by the
# flow, with its setup repair after placement if asked, and timed with placement parasitics
place_top:
	PLACE_REPAIR=$(PLACE_REPAIR) bash syn/place_top.sh $(SYNTH_BUILD)

# make unit_sta UNIT=sgt_merge: one unit mapped and timed alone, for comparing a change
unit_sta:
	bash syn/unit_sta.sh $(UNIT)

# make pnr [PNR_UNITS="sgt_dist sgt_cond"]: units of syn/pnr_units.txt through the OpenROAD flow
pnr:
	bash syn/pnr.sh $(PNR_UNITS)

# make pnr_mapped [PNR_UNITS=...]: layout rows synthesized as make pnr does and timed as make synth does
pnr_mapped:
	$(if $(PNR_UNITS),printf '%s\n' $(PNR_UNITS),awk '!/^#/ && NF && $$2 != "parts" { print $$1 }' syn/pnr_units.txt) | \
	  xargs -r -P 2 -I{} bash syn/pnr.sh --mapped {}

# make gate_top: the Central build at two sources synthesized, then its netlist run through a short
# latency test of the top bench and the reset check in Icarus
gate_top:
	bash syn/gate_top.sh

clean:
	rm -rf $(BUILD)
