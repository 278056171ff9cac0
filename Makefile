SHELL := /bin/bash
export TMPDIR := /tmp

VARIANT ?= array
DESIGN ?= spt_top_array
UNIT ?=
SEED ?= 1

# units whose mutants run, each added once its own tests pass
MUTANT_UNITS ?= csr desc ingress qrd rot rstore sched tse rts llr egress

LINT_TOPS ?= spt_top_array spt_top_reduced
LINT_UNITS ?= spt_rst_sync spt_rst_copy spt_ram_1r1w spt_rr_pick
LINT_PARAMS_spt_ram_1r1w := -GDepth=512 -GWidth=40

SYN_WORK ?= $(CURDIR)/build/syn

# harness compile jobs (0 is one a core) and the compiler cache that mutant builds lean on
HARNESS_JOBS ?= 0
HARNESS_FLAGS ?=
UNIT_JOBS ?= 0
COVERAGE_FLAGS := --coverage-line --coverage-user
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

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
# Every build is flattened at full size, so the checks also see loops through module ports. A
# module-by-module check at full size needs nearly as much time and memory.
elab_script = read_slang --top $(1) $(call check_sources,$(1)); hierarchy -check -top $(1); proc; \
  flatten; select -assert-none $(LATCH_CELLS); check -assert

.PHONY: lint lint-format elab test unit harness model link-ldpc link accuracy formal synth synth-glue sta pnr flow-home coverage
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

# VARIANT="array reduced" runs both lists in one pool of SPT_TEST_JOBS slots
test:
	dv/run_tests.sh $(foreach variant,$(VARIANT),dv/tests/$(variant).list)

# unit testbench, built and run from a random initial state, once or once for each of SEEDS,
# each seed its own process and SEED_JOBS of them at a time
SEEDS ?=
SEED_JOBS ?= $(if $(filter 0,$(UNIT_JOBS)),$(shell nproc),$(UNIT_JOBS))
# Two benches are built unoptimized, because they run in seconds either way. The egress bench's
# main initial block becomes one coroutine of about 120,000 lines, which g++ needs over 6 minutes
# to optimize, and the QR bench builds in a third of its time at -Os.
UNIT_OPT_spt_egress := -MAKEFLAGS OPT_FAST=-O0
UNIT_OPT_spt_qrd := -MAKEFLAGS OPT_FAST=-O0
# Each lane-count bench runs its part at the shipped count and at the reduced count of its layout,
# read from syn/config.mk so that the two cannot drift apart.
reduced_lanes = $(shell sed -n 's/^PNR_PARAMS_$(1) ?= LaneCount \([0-9][0-9]*\)$$/\1/p' syn/config.mk)
UNIT_PARAMS_spt_rot_mac = -GReducedLanes=$(call reduced_lanes,spt_rot_mac)
UNIT_PARAMS_spt_qrd_lanes = -GReducedLanes=$(call reduced_lanes,spt_qrd_lanes)
UNIT_PARAMS_spt_qrd_pivot = -GReducedLanes=$(call reduced_lanes,spt_qrd_pivot)
# GCC's precompiled header differs between two copies of the tree, so with it the compiler cache
# missed every file of a mutant's copy. Without it a copy compiles only the files of its change.
# Verilator's makefile still builds the two headers that nothing includes, so they are only
# preprocessed.
PCH_MAKE := VK_PCH_I_FAST= VK_PCH_I_SLOW= CFG_CXXFLAGS_PCH=-E
NO_PCH := $(foreach flag,$(PCH_MAKE),-MAKEFLAGS $(flag))
# UNIT_MACROS=1 builds the RAM wrappers from the register-file macros, with the netlist models
UNIT_MACROS ?=
unit_dir = build/unit/$(UNIT)$(if $(UNIT_MACROS),_macros)
unit_macro_sources = $(if $(UNIT_MACROS),+define+SPT_ASAP7_MACROS $(wildcard dv/netlist/fakeregfile_*.v))
unit:
	@test -n "$(UNIT)" || { echo "unit: set UNIT=<name>"; exit 1; }
	@mkdir -p $(unit_dir)
	verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	  -j $(UNIT_JOBS) --output-groups 0 $(NO_PCH) $(UNIT_OPT_$(UNIT)) $(UNIT_PARAMS_$(UNIT)) \
	  --quiet -CFLAGS -I$(CURDIR)/dv/model --top-module tb_$(UNIT) $(unit_macro_sources) \
	  -f dv/unit/$(UNIT)/files.f dv/unit/$(UNIT)/tb_$(UNIT).sv \
	  -Mdir $(unit_dir) -o tb_$(UNIT)
