SHELL := /bin/bash
export TMPDIR := /tmp

VARIANT ?= array
DESIGN ?= spt_top_array
UNIT ?=
SEED ?= 1

# units whose mutants run, each added once its own tests pass
MUTANT_UNITS ?= csr desc ingress qrd rot rstore tse rts llr egress

LINT_TOPS ?= spt_top_array spt_top_reduced
LINT_UNITS ?= spt_rst_sync spt_ram_1r1w
LINT_PARAMS_spt_ram_1r1w := -GDepth=512 -GWidth=40

SYN_WORK ?= $(CURDIR)/build/syn

# harness compile jobs (0 is one a core) and the compiler cache that mutant builds lean on
HARNESS_JOBS ?= 0
HARNESS_FLAGS ?=
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache

HARNESS_DIR_array := obj_dir
HARNESS_DIR_reduced := obj_dir_reduced
HARNESS_SOURCES = $(wildcard dv/harness/*.cpp) $(shell grep -L 'int main' dv/model/*.cpp 2> /dev/null)

VERILATOR_LINT := verilator --lint-only -Wall --quiet $(wildcard dv/lint/*.vlt)
SLANG_LINT := slang -q -Wunused -Werror -f dv/lint/slang.f
COMMON_SOURCES := $(shell grep -v '^-' rtl/spt_common.f)

build_list = rtl/$(patsubst spt_top_%,spt_%,$(1)).f

# tops once they exist, otherwise each unit alone
ifneq ($(strip $(LINT_TOPS)),)
CHECK_TARGETS := $(LINT_TOPS)
check_sources = -f $(call build_list,$(1))
else
CHECK_TARGETS := $(LINT_UNITS)
check_sources = -f rtl/spt_common.f $(filter-out $(COMMON_SOURCES),rtl/$(1).sv) $(LINT_PARAMS_$(1))
endif

LATCH_CELLS := t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr
# the engines are identical, so two of them show every loop or driver fault between engines and
# keep the flattened check within the time budget
ELAB_PARAMS := -G EngineCount=2
elab_script = read_slang --top $(1) $(if $(LINT_TOPS),$(ELAB_PARAMS)) $(call check_sources,$(1)); \
  hierarchy -check -top $(1); proc; flatten; \
  select -assert-none $(LATCH_CELLS); check -assert

.PHONY: lint lint-format elab test unit harness model accuracy formal synth sta pnr flow-home coverage
.PHONY: $(addprefix lint-,$(CHECK_TARGETS)) $(addprefix elab-,$(CHECK_TARGETS))

lint: lint-format $(addprefix lint-,$(CHECK_TARGETS))

# every rtl file must be in Verible's default format, and each one that is not is named
FORMAT_SOURCES := $(wildcard rtl/*.sv)
lint-format:
	@test -n "$(FORMAT_SOURCES)" || { echo "lint-format: no rtl/*.sv files"; exit 1; }
	@status=0; for file in $(FORMAT_SOURCES); do \
	  verible-verilog-format --verify $$file || status=1; \
	done; \
	test $$status -eq 0 || echo "lint-format: format with verible-verilog-format --inplace"; \
	exit $$status

$(addprefix lint-,$(CHECK_TARGETS)): lint-%:
	$(VERILATOR_LINT) --top-module $* $(call check_sources,$*)
	$(SLANG_LINT) --top $* $(call check_sources,$*)

elab: $(addprefix elab-,$(CHECK_TARGETS))

$(addprefix elab-,$(CHECK_TARGETS)): elab-%:
	@mkdir -p build/elab
	yosys -q -l build/elab/$*.log -p '$(call elab_script,$*)'

test:
	dv/run_tests.sh dv/tests/$(VARIANT).list

# unit testbench, built and run from a random initial state
unit:
	@test -n "$(UNIT)" || { echo "unit: set UNIT=<name>"; exit 1; }
	@mkdir -p build/unit/$(UNIT)
	verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique -j 0 \
	  --quiet -CFLAGS -I$(CURDIR)/dv/model --top-module tb_$(UNIT) \
	  -f dv/unit/$(UNIT)/files.f dv/unit/$(UNIT)/tb_$(UNIT).sv \
	  -Mdir build/unit/$(UNIT) -o tb_$(UNIT)
	build/unit/$(UNIT)/tb_$(UNIT) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  | tee build/unit/$(UNIT)/run.log; test $${PIPESTATUS[0]} -eq 0
	@grep -q '^PASS' build/unit/$(UNIT)/run.log && ! grep -q '^FAIL' build/unit/$(UNIT)/run.log \
	  || { echo "unit $(UNIT): no PASS line"; exit 1; }

# one-line faults of the enabled units, each built and tested on its own copy of rtl/
.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs 2

# bit-exact model self-tests
model:
	@mkdir -p build/model
	g++ -std=c++17 -O2 -o build/model/test_model dv/model/test_model.cpp dv/model/spt_model.cpp \
	  dv/model/spt_job_model.cpp dv/model/spt_model_dpi.cpp
	build/model/test_model

# accuracy of the bit-exact model against exhaustive max-log, outside CI
ACC := build/accuracy
ACC_RUNS := 4:16:10:64 4:16:15:64 4:16:20:64 4:16:0:127 2:256:10:64 2:256:15:64 2:256:20:64 2:256:5:127
accuracy:
	@mkdir -p $(ACC)
	g++ -std=c++17 -O2 -o $(ACC)/spt_model_cli dv/model/spt_model_cli.cpp dv/model/spt_model.cpp
	set -e; for run in $(ACC_RUNS); do \
	  IFS=: read layers qam snr clip <<< "$$run"; name=$(ACC)/n$${layers}_q$${qam}_$${snr}db_c$${clip}; \
	  python3 dv/float/accuracy.py gen --layers $$layers --qam $$qam --snr-db $$snr --clip $$clip \
	    --count 20000 --seed 20000 --group 64 --out $$name.cases; \
	  $(ACC)/spt_model_cli --cases $$name.cases --out $$name.res --list 16 --sparse 16 --budget 1048575; \
	  python3 dv/float/accuracy.py compare --cases $$name.cases --results $$name.res \
	    --llr-bound 0.99 --max-flagged 0 | tee $$name.txt; \
	done
	python3 dv/float/accuracy.py gen --layers 4 --qam 16 --snr-db 15 --count 20000 --seed 15 \
	  --group 64 --out $(ACC)/default_budget.cases
	$(ACC)/spt_model_cli --cases $(ACC)/default_budget.cases --out $(ACC)/default_budget.res \
	  --list 8 --sparse 15 --budget 128
	python3 dv/float/accuracy.py compare --cases $(ACC)/default_budget.cases \
	  --results $(ACC)/default_budget.res --ml-bound 0.995 | tee $(ACC)/default_budget.txt

# DRR share invariants unbounded, reorder buffer order and completeness bounded at depth 16
formal:
	@mkdir -p build/formal
	cd formal && sby -f --prefix ../build/formal/spt_sched_drr spt_sched_drr.sby
	cd formal && sby -f --prefix ../build/formal/spt_egress spt_egress.sby

# array harness in obj_dir, reduced harness in obj_dir_reduced
harness:
	@test -n "$(HARNESS_DIR_$(VARIANT))" || { echo "harness: VARIANT must be array or reduced"; exit 1; }
	rm -f $(HARNESS_DIR_$(VARIANT))/spt_harness
	mkdir -p $(HARNESS_DIR_$(VARIANT))
	verilator --cc --exe --build -j $(HARNESS_JOBS) --assert -Wno-fatal --x-assign unique --x-initial unique \
	  $(HARNESS_FLAGS) -CFLAGS -O2 -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/harness \
	  -CFLAGS -DSPT_VARIANT_$(VARIANT) --top-module spt_top_$(VARIANT) \
	  dv/harness/spt_harness.vlt -f $(call build_list,spt_top_$(VARIANT)) $(wildcard dv/checkers/*.sv) \
	  $(HARNESS_SOURCES) \
	  --Mdir $(HARNESS_DIR_$(VARIANT)) -o spt_harness

# line, branch-arm and cover-point counts of every top-level test, on harnesses of their own
COV := build/cov
COVERAGE_VARIANTS := array reduced

.PHONY: $(addprefix coverage-harness-,$(COVERAGE_VARIANTS))

coverage: $(addprefix coverage-harness-,$(COVERAGE_VARIANTS))
	dv/coverage/run.sh $(COV) $(COVERAGE_VARIANTS)

$(addprefix coverage-harness-,$(COVERAGE_VARIANTS)): coverage-harness-%:
	$(MAKE) harness VARIANT=$* HARNESS_DIR_$*=$(COV)/obj_$* CCACHE_DIR=$(CURDIR)/$(COV)/ccache \
	  HARNESS_FLAGS="--coverage-line --coverage-user"

ORFS := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  SPT_ROOT=$(CURDIR) SPT_DESIGN=$(DESIGN) WORK_HOME=$(SYN_WORK)

synth sta pnr: flow-home

flow-home:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "set FLOW_HOME to the OpenROAD flow folder"; exit 1; }

synth:
	$(ORFS) synth

pnr:
	$(ORFS) finish

# slow-corner setup timing of the synthesized netlist, with no wires
sta:
	SPT_RESULTS=$(SYN_WORK)/results/asap7/$(DESIGN)/base SPT_DESIGN=$(DESIGN) \
	  sta -exit syn/sta_synth.tcl | grep -v '^Warning'
