# Lucena-MBC checks, tests and models

SHELL := /bin/bash

LMB_ROOT := $(CURDIR)
export LMB_ROOT

# Everything a check writes goes under BUILD, which may be set on the command line
# (make test BUILD=/work/build_a). The runner and the scripts find it as LMB_BUILD.
BUILD := $(LMB_ROOT)/build
override BUILD := $(abspath $(BUILD))
export LMB_BUILD := $(BUILD)
export PYTHONPYCACHEPREFIX ?= $(BUILD)/pycache
WORK := $(BUILD)/infra

PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
MODEL_TWO_TIMEOUT ?= 1800
MODEL_MEMORY ?= 4194304
MODEL_BOUND ?= 10000

# Every rtl/*.f except the simulation models is a shipped build. rtl/<unit>.f has the
# top module lmb_<unit>, and rtl/lmb_top.f has lmb_top.
FILELISTS := $(filter-out rtl/sim_models.f,$(wildcard rtl/*.f))
LINT_TOPS := $(patsubst rtl/%.f,%,$(FILELISTS))
top_of = $(if $(filter lmb_%,$(1)),$(1),lmb_$(1))
SV_FILES = $(shell find rtl -name '*.sv' | sort)
MODELS := $(wildcard model/*.m)

.PHONY: ci lint test regress figures elab model model-selftest mutants mutants-ci coverage format format-check clean

# The tests run in the foreground while lint, elab, the formal proofs and the
# planted faults run beside them, each with its own log. The planted faults take the
# result of each test on the unchanged tree from make test instead of running it again.
# Every check runs even if another fails, and the log ends with the pytest summary.
# The planted-fault copies are built with coverage like the models of make test, because
# only then does the compiler cache hold most of their objects.
CI_LOGS := $(WORK)/ci
CI_BESIDE := lint elab formal mutants-ci

# CPU seconds, user and system, of every child that a recipe's shell has waited for. The
# bash builtin times must run in that shell itself (save_times), and cpu_of reads its file.
save_times = times > $(1)
cpu_of = $$(tail -1 $(1) | \
  awk '{ total = 0; for (i = 1; i <= 2; i++) { split($$i, part, "m"); total += part[1] * 60 + part[2] } printf "%.0f", total }')

# Run lock of the build folder
# make test, regress, figures, coverage, ci and clean hold RUN_LOCK for their whole run, so
# that a second run on the same BUILD fails at once instead of mixing its models, logs and
# coverage data with the first one's. The lock is taken with flock on file descriptor 9,
# which the commands of the recipe inherit, so it lasts until the last of them has ended.
# A make run inside a locked one (make test under make ci) finds the lock on its own
# descriptor 9 and goes on.
RUN_LOCK = $(BUILD)/run.lock
define take_run_lock
mkdir -p $(BUILD); \
if [ "$$(readlink /proc/$$$$/fd/9 2>/dev/null)" = "$$(readlink -f $(RUN_LOCK))" ] && flock -n 9; then :; else \
  exec 9>>$(RUN_LOCK); \
  flock -n 9 || { echo "$@: FAILED, another run holds $(RUN_LOCK) (last taken by" \
    "$$(cat $(RUN_LOCK) 2>/dev/null || echo 'an unknown run')). Two runs on one BUILD would share its" \
    "models, logs and coverage data, so this one needs a BUILD folder of its own."; exit 1; }; \
  echo "make $@, process $$$$, since $$(date -u '+%Y-%m-%d %H:%M:%S UTC')" > $(RUN_LOCK); \
fi;
endef

ci:
	@$(take_run_lock) rm -rf $(LOGS); mkdir -p $(CI_LOGS); status=0; failed=; pids=; start=$$(date +%s); \
	for target in $(CI_BESIDE); do \
	  { begun=$$(date +%s); $(if $(filter 1,$(COVERAGE)),LMB_COVERAGE=1) \
	    $(MAKE) --no-print-directory -k $$target MUTANT_BASELINE=$(RESULTS); rc=$$?; $(call save_times,$(CI_LOGS)/$$target.times); \
	    echo "ci: make $$target took $$(( $$(date +%s) - begun )) s, $(call cpu_of,$(CI_LOGS)/$$target.times) CPU s"; \
	    exit $$rc; } > $(CI_LOGS)/$$target.log 2>&1 & \
	  pids="$$pids $$!"; \
	done; \
	echo "=== make test ($(CI_BESIDE) run beside it)"; \
	$(MAKE) --no-print-directory test 2>&1 | tee $(CI_LOGS)/test.log; \
	if [ $${PIPESTATUS[0]} -ne 0 ]; then status=1; failed="$$failed test"; fi; \
	echo "ci: make test took $$(( $$(date +%s) - start )) s"; \
	echo "=== make figures"; \
	$(MAKE) --no-print-directory figures || { status=1; failed="$$failed figures"; }; \
	echo "=== make coverage"; \
	$(MAKE) --no-print-directory coverage || { status=1; failed="$$failed coverage"; }; \
	set -- $$pids; \
	for target in $(CI_BESIDE); do \
	  wait $$1 || { status=1; failed="$$failed $$target"; }; shift; \
	  echo "=== make $$target"; cat $(CI_LOGS)/$$target.log; \
	done; \
	echo "=== pytest summary"; grep -E "^=+ .* in [0-9.]+s" $(CI_LOGS)/test.log | tail -1 || \
	  { echo "ci: no pytest summary in the test log"; status=1; failed="$$failed test"; }; \
	$(call save_times,$(CI_LOGS)/ci.times); \
	echo "ci: $$(( $$(date +%s) - start )) s in all, $(call cpu_of,$(CI_LOGS)/ci.times) CPU s"; \
	if [ $$status -ne 0 ]; then echo "ci: FAILED:$$failed"; else echo "ci: all checks passed"; fi; \
	exit $$status

lint: $(addprefix lint-,$(LINT_TOPS))

lint-%: rtl/%.f rtl/lint_waivers.vlt
	$(VERILATOR) --lint-only --quiet-stats -Wall --top-module $(call top_of,$*) \
	  rtl/lint_waivers.vlt -f rtl/$*.f -f rtl/sim_models.f
	$(SLANG) --quiet -Werror --error-limit=0 --top $(call top_of,$*) -f rtl/$*.f -f rtl/sim_models.f

# make test first builds every testbench model, one test per model, BUILD_WORKERS at
# once with BUILD_JOBS compilers each, and then runs every test on the finished models,
# longest first (dv/common/lmb_run_times.py), one per core. Each test's simulator output
# is kept in $(BUILD)/logs, and each outcome with its run and CPU seconds in
# $(BUILD)/logs/results. Pytest exits with 5 when it collected no test, which fails here
# like any other error. make test runs the seeds of CI and make regress every seed
# (LMB_REGRESS), both on models built with line and branch coverage unless COVERAGE=0, one
# data file per simulation in $(BUILD)/coverage/data.
LOGS := $(BUILD)/logs
RESULTS := $(LOGS)/results
COVERAGE_DIR := $(BUILD)/coverage
NPROC := $(shell nproc 2>/dev/null || echo 4)
TEST_JOBS ?= $(NPROC)
BUILD_WORKERS ?= $(shell echo $$(( $(NPROC) / 2 > 2 ? $(NPROC) / 2 : 2 )))
BUILD_JOBS ?= 2
COVERAGE ?= 1

# Every model build, of make test, make regress or a planted-fault copy, runs BUILD_JOBS
# compilers, and the lmb_top model one per core
export LMB_BUILD_JOBS := $(BUILD_JOBS)
export LMB_TOP_BUILD_JOBS ?= $(NPROC)
SUITE_ENV = $(if $(filter 1,$(COVERAGE)),LMB_COVERAGE=1 LMB_COVERAGE_DATA=$(COVERAGE_DIR)/data)

define run_suite
	@$(take_run_lock) rm -rf $(LOGS) $(COVERAGE_DIR)/data; mkdir -p $(RESULTS); status=0; start=$$(date +%s); \
	$(SUITE_ENV) $(1) LMB_BUILD_ONLY=1 LMB_BUILD_JOBS=$(BUILD_JOBS) $(PYTHON) -m pytest dv/unit dv/top \
	  -n $(BUILD_WORKERS) --dist load --maxschedchunk 1 -p no:cacheprovider -q -rfE \
	  > $(LOGS)/build_pass.log 2>&1 || { \
	  grep -E "^(FAILED|ERROR)" $(LOGS)/build_pass.log; status=1; \
	  echo "$@: a model does not build, log in $(LOGS)/build_pass.log"; }; \
	echo "$@: models built in $$(( $$(date +%s) - start )) s, $$(awk '{cpu += $$3} END {printf "%.0f", cpu}' \
	  $(LOGS)/builds.txt 2>/dev/null) CPU s (longest: $$(sort -k2 -n -r $(LOGS)/builds.txt 2>/dev/null | head -3 | tr '\n' ' '))"; \
	touch $(RESULTS)/built; \
	$(SUITE_ENV) $(1) LMB_RESULTS=$(RESULTS) $(PYTHON) -m pytest dv -n $(TEST_JOBS) --dist load --maxschedchunk 1 \
	  -p no:cacheprovider --durations=0 --junitxml=$(LOGS)/junit.xml; rc=$$?; \
	touch $(RESULTS)/done; $(call save_times,$(LOGS)/times.txt); \
	echo "$@: $$(( $$(date +%s) - start )) s in all, $(call cpu_of,$(LOGS)/times.txt) CPU s, $$(cat $(RESULTS)/*.txt \
	  2>/dev/null | awk '{cpu += $$3} END {printf "%.0f", cpu}') of them in the test runs"; \
	case $$rc in \
	  0) ;; \
	  5) echo "$@: pytest collected no test"; status=1 ;; \
	  *) echo "$@: pytest exit $$rc"; status=1 ;; \
	esac; \
	exit $$status
endef

test:
	$(call run_suite,)

regress:
	$(call run_suite,LMB_REGRESS=1)

figures:
	@$(take_run_lock) $(PYTHON) scripts/figures.py --logs $(LOGS) --output $(BUILD)/figures.txt

# make coverage merges and checks the data of the last make test or make regress
coverage:
	@$(take_run_lock) $(PYTHON) scripts/coverage.py --data $(COVERAGE_DIR)/data --results $(RESULTS) \
	  --output $(COVERAGE_DIR)

elab:
	@mkdir -p $(WORK)
	@sed 's|@ELAB_IL@|$(WORK)/elab.il|g' syn/elab.ys > $(WORK)/elab.ys
	@$(YOSYS) -q -l $(WORK)/elab.log $(WORK)/elab.ys > /dev/null 2>&1 || { \
	  grep -E -A4 "error:|^ERROR|^Warning|^  connect" $(WORK)/elab.log | head -80; \
	  echo "elab: failed, log in $(WORK)/elab.log"; exit 1; }
	@echo "elab: no latch, loop, undriven or multiply driven net"

# Every model runs once as its file has it, and the link model again with two flits in
# flight in each direction, one reset and no fault (Link protocol model, Runs).
# model-selftest runs copies of the link model with planted faults, each of which
# must fail its own property. It uses one thread, because with two the search order
# varies and a copy can stop at another property first.
LINK_TWO := CHAN=2 RXBUF=2 CREDIT_MOD=4 MAX_FAULTS=0 CHECK_LIVENESS=false
model_env := RUMUR=$(RUMUR) MODEL_CC=$(MODEL_CC) MODEL_THREADS=$(MODEL_THREADS) \
  MODEL_MEMORY=$(MODEL_MEMORY) MODEL_BOUND=$(MODEL_BOUND) MODEL_DIR=$(WORK)/model

model:
	@test -n "$(MODELS)" || { echo "model: no Murphi model under model/"; exit 1; }
	@mkdir -p $(WORK)/model
	@status=0; \
	for source in $(MODELS); do \
	  $(model_env) MODEL_TIMEOUT=$(MODEL_TIMEOUT) scripts/model_run.sh $$(basename $$source .m) \
	    $$source pass || status=1; \
	done; \
	$(model_env) MODEL_TIMEOUT=$(MODEL_TWO_TIMEOUT) scripts/model_run.sh link_two model/link.m pass \
	  $(LINK_TWO) || status=1; \
	exit $$status

model-selftest:
	@mkdir -p $(WORK)/model
	@$(model_env) MODEL_THREADS=1 MODEL_TIMEOUT=$(MODEL_TIMEOUT) $(PYTHON) \
	  scripts/model_plants.py model/link.m

# MUTANT_JOBS copies are simulated at once, beside the eqy proofs, and MUTANT_JOBS_AFTER
# once the make test beside them has ended
MUTANT_JOBS ?= $(shell echo $$(( $(NPROC) * 3 / 8 > 2 ? $(NPROC) * 3 / 8 : 2 )))
MUTANT_JOBS_AFTER ?= $(shell echo $$(( $(NPROC) / 2 > 2 ? $(NPROC) / 2 : 2 )))

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS)

# MUTANT_BASELINE names the outcome folder of a make test that runs at the same time
mutants-ci:
	$(PYTHON) scripts/mutants.py run --ci --jobs $(MUTANT_JOBS) --proofs 3 \
	  $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE) --jobs-after $(MUTANT_JOBS_AFTER))

format:
	$(VERIBLE_FORMAT) --inplace $(SV_FILES)

format-check:
	$(VERIBLE_FORMAT) --verify --inplace $(SV_FILES)

clean:
	@$(take_run_lock) rm -rf $(BUILD)
	find . -name __pycache__ -type d -prune -exec rm -rf {} +

# Synthesis, static timing and layout with the OpenROAD flow scripts. Each
# target works on a copy of rtl/ and syn/ taken when it starts, and the flow reads
# its configuration from that copy too. SYNTH_TOPS lists
# the tops for make synth (lmb_top, or units such as lmb_phyif one after the
# other), and PNR_TOPS the units and parts that make pnr lays out one after the other.
FLOW_HOME ?= /opt/orfs/flow
SYNTH_TOPS ?= lmb_top
PNR_UNITS := lmb_link lmb_pktdec lmb_admit lmb_queues lmb_sched lmb_timing lmb_refresh \
  lmb_wdata lmb_rdret lmb_phyif lmb_cfg

# Parts
# A unit that stays far above 40,000 cells at its layout size is laid out as
# parts, submodules that are layout tops of their own. A part is built from
# the file list of its unit at the sizes of its unit. The event merge of
# lmb_pktdec (60 cells) is in neither of its parts.
PNR_PARTS_lmb_pktdec := lmb_pktdec_wr lmb_pktdec_rd
PNR_PARTS_lmb_rdret := lmb_rdret_mem lmb_rdret_link
PNR_PARTS := $(foreach unit,$(PNR_UNITS),$(PNR_PARTS_$(unit)))
pnr_unit = $(or $(firstword $(foreach unit,$(PNR_UNITS),$(if $(filter $(1),$(PNR_PARTS_$(unit))),$(unit)))),$(1))
pnr_sizes = $(PNR_SIZES_$(call pnr_unit,$(1)))

# By default every unit, and the parts of a unit that has them
PNR_TOPS ?= $(foreach unit,$(PNR_UNITS),$(or $(PNR_PARTS_$(unit)),$(unit)))
ifdef PNR_TOP
$(error PNR_TOP is replaced by PNR_TOPS, a list of units)
endif
# The flow scripts on the source copy named by the argument
orfs = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(1)/syn/config.mk LMB_SRC=$(1)

# Layout sizes
# A unit past about 40,000 cells is laid out at a reduced size. Each define
# sets one size in lmb_pkg, and only make pnr passes them, so the shipped and
# tested build keeps the full sizes.
PNR_SIZES_lmb_queues := LMB_LAYOUT_SUBCHANNELS=1 LMB_LAYOUT_SLOTS=8 LMB_LAYOUT_BANK_GROUPS=2 \
  LMB_LAYOUT_WDATA_BITS=256
PNR_SIZES_lmb_sched := LMB_LAYOUT_SUBCHANNELS=1 LMB_LAYOUT_SLOTS=16 LMB_LAYOUT_BANK_GROUPS=2
PNR_SIZES_lmb_timing := LMB_LAYOUT_SUBCHANNELS=1 LMB_LAYOUT_BANK_GROUPS=2
PNR_SIZES_lmb_admit := LMB_LAYOUT_SLOTS=16 LMB_LAYOUT_BANK_GROUPS=2
PNR_SIZES_lmb_cfg := LMB_LAYOUT_SUBCHANNELS=1 LMB_LAYOUT_SLOTS=16 LMB_LAYOUT_INIT_ENTRIES=8
PNR_SIZES_lmb_rdret := LMB_LAYOUT_SUBCHANNELS=1 LMB_LAYOUT_SLOTS=8 LMB_LAYOUT_CAPTURE_DEPTH=32
PNR_SIZES_lmb_pktdec := LMB_LAYOUT_READ_LANES=2
PNR_SIZES_lmb_phyif := LMB_LAYOUT_SUBCHANNELS=1 LMB_LAYOUT_INIT_ENTRIES=8

# Copy of the sources with one plain file list per top, macros as blackboxes
define lmb_snapshot
	rm -rf $(1) && mkdir -p $(1)/syn
	cp -r rtl $(1)/rtl
	cp syn/config.mk syn/port_clock.tcl syn/macros_bb.v syn/constraints.sdc syn/sta.tcl $(1)/syn/
	date -u '+%Y-%m-%d %H:%M:%S UTC' > $(1)/snapshot.txt
	for list in $(1)/rtl/*.f; do \
	  name=$$(basename $$list .f); \
	  case $$name in sim_models) continue ;; lmb_*) top=$$name ;; *) top=lmb_$$name ;; esac; \
	  { sed -e '/^+incdir+/d' -e '/\/rtl\/sim\//d' -e '/^\s*$$/d' -e 's#$${LMB_ROOT}#$(1)#' $$list; \
	    echo $(1)/syn/macros_bb.v; } | tr '\n' ' ' > $(1)/$$top.files; \
	done
	$(foreach part,$(PNR_PARTS),cp $(1)/$(call pnr_unit,$(part)).files $(1)/$(part).files;)
endef

.PHONY: synth pnr pnr-cells pnr-sta pnr-table

synth:
	$(call lmb_snapshot,$(BUILD)/synth/src)
	@failed=; for top in $(SYNTH_TOPS); do \
	  $(call orfs,$(BUILD)/synth/src) WORK_HOME=$(BUILD)/synth LMB_TOP=$$top synth && \
	  $(call orfs,$(BUILD)/synth/src) WORK_HOME=$(BUILD)/synth LMB_TOP=$$top \
	    RUN_SCRIPT=$(BUILD)/synth/src/syn/sta.tcl RUN_LOG_NAME_STEM=lmb_sta run || failed="$$failed $$top"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth: failed:$$failed"; exit 1; fi

# A unit that fails does not stop the ones after it
pnr:
	$(call lmb_snapshot,$(BUILD)/pnr/src)
	@failed=; for top in $(PNR_TOPS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$top || failed="$$failed $$top"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

# One unit or part on the copy that make pnr took. A reduced build is linted at
# its sizes first, because the shipped lint sees only the full sizes. pnr_lint
# takes the top and the source copy.
PNR_SRC = $(BUILD)/pnr/src
pnr_list = $(2)/rtl/$(patsubst lmb_%,%,$(call pnr_unit,$(1))).f
pnr_lint = $(if $(call pnr_sizes,$(1)), \
  LMB_ROOT=$(2) $(VERILATOR) --lint-only --quiet-stats -Wall $(addprefix +define+,$(call pnr_sizes,$(1))) \
    --top-module $(1) $(2)/rtl/lint_waivers.vlt -f $(call pnr_list,$(1),$(2)) -f $(2)/rtl/sim_models.f && \
  LMB_ROOT=$(2) $(SLANG) --quiet -Werror --error-limit=0 $(addprefix -D,$(call pnr_sizes,$(1))) \
    --top $(1) -f $(call pnr_list,$(1),$(2)) -f $(2)/rtl/sim_models.f)

pnr-unit-%:
	$(call pnr_lint,$*,$(PNR_SRC))
	$(call orfs,$(PNR_SRC)) WORK_HOME=$(BUILD)/pnr LMB_TOP=$* \
	  VERILOG_DEFINES="$(addprefix -D,$(call pnr_sizes,$*))"
	$(call orfs,$(PNR_SRC)) WORK_HOME=$(BUILD)/pnr LMB_TOP=$* \
	  VERILOG_DEFINES="$(addprefix -D,$(call pnr_sizes,$*))" LMB_STAGE=final \
	  RUN_SCRIPT=$(PNR_SRC)/syn/sta.tcl RUN_LOG_NAME_STEM=lmb_sta run

# Cells of every unit or part in PNR_TOPS at its layout size, from the flow's
# synthesis alone, on a copy of its own. The totals come from the last block of
# synth_stat.txt, the whole top, and must add up to the cell count there.
PNR_CELLS := $(BUILD)/pnr_cells

pnr-cells:
	$(call lmb_snapshot,$(PNR_CELLS)/src)
	@failed=; for top in $(PNR_TOPS); do \
	  $(MAKE) --no-print-directory pnr-cells-unit-$$top || failed="$$failed $$top"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr-cells: failed:$$failed"; exit 1; fi

pnr-cells-unit-%:
	$(call pnr_lint,$*,$(PNR_CELLS)/src)
	rm -rf $(addsuffix /asap7/$*,$(addprefix $(PNR_CELLS)/,results reports logs objects))
	$(GATE_TIME) $(call orfs,$(PNR_CELLS)/src) WORK_HOME=$(PNR_CELLS) LMB_TOP=$* \
	  VERILOG_DEFINES="$(addprefix -D,$(call pnr_sizes,$*))" $(PNR_CELLS)/results/asap7/$*/base/1_2_yosys.v
	@awk '/^=== / { cells = 0; macros = 0; total = "" } \
	  $$3 ~ /_ASAP7_75t_/ { cells += $$1 } $$3 ~ /^fake/ { macros += $$1 } $$3 == "cells" { total = $$1 } \
	  END { if (total == "" || total != cells + macros) exit 1; \
	    printf "$*$(if $(filter $*,$(PNR_PARTS)), (part of $(call pnr_unit,$*))): %d standard cells, %d macros at $(or $(call pnr_sizes,$*),full size)\n", cells, macros }' \
	  $(PNR_CELLS)/reports/asap7/$*/base/synth_stat.txt || \
	  { echo "pnr-cells: no cell count of $* in $(PNR_CELLS)/reports/asap7/$*/base/synth_stat.txt"; exit 1; }

# Timing before placement of every unit or part in PNR_TOPS at its layout size.
# Each top is synthesized as make pnr-cells does, turned into the database that
# the floorplan step reads, and timed by syn/sta.tcl after its electrical
# repair, in minutes and a few hundred MB where a layout takes an hour.
pnr-sta:
	$(call lmb_snapshot,$(PNR_CELLS)/src)
	@failed=; for top in $(PNR_TOPS); do \
	  $(MAKE) --no-print-directory pnr-sta-unit-$$top || failed="$$failed $$top"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr-sta: failed:$$failed"; exit 1; fi

pnr-sta-unit-%: pnr-cells-unit-%
	$(call orfs,$(PNR_CELLS)/src) WORK_HOME=$(PNR_CELLS) LMB_TOP=$* \
	  VERILOG_DEFINES="$(addprefix -D,$(call pnr_sizes,$*))" synth
	$(call orfs,$(PNR_CELLS)/src) WORK_HOME=$(PNR_CELLS) LMB_TOP=$* \
	  VERILOG_DEFINES="$(addprefix -D,$(call pnr_sizes,$*))" \
	  RUN_SCRIPT=$(PNR_CELLS)/src/syn/sta.tcl RUN_LOG_NAME_STEM=lmb_sta run

# Layout results of every unit and part in PNR_TOPS into doc/physical.rst.
# PNR_TABLE_ARGS=--keep keeps the rows of the units that are not given.
pnr-table:
	$(PYTHON) scripts/pnr_table.py --pnr $(BUILD)/pnr --doc doc/physical.rst $(PNR_TABLE_ARGS) \
	  $(foreach part,$(filter $(PNR_PARTS),$(PNR_TOPS)),--part $(part)=$(call pnr_unit,$(part))) $(PNR_TOPS)

# Hold slack of one laid-out unit (HOLD_TOP) at every endpoint, on the estimates
# of global routing and on the extracted parasitics, compared. HOLD_WORK is the
# folder of its make pnr, with the source copy in src, and is only read, but for
# the reports and logs of the two timing runs.
HOLD_TOP ?= lmb_link
HOLD_WORK ?= $(BUILD)/pnr
HOLD_MARGIN ?= 50
HOLD_REPORTS = $(HOLD_WORK)/reports/asap7/$(HOLD_TOP)/base

.PHONY: hold-drift
hold-drift:
	rm -f $(HOLD_REPORTS)/lmb_hold_grt.tsv $(HOLD_REPORTS)/lmb_hold_final.tsv
	for stage in grt final; do \
	  $(call orfs,$(HOLD_WORK)/src) WORK_HOME=$(HOLD_WORK) LMB_TOP=$(HOLD_TOP) LMB_STAGE=$$stage \
	    RUN_SCRIPT=$(CURDIR)/syn/hold_slack.tcl RUN_LOG_NAME_STEM=lmb_hold_$$stage run || exit 1; \
	done
	$(PYTHON) scripts/hold_drift.py --margin $(HOLD_MARGIN) \
	  $(HOLD_REPORTS)/lmb_hold_grt.tsv $(HOLD_REPORTS)/lmb_hold_final.tsv

# Formal proofs of the replay buffer, the commit boundary and the held-data crossing, one
# run per task of every formal/*.sby, FORMAL_JOBS at once. sby keeps one status database
# for the tasks of one file under its prefix, and two of them running at once can spoil
# it, so every task gets a prefix of its own. A failed, undecided or timed-out run fails
# the target. The commit-boundary bmc took 659 s on a loaded machine. FORMAL_CPU bounds
# the CPU seconds of each process of a run, and FORMAL_TIMEOUT its wall time, which is
# only a backstop, because on a machine shared with other work the wall time of a run can
# be several times its CPU time.
SBY ?= sby
FORMAL_CPU ?= 3600
FORMAL_TIMEOUT ?= 14400
FORMAL_JOBS ?= 2
sby_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$$/d;p;}' $(1))
FORMAL_RUNS := $(foreach file,$(wildcard formal/*.sby),$(addprefix $(basename $(notdir $(file))).,$(call sby_tasks,$(file))))

.PHONY: formal

formal:
	@test -n "$(FORMAL_RUNS)" || { echo "formal: no task in formal/*.sby"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) -O $(addprefix formal-run-,$(FORMAL_RUNS))

formal-run-%:
	@name=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	dir=$(BUILD)/formal/$$task/$${name}_$$task; mkdir -p $(BUILD)/formal/$$task; \
	( cd formal && ulimit -t $(FORMAL_CPU) && \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(BUILD)/formal/$$task/$$name $$name.sby $$task ) \
	  > $$dir.log 2>&1; rc=$$?; \
	mode=$$(sed -n 's/^mode[[:space:]]*//p' $$dir/config.sby 2>/dev/null); \
	depth=$$(sed -n 's/^depth[[:space:]]*//p' $$dir/config.sby 2>/dev/null); \
	secs=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$dir.log | tail -1); \
	cpu=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' $$dir.log | tail -1); \
	if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $$dir.log; then \
	  case $$mode in \
	    prove) echo "$$name $$task: PASS, unbounded proof, $${secs} s, $${cpu:-?} CPU s" ;; \
	    bmc) echo "$$name $$task: PASS, bounded proof at depth $$depth, $${secs} s, $${cpu:-?} CPU s" ;; \
	    *) echo "$$name $$task: PASS, every cover reached within depth $$depth, $${secs} s, $${cpu:-?} CPU s" ;; \
	  esac; \
	else \
	  if [ $$rc -eq 124 ]; then echo "$$name $$task: UNDECIDED, stopped after $(FORMAL_TIMEOUT) s"; \
	  elif grep -q -E "CPU time limit|signal 24|SIGXCPU" $$dir.log; then \
	    echo "$$name $$task: UNDECIDED, a process reached $(FORMAL_CPU) CPU s, log in $$dir.log"; \
	  else echo "$$name $$task: FAIL ($$(grep -o 'DONE ([A-Z]*' $$dir.log | tail -1 | cut -c7-)), log in $$dir.log"; \
	    grep -E "failed assertion|counterexample trace|summary:   [A-Za-z0-9_]+\." $$dir.log | \
	      sed 's/^.*summary: */  /'; fi; \
	  exit 1; \
	fi

# Gate-level checks of the synthesized lmb_top, run outside CI like make synth. NETLIST
# names the netlist, by default the one of make synth. make gls runs one top-level test on
# it, and make xcheck resets it from an unknown state in Icarus. Both use the platform's
# cell models, rewritten for Icarus, and the RAM models of rtl/sim. GLS_TOP and GLS_TESTS
# run a unit test on a unit netlist instead. GLS_SIM picks the simulator of make gls,
# Icarus for lmb_top, because Verilator needs about 24 GB for even the reduced netlist, and
# Verilator for a unit.
GATE := $(BUILD)/gate
TOP_NETLIST := $(BUILD)/synth/results/asap7/lmb_top/base/1_2_yosys.v
NETLIST ?= $(TOP_NETLIST)

# Reduced lmb_top for the gate-level checks. The full netlist has been too large for
# either simulator so far, so make synth-gate builds one with fewer write slots, read tags and
# queue entries and a shorter initialization table, none of which the ports or the
# testbench see. make gate-rtl runs the gls test on the RTL at the same sizes.
GATE_SIZES := LMB_LAYOUT_SLOTS=8 LMB_LAYOUT_INIT_ENTRIES=8
GATE_SYNTH := $(BUILD)/gate_synth
GATE_NETLIST := $(GATE_SYNTH)/results/asap7/lmb_top/base/1_2_yosys.v
ASAP7_CELLS ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_FILES := asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v
CELL_MODELS = $(addprefix $(ASAP7_CELLS)/,$(CELL_FILES))
# Icarus compiles the cell models rewritten by dv/gate/lmb_cell_models.py, which cut its
# memory by more than half. They are built from the platform's models in every build
# folder, and dv/gate/lmb_cell_check.py holds them to the platform's.
# GATE_CELLS=platform compiles the platform's models instead, as the checks did before.
ICARUS_CELLS := $(BUILD)/gate_cells
ICARUS_CELLS_DONE := $(ICARUS_CELLS)/done
GATE_CELLS ?= rewritten
ifeq ($(filter rewritten platform,$(GATE_CELLS)),)
$(error GATE_CELLS is rewritten or platform, not $(GATE_CELLS))
endif
GATE_CELL_DIR = $(if $(filter platform,$(GATE_CELLS)),$(ASAP7_CELLS),$(ICARUS_CELLS))
ICARUS_CELL_MODELS = $(addprefix $(GATE_CELL_DIR)/,$(CELL_FILES))
GLS_TOP ?= lmb_top
GLS_TESTS ?= dv/top
GLS_MODULE ?= data
GLS_TESTCASE ?= random_data
GLS_OPT ?= -O1
GLS_SIM ?= $(if $(filter lmb_top,$(GLS_TOP)),icarus,verilator)
IVERILOG ?= iverilog
VVP ?= vvp
GATE_TIMEOUT ?= 3600
GATE_MEMORY_GB ?= 12
GATE_TIME := $(shell [ -x /usr/bin/time ] && echo '/usr/bin/time -f "%e s, %U user and %S system CPU s, %M KB peak"')
# Address-space limit of a gate run, and lmb_gate.py held to its wall time
GATE_LIMIT = ulimit -v $$(( $(GATE_MEMORY_GB) * 1024 * 1024 ))
GATE_PY = $(GATE_TIME) timeout $(GATE_TIMEOUT) $(PYTHON) dv/gate/lmb_gate.py

# Exit status of a gate run, named. The compiler and vvp print an allocation failure in
# several forms, so the log is searched for each of them.
GATE_OUT_OF_MEMORY := bad_alloc|[Oo]ut of memory|Cannot allocate memory|MemoryError
gate_verdict = if [ $$rc -eq 124 ]; then echo "$(1): FAIL, stopped after GATE_TIMEOUT ($(GATE_TIMEOUT) s)"; \
  elif [ $$rc -ne 0 ] && grep -qE '$(GATE_OUT_OF_MEMORY)' $(2); then \
  echo "$(1): FAIL, out of GATE_MEMORY_GB ($(GATE_MEMORY_GB) GB), log in $(2)"; \
  elif [ $$rc -ne 0 ]; then echo "$(1): FAIL (exit $$rc), log in $(2)"; fi; exit $$rc

# The checked models must still be the ones that make gate-cells compared. When one was
# changed since, the mark is removed, so that the next run writes and compares them again.
gate_cells_intact = $(if $(filter platform,$(GATE_CELLS)),true,( cd $(ICARUS_CELLS) && \
  md5sum --check --quiet --status done ) || { rm -f $(ICARUS_CELLS_DONE); \
  echo "$(1): FAIL, the models in $(ICARUS_CELLS) changed after make gate-cells compared them"; exit 1; })

.PHONY: gls gls-compile gls-selftest xcheck xcheck-compile xcheck-selftest synth-gate gate-rtl gate-cells \
  gate-cells-selftest

# A missing netlist stops the gate-level targets. The synthesis of lmb_top takes up to two
# hours and most of the machine's memory, so it is never started from here.
$(NETLIST):
	@echo "gate: FAIL, no netlist $@ (make synth SYNTH_TOPS=lmb_top or make synth-gate writes one)"; exit 1

# Linted at its sizes first, like a reduced layout. Only the Yosys netlist is needed, so
# the flow stops before it builds its database.
synth-gate:
	$(call lmb_snapshot,$(GATE_SYNTH)/src)
	LMB_ROOT=$(GATE_SYNTH)/src $(VERILATOR) --lint-only --quiet-stats -Wall $(addprefix +define+,$(GATE_SIZES)) \
	  --top-module lmb_top $(GATE_SYNTH)/src/rtl/lint_waivers.vlt -f $(GATE_SYNTH)/src/rtl/lmb_top.f \
	  -f $(GATE_SYNTH)/src/rtl/sim_models.f
	LMB_ROOT=$(GATE_SYNTH)/src $(SLANG) --quiet -Werror --error-limit=0 $(addprefix -D,$(GATE_SIZES)) \
	  --top lmb_top -f $(GATE_SYNTH)/src/rtl/lmb_top.f -f $(GATE_SYNTH)/src/rtl/sim_models.f
	$(GATE_TIME) $(call orfs,$(GATE_SYNTH)/src) WORK_HOME=$(GATE_SYNTH) LMB_TOP=lmb_top \
	  VERILOG_DEFINES="$(addprefix -D,$(GATE_SIZES))" $(GATE_NETLIST)
	@echo "synth-gate: $$(grep -c '_ASAP7_75t_R ' $(GATE_NETLIST)) standard cells in $(GATE_NETLIST)"

gate-rtl:
	@mkdir -p $(GATE)
	$(GATE_LIMIT); $(GATE_PY) --rtl $(addprefix --define ,$(GATE_SIZES)) \
	  --cells $(ASAP7_CELLS) --top lmb_top --tests dv/top --module $(GLS_MODULE) --testcase $(GLS_TESTCASE) \
	  --opt=$(GLS_OPT)

# The generator rewrites a model file only when it changes, so that the simulations are
# not compiled again for nothing, and a file of its own marks a run whose models passed
# the comparison with the platform's.
$(ICARUS_CELLS_DONE): dv/gate/lmb_cell_models.py dv/gate/lmb_cell_check.py $(CELL_MODELS) \
  dv/tests/cases/cell_model_seeds.txt
	@rm -f $@
	$(PYTHON) dv/gate/lmb_cell_models.py --cells $(ASAP7_CELLS) --out $(ICARUS_CELLS)
	$(PYTHON) dv/gate/lmb_cell_check.py --cells $(ASAP7_CELLS) --rewritten $(ICARUS_CELLS) \
	  --work $(ICARUS_CELLS)/check
	@cd $(ICARUS_CELLS) && md5sum $(CELL_FILES) > done

$(addprefix $(ICARUS_CELLS)/,$(CELL_FILES)): $(ICARUS_CELLS_DONE) ;

gate-cells: $(ICARUS_CELLS_DONE)

# The comparison must find two faults planted in a copy of the rewritten models
gate-cells-selftest: $(ICARUS_CELLS_DONE)
	$(PYTHON) dv/gate/lmb_cell_check.py --cells $(ASAP7_CELLS) --rewritten $(ICARUS_CELLS) \
	  --work $(ICARUS_CELLS)/selftest --selftest

gls: $(NETLIST) $(ICARUS_CELL_MODELS)
	@mkdir -p $(GATE)
	@$(call gate_cells_intact,gls)
	@set -o pipefail; $(GATE_LIMIT); $(GATE_PY) --netlist $(NETLIST) \
	  --cells $(ASAP7_CELLS) --icarus-cells $(GATE_CELL_DIR) --simulator $(GLS_SIM) --top $(GLS_TOP) \
	  --tests $(GLS_TESTS) --module $(GLS_MODULE) --testcase $(GLS_TESTCASE) --opt=$(GLS_OPT) 2>&1 \
	  | tee $(GATE)/gls_test.log; rc=$$?; $(call gate_verdict,gls,$(GATE)/gls_test.log)

# The Icarus compile alone, which needs about three times the memory of the run
gls-compile: $(NETLIST) $(ICARUS_CELL_MODELS)
	@mkdir -p $(GATE)
	@$(call gate_cells_intact,gls-compile)
	@set -o pipefail; $(GATE_LIMIT); $(GATE_PY) --netlist $(NETLIST) \
	  --cells $(ASAP7_CELLS) --icarus-cells $(GATE_CELL_DIR) --simulator icarus --compile-only --top $(GLS_TOP) \
	  2>&1 | tee $(GATE)/gls_compile.log; rc=$$?; $(call gate_verdict,gls-compile,$(GATE)/gls_compile.log)

# Self-test of make gls, outside CI. In a copy of NETLIST one data bit of the response
# flits of lmb_rdret_packer is tied high, after the ECC check and before the link CRC,
# and make gls must then fail on a response that the reference model does not expect.
# It runs short_data, which takes less than half the time of random_data.
GLS_SELFTEST := $(GATE)/gls_selftest
GLS_SELFTEST_NETLIST := $(GLS_SELFTEST)/lmb_top_tied.v

gls-selftest: $(NETLIST)
	@mkdir -p $(GLS_SELFTEST)
	$(PYTHON) dv/gate/lmb_tie_input.py --netlist $(NETLIST) --out $(GLS_SELFTEST_NETLIST) \
	  --module lmb_rdret_packer --register 'rsp_flit_o[300]' --level 1
	@if $(MAKE) --no-print-directory gls NETLIST=$(GLS_SELFTEST_NETLIST) GATE=$(GLS_SELFTEST) GLS_TESTCASE=short_data \
	  > $(GLS_SELFTEST)/gls.log 2>&1; then \
	  echo "gls-selftest: FAIL, make gls passed with a response data bit tied high, log in $(GLS_SELFTEST)/gls.log"; \
	  exit 1; fi; \
	grep -E "s, .* KB peak" $(GLS_SELFTEST)/gls.log; \
	if grep -q "scoreboard: " $(GLS_SELFTEST)/gls.log; then \
	  echo "gls-selftest: PASS, make gls failed with $$(grep -c 'scoreboard: ' $(GLS_SELFTEST)/gls.log) scoreboard errors, the first:"; \
	  grep -m1 -o "scoreboard: .*" $(GLS_SELFTEST)/gls.log; \
	else echo "gls-selftest: FAIL, make gls failed without a scoreboard error, log in $(GLS_SELFTEST)/gls.log"; \
	  exit 1; fi

# Compile and run are held to GATE_MEMORY_GB of address space, because Icarus needs about
# 5 KB per cell to compile with the rewritten models (12 KB with the platform's) and
# Verilator more, and an unbounded run of the whole design would crowd out every other job
# on the machine. The simulation is compiled once per netlist and form of the cell models,
# and make xcheck-compile compiles it alone, because the compile needs about three times
# the memory of the run.
XCHECK_VVP = $(GATE)/xcheck_$(shell echo $(abspath $(NETLIST)) $(GATE_CELL_DIR) | md5sum | cut -c1-8).vvp

$(XCHECK_VVP): $(NETLIST) dv/gate/tb_xcheck.sv $(ICARUS_CELL_MODELS)
	@mkdir -p $(GATE)
	@$(call gate_cells_intact,xcheck)
	@echo "xcheck: compiling $(NETLIST)"; $(GATE_LIMIT); \
	$(GATE_TIME) timeout $(GATE_TIMEOUT) $(IVERILOG) -g2012 -o $@ -s tb_xcheck \
	  dv/gate/tb_xcheck.sv $(NETLIST) $$(sed 's#$${LMB_ROOT}#$(LMB_ROOT)#' rtl/sim_models.f) $(ICARUS_CELL_MODELS) \
	  > $(GATE)/xcheck_compile.log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ]; then rm -f $@; tail -5 $(GATE)/xcheck_compile.log; \
	  $(call gate_verdict,xcheck compile,$(GATE)/xcheck_compile.log); fi; \
	tail -1 $(GATE)/xcheck_compile.log

xcheck-compile: $(XCHECK_VVP)

xcheck: $(XCHECK_VVP)
	@$(GATE_LIMIT); \
	$(GATE_TIME) timeout $(GATE_TIMEOUT) $(VVP) -n $(XCHECK_VVP) > $(GATE)/xcheck.log 2>&1; rc=$$?; \
	grep -E "^xcheck:|s, [0-9]+ KB peak" $(GATE)/xcheck.log; \
	if [ $$rc -ne 0 ]; then $(call gate_verdict,xcheck,$(GATE)/xcheck.log); fi; \
	if ! grep -q "^xcheck: PASS" $(GATE)/xcheck.log; then \
	  echo "xcheck: FAIL, log in $(GATE)/xcheck.log"; exit 1; fi

# Self-test of make xcheck, outside CI. In a copy of NETLIST the flop behind dram_reset_n_o
# becomes a flop without reset, and make xcheck must then fail and name that output. The
# copy, its simulation and its logs go to $(GATE)/selftest.
XCHECK_SELFTEST := $(GATE)/selftest
XCHECK_SELFTEST_NETLIST := $(XCHECK_SELFTEST)/lmb_top_no_reset.v

xcheck-selftest: $(NETLIST)
	@mkdir -p $(XCHECK_SELFTEST); rm -f $(XCHECK_SELFTEST)/xcheck.log
	$(PYTHON) dv/gate/lmb_drop_reset.py --netlist $(NETLIST) --out $(XCHECK_SELFTEST_NETLIST) \
	  --module lmb_phyif_init --register dram_reset_n_o
	@if $(MAKE) --no-print-directory xcheck NETLIST=$(XCHECK_SELFTEST_NETLIST) GATE=$(XCHECK_SELFTEST); then \
	  echo "xcheck-selftest: FAIL, make xcheck passed without the reset of dram_reset_n_o"; exit 1; fi; \
	if grep -q "^xcheck: FAIL$$" $(XCHECK_SELFTEST)/xcheck.log && \
	  grep -q "^xcheck: .* dram_reset_n_o unknown" $(XCHECK_SELFTEST)/xcheck.log; then \
	  echo "xcheck-selftest: PASS, make xcheck failed and named dram_reset_n_o"; \
	else echo "xcheck-selftest: FAIL, make xcheck did not name dram_reset_n_o, log in $(XCHECK_SELFTEST)/xcheck.log"; \
	  exit 1; fi