ifeq ($(strip $(SEEDS)),)
	$(unit_dir)/tb_$(UNIT) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  | tee $(unit_dir)/run.log; test $${PIPESTATUS[0]} -eq 0
	@grep -q '^PASS' $(unit_dir)/run.log && ! grep -q '^FAIL' $(unit_dir)/run.log \
	  || { echo "unit $(UNIT): no PASS line"; exit 1; }
else
	rm -f $(unit_dir)/seed_*.log
	printf '%s\n' $(SEEDS) | xargs -P $(SEED_JOBS) -I '{}' sh -c '$(unit_dir)/tb_$(UNIT) \
	  +verilator+rand+reset+2 +verilator+seed+{} +seed={} > $(unit_dir)/seed_{}.log 2>&1 \
	  || echo "exit status $$?" >> $(unit_dir)/seed_{}.log'
	@failed=; for seed in $(SEEDS); do \
	  log=$(unit_dir)/seed_$$seed.log; \
	  grep -q '^PASS' $$log && ! grep -q '^FAIL\|^exit status' $$log || failed="$$failed $$seed"; \
	done; \
	test -z "$$failed" || { echo "unit $(UNIT): seeds failed:$$failed"; exit 1; }; \
	echo "unit $(UNIT): PASS, seeds $(words $(SEEDS))"
endif

# one-line faults of the enabled units, each built and tested on its own copy of rtl/
# MUTANT_LISTS is the status file of test lists that run beside, whose builds and results the
# mutants wait for, and whose slots (MUTANT_MORE_JOBS) they take once the lists end
MUTANT_JOBS ?= 2
MUTANT_LISTS ?=
MUTANT_MORE_JOBS ?= 0
# MUTANT_IDLE is written once every mutant has ended, before the baselines wait for the lists
MUTANT_IDLE ?=
.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) \
	  $(if $(strip $(MUTANT_LISTS)),--lists-status $(MUTANT_LISTS) --more-jobs $(MUTANT_MORE_JOBS)) \
	  $(if $(strip $(MUTANT_IDLE)),--idle-file $(MUTANT_IDLE))

# bit-exact model self-tests
model:
	@mkdir -p build/model
	g++ -std=c++17 -O2 -o build/model/test_model dv/model/test_model.cpp dv/model/spt_model.cpp \
	  dv/model/spt_job_model.cpp dv/model/spt_model_dpi.cpp
	build/model/test_model

# LDPC codes against their generator, and the 8-bit decoder against the one in double
LINK := build/link
link-ldpc:
	@mkdir -p $(LINK)
	python3 dv/link/ldpc_base.py | diff -u dv/harness/ldpc_base.inc - \
	  || { echo "link-ldpc: dv/harness/ldpc_base.inc differs from its generator"; exit 1; }
	g++ -std=c++17 -O2 -Idv/harness -o $(LINK)/test_ldpc dv/link/test_ldpc.cpp dv/harness/ldpc.cpp \
	  dv/harness/link_float.cpp dv/harness/stimulus.cpp
	$(LINK)/test_ldpc

# long link runs of both builds, outside CI: block errors against the float detector over 512 blocks a
# build, and the hog beside a stalled decoder over 100,000-cycle windows
link:
	SPT_TEST_TIMEOUT=$${SPT_TEST_TIMEOUT:-7200} dv/run_tests.sh dv/tests/link.list

# accuracy of the bit-exact model against exhaustive max-log; the test lists run it with a smaller
# ACC_COUNT, which checks the first elements of the same draws
ACC := build/accuracy
ACC_COUNT ?= 20000
ACC_RUNS := 4:16:10:64 4:16:15:64 4:16:20:64 4:16:0:127 2:256:10:64 2:256:15:64 2:256:20:64 2:256:5:127
# flagged jobs on the same draws, with consistent Gaussian a-priori LLRs at a mutual information of 0.5
ACC_APRI_RUNS := 4:16:0:127 2:256:5:127
ACC_APRI_SIGMA := 2.0435
accuracy:
	@mkdir -p $(ACC)
	g++ -std=c++17 -O2 -o $(ACC)/spt_model_cli dv/model/spt_model_cli.cpp dv/model/spt_model.cpp
	set -eo pipefail; for run in $(ACC_RUNS); do \
	  IFS=: read layers qam snr clip <<< "$$run"; name=$(ACC)/n$${layers}_q$${qam}_$${snr}db_c$${clip}; \
	  python3 dv/float/accuracy.py gen --layers $$layers --qam $$qam --snr-db $$snr --clip $$clip \
	    --count $(ACC_COUNT) --seed 20000 --group 64 --out $$name.cases; \
	  $(ACC)/spt_model_cli --cases $$name.cases --out $$name.res --list 16 --sparse 16 --budget 1048575; \
	  python3 dv/float/accuracy.py compare --cases $$name.cases --results $$name.res \
	    --llr-bound 0.99 --max-flagged 0 | tee $$name.txt; \
	done
	set -eo pipefail; for run in $(ACC_APRI_RUNS); do \
	  IFS=: read layers qam snr clip <<< "$$run"; name=$(ACC)/apri_n$${layers}_q$${qam}_$${snr}db_c$${clip}; \
	  python3 dv/float/accuracy.py gen --layers $$layers --qam $$qam --snr-db $$snr --clip $$clip \
	    --count $(ACC_COUNT) --seed 20000 --group 64 --apri-sigma $(ACC_APRI_SIGMA) --out $$name.cases; \
	  $(ACC)/spt_model_cli --cases $$name.cases --out $$name.res --list 16 --sparse 16 --budget 1048575; \
	  python3 dv/float/accuracy.py compare --cases $$name.cases --results $$name.res \
	    --llr-bound 0.99 --max-flagged 0 | tee $$name.txt; \
	done
	python3 dv/float/accuracy.py gen --layers 4 --qam 16 --snr-db 15 --count $(ACC_COUNT) --seed 15 \
	  --group 64 --out $(ACC)/default_budget.cases
	$(ACC)/spt_model_cli --cases $(ACC)/default_budget.cases --out $(ACC)/default_budget.res \
	  --list 8 --sparse 15 --budget 128
	set -o pipefail; python3 dv/float/accuracy.py compare --cases $(ACC)/default_budget.cases \
	  --results $(ACC)/default_budget.res --ml-bound 0.995 | tee $(ACC)/default_budget.txt

# front-end models of the link: the fixed-point FFT against a long-double DFT, then the chain from
# coded bits to sample and channel codes, detected by zero forcing
LINK_MODEL_SOURCES = dv/harness/stimulus.cpp dv/harness/ldpc.cpp $(wildcard dv/harness/link_*.cpp)
.PHONY: link-models
link-models:
	@mkdir -p build/link
	g++ -std=c++17 -O2 -Wall -Wextra -Idv/harness -o build/link/test_link_fft dv/link/test_link_fft.cpp \
	  $(LINK_MODEL_SOURCES)
	g++ -std=c++17 -O2 -Wall -Wextra -Idv/harness -o build/link/test_link_chain dv/link/test_link_chain.cpp \
	  $(LINK_MODEL_SOURCES)
	build/link/test_link_fft
	build/link/test_link_chain

# share bound, deficit accounting and reorder flags unbounded, the whole egress to depth 18
formal:
	@mkdir -p build/formal
	cd formal && sby -f --prefix ../build/formal/spt_sched_drr spt_sched_drr.sby
	cd formal && sby -f --prefix ../build/formal/spt_egress_rob spt_egress_rob.sby
	cd formal && sby -f --prefix ../build/formal/spt_egress spt_egress.sby

# array harness in obj_dir, reduced harness in obj_dir_reduced
# every generated file compiles on its own, so a rebuild after a one-line change misses the
# compiler cache only in the files that the change touched
# The evaluation code and the harness are compiled with -Os, Verilator's default (top_throughput on
# a coverage harness ran in 44.9 s against 46.0 s at -O2, side by side on a quiet machine), and the
# code that runs once (constructors, initial blocks, coverage setup) without optimization, because
# with it that code takes much of the compile time and none of the run time.
HARNESS_FAST ?= -Os
HARNESS_MAKE = OPT_FAST=$(HARNESS_FAST) OPT_GLOBAL=-O2 OPT_SLOW=-O0
HARNESS_OPT = $(foreach flag,$(HARNESS_MAKE),-MAKEFLAGS $(flag))
# HARNESS_STEP=verilate stops before the compile and HARNESS_STEP=compile runs only the compile, so
# that the mutants can choose the optimization from what the verilator output shows
HARNESS_STEP ?=
harness_make_jobs = $(if $(filter 0,$(HARNESS_JOBS)),$(shell nproc),$(HARNESS_JOBS))
harness:
	@test -n "$(HARNESS_DIR_$(VARIANT))" || { echo "harness: VARIANT must be array or reduced"; exit 1; }
	rm -f $(HARNESS_DIR_$(VARIANT))/spt_harness
ifeq ($(HARNESS_STEP),compile)
	$(MAKE) -C $(HARNESS_DIR_$(VARIANT)) -f Vspt_top_$(VARIANT).mk -j $(harness_make_jobs) \
	  $(HARNESS_MAKE) $(PCH_MAKE)
else
	mkdir -p $(HARNESS_DIR_$(VARIANT))
	verilator --cc --exe $(if $(HARNESS_STEP),,--build) -j $(HARNESS_JOBS) --output-groups 0 --assert -Wno-fatal \
	  --x-assign unique --x-initial unique $(HARNESS_FLAGS) $(HARNESS_OPT) $(NO_PCH) \
	  -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/harness \
	  -CFLAGS -DSPT_VARIANT_$(VARIANT) --top-module spt_top_$(VARIANT) \
	  dv/harness/spt_harness.vlt -f $(call build_list,spt_top_$(VARIANT)) $(wildcard dv/checkers/*.sv) \
	  $(wildcard dv/harness/*.sv) \
	  $(HARNESS_SOURCES) \
	  --Mdir $(HARNESS_DIR_$(VARIANT)) -o spt_harness
endif

# line, branch-arm and cover-point counts of every top-level test, on harnesses of their own
COV := build/cov
COVERAGE_VARIANTS := array reduced

.PHONY: $(addprefix coverage-harness-,$(COVERAGE_VARIANTS)) coverage-merge

coverage: $(addprefix coverage-harness-,$(COVERAGE_VARIANTS))
	dv/coverage/run.sh $(COV) $(COVERAGE_VARIANTS)

$(addprefix coverage-harness-,$(COVERAGE_VARIANTS)): coverage-harness-%:
	$(MAKE) harness VARIANT=$* HARNESS_DIR_$*=$(COV)/obj_$* HARNESS_FLAGS="$(COVERAGE_FLAGS)"

# the same report from the counts that make test left in $(COV)/data, when its harnesses were
# built with HARNESS_FLAGS="$(COVERAGE_FLAGS)" and SPT_COVERAGE_DIR=$(COV)/data was set
coverage-merge:
	dv/coverage/run.sh --collected $(COV) $(COVERAGE_VARIANTS)

ORFS := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  SPT_ROOT=$(CURDIR) SPT_DESIGN=$(DESIGN) WORK_HOME=$(SYN_WORK)

synth synth-glue sta pnr: flow-home

flow-home:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "set FLOW_HOME to the OpenROAD flow folder"; exit 1; }

# layout of every unit, or of the one given as DESIGN, each in its own folder and checked at the end
PNR_UNITS ?= spt_csr spt_desc spt_ingress spt_qrd spt_rot spt_rstore spt_sched spt_tse spt_rts \
  spt_llr spt_egress
PNR_CORES ?= 3
PNR_WORK = $(CURDIR)/build/pnr

# units past about 40,000 cells laid out by their parts, each part as its own design in
# build/pnr/<part>, so the unit's own logic outside its parts is not laid out
PNR_PARTS_spt_tse ?= spt_tse_pd spt_tse_list spt_tse_load spt_tse_ctx spt_tse_apri
PNR_PARTS_spt_ingress ?= spt_ingress_ant spt_ingress_chan spt_ingress_jobs spt_ingress_track
PNR_PARTS_spt_rts ?= spt_rts_seq spt_rts_lambda spt_rts_row spt_rts_apri
PNR_PARTS_spt_ingress_ant ?= spt_ingress_ant_stream spt_ingress_ant_table
# the MAC lanes, pivot unit and rotation MAC run at the reduced lane counts of syn/config.mk
PNR_PARTS_spt_qrd ?= spt_qrd_arb spt_qrd_load spt_qrd_seq spt_qrd_lanes spt_qrd_pivot spt_qrd_sqrt \
  spt_lvlconst spt_qrd_out
PNR_PARTS_spt_rot ?= spt_rot_arb spt_rot_mac spt_rot_qbuf
PNR_PARTS_spt_tse_pd ?= spt_tse_pd_terms spt_tse_pd_child

# units and parts past about 40,000 cells that neither a parameter nor parts bring under
PNR_OVERSIZE ?=

ifeq ($(origin DESIGN),command line)
ifneq ($(PNR_PARTS_$(DESIGN)),)
pnr:
	failed=; for part in $(PNR_PARTS_$(DESIGN)); do \
	  $(MAKE) pnr DESIGN=$$part || failed="$$failed $$part"; \
	done; \
	test -z "$$failed" || { echo "pnr $(DESIGN): FAIL (parts failed:$$failed)"; exit 1; }; \
	echo "pnr $(DESIGN): PASS (parts $(PNR_PARTS_$(DESIGN)))"
else
pnr:
	@test -z "$(filter $(DESIGN),$(PNR_OVERSIZE))" || \
	  { echo "pnr $(DESIGN): FAIL (past the layout size and no parameter of its own reduces it)"; exit 1; }
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk SPT_ROOT=$(CURDIR) \
	  SPT_DESIGN=$(DESIGN) WORK_HOME=$(PNR_WORK)/$(DESIGN) NUM_CORES=$(PNR_CORES) finish
	python3 scripts/pnr_report.py $(PNR_WORK)/$(DESIGN) $(DESIGN)
endif
else
pnr:
	failed=; for unit in $(PNR_UNITS); do \
	  $(MAKE) pnr DESIGN=$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "pnr failed:$$failed"; exit 1; }
endif

# A full-size top is synthesized around its largest units as black boxes, and each of those once on
# its own. The engine is one in both builds, and the array build adds spt_qrd and spt_rot.
SYN_TOPS := spt_top_array spt_top_reduced
SYN_BLACKBOXES_spt_top_reduced := spt_engine
SYN_BLACKBOXES_spt_top_array := spt_engine spt_qrd spt_rot
ENGINE_WORK ?= $(SYN_WORK)
QRD_WORK ?= $(SYN_WORK)
ROT_WORK ?= $(SYN_WORK)
UNIT_WORK_spt_engine = $(ENGINE_WORK)
UNIT_WORK_spt_qrd = $(QRD_WORK)
UNIT_WORK_spt_rot = $(ROT_WORK)
SYN_VARIANT ?= base
SYN_TOP_PARAMS ?=
syn_netlist = $(1)/results/asap7/$(2)/$(3)/1_2_yosys.v
IS_TOP := $(filter $(DESIGN),$(SYN_TOPS))
SYN_BLACKBOXES = $(if $(IS_TOP),$(SYN_BLACKBOXES_$(DESIGN)))

ORFS_TOP = $(ORFS) FLOW_VARIANT=$(SYN_VARIANT) \
  $(if $(SYN_BLACKBOXES),SYNTH_BLACKBOXES="$(SYN_BLACKBOXES)") \
  $(if $(SYN_TOP_PARAMS),VERILOG_TOP_PARAMS="$(SYN_TOP_PARAMS)")

# A top stops at its netlist, because the flow's database step cannot read the black-box parameter.
# The flow makes each unit's netlist depend on every file of the build's list, so a change anywhere
# synthesizes the units again. SYN_KEEP_UNITS=1 keeps a unit netlist that exists, for a change that
# leaves the unit's own RTL alone.
SYN_KEEP_UNITS ?=
syn_keep = $(and $(SYN_KEEP_UNITS),$(wildcard $(call syn_netlist,$(UNIT_WORK_$(1)),$(1),base)))
synth:
	$(foreach unit,$(SYN_BLACKBOXES),$(if $(call syn_keep,$(unit)),,$(MAKE) synth DESIGN=$(unit) \
	  SYN_WORK=$(UNIT_WORK_$(unit)) SYN_VARIANT=base SYN_TOP_PARAMS= && )) true
	$(ORFS_TOP) $(if $(IS_TOP),$(call syn_netlist,$(SYN_WORK),$(DESIGN),$(SYN_VARIANT)),synth)

# the logic of a unit outside its layout parts, with the parts as black boxes
synth-glue:
	@test -n "$(PNR_PARTS_$(DESIGN))" || { echo "synth-glue: $(DESIGN) has no layout parts"; exit 1; }
	$(ORFS) FLOW_VARIANT=glue SYNTH_BLACKBOXES="$(PNR_PARTS_$(DESIGN))" \
	  $(call syn_netlist,$(SYN_WORK),$(DESIGN),glue)

# A top is timed against liberty models of its black-box units (STA_ENGINE=model), because sixteen
# flat engine netlists need about 16 GB in OpenSTA. STA_ENGINE=netlist links the flat netlists.
STA_ENGINE ?= model
STA_MODEL := build/sta/model
STA_MODEL_TOLERANCE ?= 1.0
STA_MODEL_UNITS = $(or $(SYN_BLACKBOXES),$(SYN_BLACKBOXES_spt_top_array))
STA_MODEL_LIBS = $(foreach unit,$(STA_MODEL_UNITS),$(foreach corner,WC BC,$(foreach delay,max min,\
  $(STA_MODEL)/$(unit)_$(corner)_$(delay).lib)))
STA_ENGINE_UNITS_model := engine *u_engine
STA_ENGINE_UNITS_netlist := tse u_tse.* rts u_rts.* llr u_llr.*
STA_FRONT_UNITS_model := qrd *u_qrd rot *u_rot
STA_FRONT_UNITS_netlist := qrd_load u_load.* qrd_seq u_seq.* qrd_lanes u_lanes.* qrd_pivot u_pivot.* \
  qrd_sqrt u_sqrt.* qrd_lvlconst u_lvlconst.* qrd_out u_out.* rot_mac u_mac.* rot_qbuf u_qbuf.*

# endpoint patterns of each unit, for the per-unit slack of the stitched netlist
STA_UNITS_spt_engine := $(STA_ENGINE_UNITS_netlist)
STA_UNITS_spt_qrd := arb u_arb.* load u_load.* seq u_seq.* lanes u_lanes.* pivot u_pivot.* \
  sqrt u_sqrt.* lvlconst u_lvlconst.* out u_out.* buffers gen_buffer*
STA_UNITS_spt_rot := arb u_arb.* mac u_mac.* qbuf u_qbuf.*
STA_UNITS_spt_top_reduced := rst_sync u_core.u_rst_sync.* csr u_core.u_csr.* desc u_core.u_desc.* \
  ingress u_core.u_ingress.* rstore u_core.u_backend.u_rstore.* sched u_core.u_backend.u_sched.* \
  egress u_core.u_backend.u_egress.* $(STA_ENGINE_UNITS_$(STA_ENGINE))
STA_UNITS_spt_top_array := $(STA_UNITS_spt_top_reduced) $(STA_FRONT_UNITS_$(STA_ENGINE))

# output flops of the units' reset copies, whose unbuffered trees are ideal before placement
STA_RESET_FLOPS = $(if $(filter spt_top_array spt_top_reduced spt_engine,$(DESIGN)),*u_*_rst.rst_n_o*)

STA_NETLISTS = build/sta/$(DESIGN).v $(strip $(if $(filter netlist,$(STA_ENGINE)),\
  $(foreach unit,$(SYN_BLACKBOXES),$(call syn_netlist,$(UNIT_WORK_$(unit)),$(unit),base))))
STA_MODELS = $(strip $(if $(filter model,$(STA_ENGINE)),$(foreach unit,$(SYN_BLACKBOXES),\
  $(foreach corner,WC BC,$(foreach delay,max min,$(corner) $(delay) $(STA_MODEL)/$(unit)_$(corner)_$(delay).lib)))))
STA_ENV = SPT_SDC=$(CURDIR)/syn/constraint.sdc SPT_MODEL_DIR=$(STA_MODEL) \
  SPT_MODEL_TOLERANCE=$(STA_MODEL_TOLERANCE)

.PHONY: sta-model

# a setup and a hold model of each black-box unit at each corner, checked against its flat netlist at
# its ports
sta-model: $(STA_MODEL_LIBS)

define sta_model_rule
$(STA_MODEL)/$(1)_%_max.lib $(STA_MODEL)/$(1)_%_min.lib: $(call syn_netlist,$(UNIT_WORK_$(1)),$(1),base)
	@mkdir -p $(STA_MODEL)
	$$(STA_ENV) SPT_DESIGN=$(1) SPT_CORNER=$$* SPT_NETLISTS=$$< sta -exit syn/sta_model.tcl 2>&1 \
	  | grep -v '^Warning' > $(STA_MODEL)/$(1)_$$*.txt; test $$$${PIPESTATUS[0]} -eq 0 \
	  || { rm -f $(STA_MODEL)/$(1)_$$*_*.lib; tail -5 $(STA_MODEL)/$(1)_$$*.txt; exit 1; }
	$$(STA_ENV) SPT_DESIGN=$(1) SPT_CORNER=$$* sta -exit syn/sta_model_check.tcl 2>&1 \
	  | grep -v '^Warning' | tee $(STA_MODEL)/$(1)_$$*_check.txt; test $$$${PIPESTATUS[0]} -eq 0 \
	  || { rm -f $(STA_MODEL)/$(1)_$$*_*.lib; exit 1; }
endef

$(foreach unit,$(SYN_BLACKBOXES_spt_top_array),$(eval $(call sta_model_rule,$(unit))))

# A black-box instance keeps the parameters of its RTL, the generate variables of spt_qrd among them,
# which OpenSTA's netlist reader rejects. Its timing comes from its model, so they are dropped.
empty :=
space := $(empty) $(empty)
STA_STRIP_PARAMETERS = $(if $(SYN_BLACKBOXES),perl -0pi -e \
  's/^(  (?:$(subst $(space),|,$(strip $(SYN_BLACKBOXES))))) \#\(\n(?:    \.[^\n]*\n)*  \) /$$1 /mg' \
  build/sta/$(DESIGN).v)

# setup, hold, recovery and removal at both corners of the stitched netlists, with no wires; each
# check must report a slack of zero or more, and recovery and removal may be missing only in a design
# without a reset port
STA_CHECKS := setup WC|hold WC|setup BC|hold BC|recovery WC|removal WC|recovery BC|removal BC
sta: $(if $(STA_MODELS),$(STA_MODEL_LIBS))
	@mkdir -p build/sta
	cp $(call syn_netlist,$(SYN_WORK),$(DESIGN),$(SYN_VARIANT)) build/sta/$(DESIGN).v
	$(STA_STRIP_PARAMETERS)
	$(STA_ENV) SPT_DESIGN=$(DESIGN) SPT_NETLISTS="$(STA_NETLISTS)" SPT_MODELS="$(STA_MODELS)" \
	  SPT_RESET_FLOPS="$(STA_RESET_FLOPS)" SPT_UNITS="$(STA_UNITS_$(DESIGN))" sta -exit syn/sta_stitched.tcl 2>&1 | grep -v '^Warning' \
	  | tee build/sta/$(DESIGN).txt; test $${PIPESTATUS[0]} -eq 0
	@awk -v checks='$(STA_CHECKS)' 'BEGIN { count = split(checks, wanted, "|") } \
	  /^no reset port$$/ { resetless = 1 } \
	  /^(setup|hold|recovery|removal) (WC|BC) worst slack / { check = $$1 " " $$2; seen[check]++; \
	    if (NF == 8 && $$5 ~ /^-?[0-9]+\.[0-9]$$/ && $$6 == "ps" && $$7 == "at") slack[check] = $$5; \
	    if (NF == 5 && $$5 == "none" && $$1 ~ /^re/) unused[check] = 1 } \
	  END { for (i = 1; i <= count; i++) { check = wanted[i]; \
	      if (resetless && seen[check] == 1 && check in unused) continue; \
	      if (seen[check] != 1 || !(check in slack)) { print "sta: " check " missing or unparsed"; failed = 1 } \
	      else if (slack[check] ~ /^-/) { print "sta: " check " slack " slack[check] " ps"; failed = 1 } } \
	    print "sta $(DESIGN): " (failed ? "FAIL" : "PASS"); exit failed }' build/sta/$(DESIGN).txt

# netlist simulation of the reduced build at NETSIM_ENGINES engines, on the platform's cell models
NETSIM_ENGINES ?= 1
NETSIM_JOBS ?= 2
NETSIM_VARIANT := engines$(NETSIM_ENGINES)
NETSIM := build/netsim
NETSIM_TEST ?= --test=random --tenants=1 --layers=4 --qam=16 --elems=32 --group=32 --jobs=2 \
  --list=4 --sparse=4 --snr-db=12 --seed=netsim
CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(wildcard $(CELL_DIR)/*RVT*.v) $(CELL_DIR)/empty.v
MACRO_MODELS := $(wildcard dv/netlist/fakeregfile_*.v)
# NETSIM_TOP and NETSIM_ENGINE can name changed copies of the netlists, to show that the checks fail on them
NETSIM_TOP ?= $(call syn_netlist,$(SYN_WORK),spt_top_reduced,$(NETSIM_VARIANT))
NETSIM_ENGINE ?= $(call syn_netlist,$(ENGINE_WORK),spt_engine,base)
NETSIM_NETLISTS = $(NETSIM)/spt_top_reduced.v $(NETSIM_ENGINE)

NETSIM_RTL := $(NETSIM)/rtl
NETSIM_RECORD := $(NETSIM)/replay
NETSIM_CELLS := $(NETSIM)/cells

.PHONY: netsim netsim-synth netsim-macros netsim-harness netsim-reset netsim-record netsim-replay

netsim: netsim-reset netsim-replay

netsim-synth:
	$(MAKE) synth DESIGN=spt_top_reduced SYN_VARIANT=$(NETSIM_VARIANT) SYN_TOP_PARAMS="EngineCount $(NETSIM_ENGINES)"

netsim-macros:
	@mkdir -p $(NETSIM)
	cp $(NETSIM_TOP) $(NETSIM)/spt_top_reduced.v
	@test -f $(NETSIM_ENGINE) || { echo "netsim: no engine netlist $(NETSIM_ENGINE)"; exit 1; }
	python3 dv/netlist/check_macros.py --platform $(FLOW_HOME)/platforms/asap7 $(MACRO_MODELS)

# one top-level test of the harness against the model
# The netlist has no release probe, so its tenant-ready bits are left to the RTL run of netsim-record,
# which checks them against the model, and to the replay, which compares the netlist's with it.
netsim-harness: netsim-macros
	@mkdir -p $(NETSIM)
	rm -f $(NETSIM)/obj/spt_harness $(NETSIM)/harness.log
	verilator --cc --exe --build -j $(NETSIM_JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --x-assign unique --x-initial unique -CFLAGS -O1 -CFLAGS -I$(CURDIR)/dv/model \
	  -CFLAGS -I$(CURDIR)/dv/harness -CFLAGS -DSPT_VARIANT_reduced --top-module spt_top_reduced \
	  $(NETSIM_NETLISTS) $(CELL_MODELS) $(MACRO_MODELS) $(HARNESS_SOURCES) \
	  --Mdir $(NETSIM)/obj -o spt_harness > $(NETSIM)/harness_build.log 2>&1 \
	  || { tail -20 $(NETSIM)/harness_build.log; exit 1; }
	$(NETSIM)/obj/spt_harness --variant=reduced $(NETSIM_TEST) --ready-bits=off | tee $(NETSIM)/harness.log; \
	  test $${PIPESTATUS[0]} -eq 0
	@grep -q '^PASS' $(NETSIM)/harness.log || { echo "netsim: no PASS line"; exit 1; }

# the test on the RTL at NETSIM_ENGINES engines, recording every port each cycle and the model's beats
netsim-record:
	@mkdir -p $(NETSIM)
	rm -f $(NETSIM_RECORD).cycles $(NETSIM_RECORD).beats $(NETSIM)/record.log
	$(MAKE) harness VARIANT=reduced HARNESS_DIR_reduced=$(NETSIM_RTL) HARNESS_JOBS=$(NETSIM_JOBS) \
	  HARNESS_FLAGS="-GEngineCount=$(NETSIM_ENGINES)"
	$(NETSIM_RTL)/spt_harness --variant=reduced $(NETSIM_TEST) --record=$(NETSIM_RECORD) \
	  | tee $(NETSIM)/record.log; test $${PIPESTATUS[0]} -eq 0
	@grep -q '^PASS' $(NETSIM)/record.log || { echo "netsim: the RTL run did not pass"; exit 1; }

# the recorded inputs on the netlist in Icarus, every output and every model beat compared
# flops and macro words start at X; NETSIM_START=zero starts them at 0, to tell X pessimism of the
# cell models from a real dependence on an unwritten value
NETSIM_START ?= x
NETSIM_REPLAY_CELLS = $(if $(filter zero,$(NETSIM_START)),$(addprefix $(NETSIM_CELLS)/,$(notdir $(CELL_MODELS))),$(CELL_MODELS))
netsim-replay: netsim-macros netsim-record
	rm -rf $(NETSIM)/replay.vvp $(NETSIM)/replay.log $(NETSIM_CELLS)
	$(if $(filter zero,$(NETSIM_START)),python3 dv/netlist/zero_init.py --out $(NETSIM_CELLS) $(CELL_MODELS))
	iverilog -g2012 $(if $(filter zero,$(NETSIM_START)),-DSPT_NETSIM_ZERO_INIT) -o $(NETSIM)/replay.vvp \
	  -s tb_netlist_replay rtl/spt_pkg.sv dv/netlist/tb_netlist_replay.sv $(NETSIM_NETLISTS) \
	  $(NETSIM_REPLAY_CELLS) $(MACRO_MODELS) 2>&1 | grep -v 'sorry: ifnone' || true
	@test -f $(NETSIM)/replay.vvp || { echo "netsim: Icarus build failed"; exit 1; }
	vvp -n $(NETSIM)/replay.vvp +cycles=$(NETSIM_RECORD).cycles +beats=$(NETSIM_RECORD).beats \
	  | tee $(NETSIM)/replay.log
	@grep -q '^PASS' $(NETSIM)/replay.log && ! grep -q '^FAIL' $(NETSIM)/replay.log \
	  || { echo "netsim: replay on the netlist failed"; exit 1; }

# from X in Icarus, every control output known once reset is released
netsim-reset: netsim-macros
	@mkdir -p $(NETSIM)
	rm -f $(NETSIM)/reset.vvp $(NETSIM)/reset.log
	iverilog -g2012 -o $(NETSIM)/reset.vvp -s tb_netlist_reset rtl/spt_pkg.sv dv/netlist/tb_netlist_reset.sv \
	  $(NETSIM_NETLISTS) $(CELL_MODELS) $(MACRO_MODELS) 2>&1 | grep -v 'sorry: ifnone' || true
	@test -f $(NETSIM)/reset.vvp || { echo "netsim: Icarus build failed"; exit 1; }
	vvp -n $(NETSIM)/reset.vvp | tee $(NETSIM)/reset.log
	@grep -q '^PASS' $(NETSIM)/reset.log && ! grep -q '^FAIL' $(NETSIM)/reset.log \
	  || { echo "netsim: reset check failed"; exit 1; }
