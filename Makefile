# Mardin-CR build entry points.  `make help` lists the targets.
# All paths are relative to the repository root; build products go to $(BUILD)/.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-print-directory

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
NPROC := $(or $(NPROC),$(shell nproc))
# Wall-clock limits below are set for 8 CPUs. CI runs its steps side by side,
# so on fewer CPUs every limit grows by 8/NPROC (a 2-core run timed out three
# jobs at the 8-core limits while each used less CPU than its limit)
TIME_SCALE := $(shell n=$(NPROC); if [ $$n -ge 8 ]; then echo 1; else echo $$(( (8 + n - 1) / n )); fi)
export MRD_TIME_SCALE := $(TIME_SCALE)
scaled = $(shell echo $$(( $(1) * $(TIME_SCALE) )))
PYTHON ?= python3
BUILD ?= build
RTL_F := rtl/mrd.f
WAIVERS := rtl/lint_waivers.vlt
export TMPDIR := /tmp
# Verilator builds share one compiler cache when ccache is installed
export CCACHE_DIR ?= $(ROOT)/build/ccache

# Files named in rtl/mrd.f and in the .f files it includes with -f (comments dropped)
expand_f = f() { local prev=; for w in $$(sed -e 's|//.*||' "$$1"); do \
  case "$$prev" in -f|-F) f "$$w";; *) case "$$w" in -f|-F) ;; *) echo "$$w";; esac;; esac; prev=$$w; done; }; f $(1)
RTL_FILES := $(shell $(call expand_f,$(RTL_F)))

# ---------------------------------------------------------------- lint / elab
# Unit tops; a top is linted once its file rtl/<dir>/<top>.sv is listed in rtl/mrd.f.
LINT_TOPS ?= mrd_fe mrd_eq mrd_eqad mrd_nco mrd_fest mrd_sbps mrd_spread mrd_unwrap mrd_pilot mrd_ted mrd_ctl mrd_top
LINT_PARALLEL ?= 16 128
# Parameterised leaf blocks, linted and elaborated at fixed sizes: top@NAME=V,NAME=V
LEAF_CONFIGS ?= mrd_ram_1p@WIDTH=40,DEPTH=300 mrd_ram_1p@WIDTH=64,DEPTH=64 \
                mrd_ram_1r1w@WIDTH=92,DEPTH=32 mrd_ram_1r1w@WIDTH=16,DEPTH=100
BUILT_TOPS := $(foreach t,$(LINT_TOPS),$(if $(filter %/$(t).sv,$(RTL_FILES)),$(t)))
SKIPPED_TOPS := $(filter-out $(BUILT_TOPS),$(LINT_TOPS))
SLANG_FLAGS ?= -Werror --error-limit=20
# Elaboration: every unit at 16, and mrd_top at 16 and 128, which covers the units at
# 128.  mrd_eq_mac at 128 is 128 copies of the slot that it holds at 16, and its
# elaboration alone took 640 s and 3.1 GB, so the 128 jobs take it as a black box
# (mrd_top at 128 then takes 229 s and 5 GB on an idle machine).  Lint covers
# mrd_eq_mac at 128.
ELAB_PARALLEL ?= 16
ELAB_TOP_PARALLEL ?= 16 128
ELAB_BLACKBOX_128 ?= mrd_eq_mac
ELAB_TIMEOUT ?= $(call scaled,1500)

LINT_JOBS := $(foreach t,$(BUILT_TOPS),$(foreach p,$(LINT_PARALLEL),$(t)@PARALLEL=$(p))) $(LEAF_CONFIGS)
ELAB_JOBS := $(foreach t,$(BUILT_TOPS),$(foreach p,$(if $(filter mrd_top,$(t)),$(ELAB_TOP_PARALLEL),$(ELAB_PARALLEL)),$(t)@PARALLEL=$(p))) \
  $(LEAF_CONFIGS)

# One job: JOB=top@NAME=V,NAME=V
job_top = $(word 1,$(subst @, ,$(JOB)))
job_params = $(subst $(comma), ,$(word 2,$(subst @, ,$(JOB))))
job_log = $(BUILD)/$(1)/$(subst =,,$(subst $(comma),_,$(subst @,_,$(JOB)))).log
comma := ,
# bmuxmap only speeds up check, whose model of a wide $$bmux (a table lookup) is slow
ELAB_YS = read_slang -U SYNTHESIS --ignore-assertions -f $(RTL_F) --top $(job_top) \
  $(foreach p,$(job_params),-G $(p)) \
  $(if $(filter PARALLEL=128,$(job_params)),$(addprefix --blackboxed-module ,$(ELAB_BLACKBOX_128))); hierarchy -check -top $(job_top); proc; \
  select -list t:$$dlatch t:$$adlatch t:$$sr t:$$dlatchsr; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$sr t:$$dlatchsr; bmuxmap; check -assert

# Runs $(1)-one for every job of $(2), nproc at a time, and reports
define run_jobs
	@mkdir -p $(BUILD)/$(1); rm -f $(BUILD)/$(1)/*.log
	$(if $(SKIPPED_TOPS),@echo "$(1): skipped (not built yet: no <top>.sv in $(RTL_F)): $(SKIPPED_TOPS)")
	@echo "$(1): $(words $(2)) job(s): $(2)"
	@printf '%s\n' $(2) | xargs -r -P $(NPROC) -I{} $(MAKE) -s $(1)-one JOB={} || true
	@fails=$$(grep -l '^# RESULT: FAIL' $(BUILD)/$(1)/*.log 2>/dev/null || true); \
	for f in $$fails; do echo "---- $$f"; grep -E '%(Error|Warning)|error|warning|ERROR|Warning|Found|latch' $$f \
	  | grep -v '^# RESULT' | head -20 || true; done; \
	n=$$(ls $(BUILD)/$(1)/*.log 2>/dev/null | wc -l); nf=$$(echo $$fails | wc -w); \
	if [ "$$n" -ne "$(words $(2))" ] || [ "$$nf" -ne 0 ]; then \
	  echo "$(1): FAILED, $$nf of $(words $(2)) job(s) failed"; exit 1; fi; \
	echo "$(1): clean, $(words $(2)) job(s)"
endef

.PHONY: lint lint-one elab elab-one
lint: ## Verilator -Wall and slang on each built unit top (PARALLEL 16 and 128) and the leaf configs
	$(call run_jobs,lint,$(LINT_JOBS))

lint-one:
	@mkdir -p $(BUILD)/lint; log=$(call job_log,lint); \
	if { verilator --lint-only -Wall $(WAIVERS) -f $(RTL_F) --top-module $(job_top) $(addprefix -G,$(job_params)) \
	     && slang -f $(RTL_F) --top $(job_top) $(foreach p,$(job_params),-G $(p)) $(SLANG_FLAGS); } > $$log 2>&1; \
	then echo "# RESULT: PASS" >> $$log; echo "PASS lint $(JOB)"; \
	else echo "# RESULT: FAIL" >> $$log; echo "FAIL lint $(JOB)  $$log"; fi

elab: ## Yosys read_slang, hierarchy -check, proc; fails on latches and check -assert problems
	$(call run_jobs,elab,$(ELAB_JOBS))

elab-one:
	@mkdir -p $(BUILD)/elab; log=$(call job_log,elab); start=$$(date +%s); \
	timeout $(ELAB_TIMEOUT) yosys -q -l $$log -p '$(ELAB_YS)' > /dev/null 2>&1 && rc=0 || rc=$$?; \
	if [ $$rc -eq 0 ]; then echo "# RESULT: PASS" >> $$log; echo "PASS elab $(JOB) ($$(( $$(date +%s) - start ))s)"; \
	else why=""; [ $$rc -eq 124 ] && why=" (timed out after $(ELAB_TIMEOUT) s)"; \
	  echo "# RESULT: FAIL$$why" >> $$log; echo "FAIL elab $(JOB)$$why  $$log"; fi

# ---------------------------------------------------------------- tables
.PHONY: tables check-tables
tables: ## Regenerate rtl/gen/*.sv
	$(PYTHON) scripts/gen_tables.py

check-tables: ## Fail if rtl/gen/*.sv differ from a fresh generation
	$(PYTHON) scripts/gen_tables.py --check

# ---------------------------------------------------------------- tests
# make test [TEST=name] [FILTER=substring] [COVERAGE=0] [DFTS= LW= SNR= SEED= FORMAT= PARALLEL=] [PLUSARGS="+A=1"]
# Raised from 600 s when top_fest_period_p128, then built at -O0, ran 662 s
# beside other builds.  At -Os that run takes about 70 CPU s
TEST_TIMEOUT ?= 900
TEST_LONG_TIMEOUT ?= 3600
# The top level at 128 took over 1800 s to build at -j 4 on a loaded 8-core machine,
# and a 2-core runner can be slower still
TEST_BUILD_TIMEOUT ?= 3600
# The test builds carry Verilator's line, branch and cover-point counters, and each
# run writes $(BUILD)/tests/coverage/<test>.dat, so that CI takes its coverage from
# the runs that pass or fail.  COVERAGE=0 builds without them.
COVERAGE ?= 1
COVERAGE_MIN ?= 90
coverage_flag = $(if $(filter 1,$(COVERAGE)),--coverage)
.PHONY: test mutants
test: ## Build and run dv/tests/list (TEST=name runs one test)
	@DFTS='$(DFTS)' LW='$(LW)' SNR='$(SNR)' SEED='$(SEED)' FORMAT='$(FORMAT)' PARALLEL='$(PARALLEL)' \
	  $(PYTHON) scripts/run_tests.py --build-dir $(BUILD)/tests --jobs $(NPROC) --timeout $(TEST_TIMEOUT) \
	  --build-timeout $(TEST_BUILD_TIMEOUT) $(coverage_flag) \
	  $(foreach t,$(TEST),--test $(t)) $(if $(FILTER),--filter '$(FILTER)') $(foreach p,$(PLUSARGS),--plusarg '$(p)')

.PHONY: coverage coverage-report
coverage: ## make test, then line and branch coverage of rtl/ and the cover points from its runs
	@st=0; $(MAKE) test COVERAGE=1 || st=1; $(MAKE) coverage-report || st=1; exit $$st

coverage-report: ## Coverage of rtl/ from the counts of the last make test (a step of make ci)
	@$(PYTHON) scripts/coverage.py --dat-dir $(BUILD)/tests/coverage \
	  --waivers dv/tests/coverage_waivers.txt --min $(COVERAGE_MIN)

# Long top-level runs outside CI, from dv/tests/list_long; they reuse the builds of make test.
# Every build here is at -Os, even one that make test takes at -O0 for its short
# runs, because -O0 makes runs several times longer and these runs are long.
LONG_OPT_FAST ?= -Os
.PHONY: test-long
test-long: ## Build and run dv/tests/list_long (top level at every PARALLEL and the settings sweeps)
	@mkdir -p $(BUILD)/tests/obj $(BUILD)/tests-long; ln -sfn ../tests/obj $(BUILD)/tests-long/obj
	@DFTS='$(DFTS)' LW='$(LW)' SNR='$(SNR)' SEED='$(SEED)' FORMAT='$(FORMAT)' PARALLEL='$(PARALLEL)' \
	  $(PYTHON) scripts/run_tests.py --list dv/tests/list_long --build-dir $(BUILD)/tests-long \
	  --jobs $(NPROC) --timeout $(TEST_LONG_TIMEOUT) --build-timeout 7200 --opt-fast=$(LONG_OPT_FAST) $(coverage_flag) \
	  $(foreach t,$(TEST),--test $(t)) $(if $(FILTER),--filter '$(FILTER)') $(foreach p,$(PLUSARGS),--plusarg '$(p)')

MUTANTS_FLAGS ?=
mutants: ## Run the mutants of dv/tests/mutants.tsv (UNIT=dir limits them)
	@env -u DFTS -u LW -u SNR -u SEED -u FORMAT -u PARALLEL $(PYTHON) scripts/mutants.py run \
	  --build-dir $(BUILD)/mutants --jobs $(NPROC) --timeout $(TEST_TIMEOUT) \
	  $(if $(UNIT),--unit $(UNIT)) $(MUTANTS_FLAGS)

# ---------------------------------------------------------------- format
FMT_FILES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)
.PHONY: format format-check
format: ## verible-verilog-format --inplace on rtl/ and dv/
	verible-verilog-format --inplace $(FMT_FILES)

format-check: ## Fail if a file under rtl/ or dv/ would be reformatted
	@verible-verilog-format --verify --inplace $(FMT_FILES) \
	  && echo "format-check: $(words $(FMT_FILES)) file(s) formatted" \
	  || { echo "format-check: FAILED, run make format"; exit 1; }

# ---------------------------------------------------------------- CI
# Runs every step even after a failure; the last line printed is 'N passed, N failed',
# where N counts tests, coverage checks and mutant kills, and every failed step adds
# to the failures.  The tests run in the foreground, and formal, lint, elab and the
# mutants start with them (the mutants at a lower priority) and fill the cores the
# tests leave idle.  The steps together keep every core busy, so CI time follows their total
# CPU time (mostly Verilator builds) rather than any one chain.  The mutants are
# judged against the test results once make test has written them, and the
# coverage is read from the counts of the same test runs.  Each log is printed in
# its place in CI_STEPS, and the summary gives each step's wall and CPU time (user
# and sys of the step's whole process tree, from the shell's times).
CI_STEPS := check-tables format-check test coverage-report formal lint elab mutants
CI_BACKGROUND := formal lint elab mutants
# Only the mutants run at a lower priority: formal, lint and elab take little
# CPU but have wall-clock limits that a starved job can miss beside the tests.
CI_NICE ?= 10
CI_NICE_STEPS := mutants
CI_BASELINE_WAIT ?= 7200
# Children's user and sys seconds from the second line of the times builtin
ci_cpu = awk 'NR == 2 { split($$0, t, /[ ms]+/); printf "%.0f", t[1] * 60 + t[2] + t[3] * 60 + t[4] }'
.PHONY: ci
ci: ## check-tables format-check test coverage-report formal lint elab mutants, then one 'N passed, N failed' line
	@mkdir -p $(BUILD)/ci; rm -f $(BUILD)/ci/*.done $(BUILD)/ci/*.times $(BUILD)/tests/results.json; \
	pass=0; fail=0; cpu=0; summary=""; \
	for step in $(CI_BACKGROUND); do \
	  flags=""; [ $$step = mutants ] && \
	    flags="MUTANTS_FLAGS=--baseline=$(BUILD)/tests/results.json --baseline-wait=$(CI_BASELINE_WAIT)"; \
	  ( start=$$(date +%s); rc=0; \
	    prio=0; [[ " $(CI_NICE_STEPS) " == *" $$step "* ]] && prio=$(CI_NICE); \
	    nice -n $$prio $(MAKE) $$step $${flags:+"$$flags"} > $(BUILD)/ci/$$step.log 2>&1 || rc=$$?; \
	    times > $(BUILD)/ci/$$step.times; \
	    echo "$$rc $$(( $$(date +%s) - start ))" > $(BUILD)/ci/$$step.done ) & \
	done; \
	for step in $(CI_STEPS); do \
	  echo "==== make $$step"; start=$$(date +%s); \
	  if [[ " $(CI_BACKGROUND) " == *" $$step "* ]]; then \
	    while [ ! -f $(BUILD)/ci/$$step.done ]; do sleep 5; done; \
	    cat $(BUILD)/ci/$$step.log; read -r rc secs < $(BUILD)/ci/$$step.done; \
	    if [ "$$rc" -eq 0 ]; then st=ok; else st=FAILED; fi; \
	  else \
	    if ( rc=0; $(MAKE) $$step 2>&1 || rc=$$?; times > $(BUILD)/ci/$$step.times; exit $$rc ) \
	       | tee $(BUILD)/ci/$$step.log; then st=ok; else st=FAILED; fi; \
	    secs=$$(( $$(date +%s) - start )); \
	  fi; \
	  secs_cpu=$$($(ci_cpu) $(BUILD)/ci/$$step.times 2>/dev/null || true); \
	  cpu=$$((cpu + $${secs_cpu:-0})); \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/ci/$$step.log | tail -1 || true); \
	  if [ -n "$$line" ]; then \
	    p=$${line%% passed*}; f=$${line#*passed, }; f=$${f%% failed*}; \
	    pass=$$((pass + p)); fail=$$((fail + f)); \
	    [ $$st = FAILED ] && [ "$$f" -eq 0 ] && fail=$$((fail + 1)); \
	  elif [ $$st = FAILED ]; then fail=$$((fail + 1)); fi; \
	  summary="$$summary$$(printf '%-16s %-7s %5s s %6s CPU s  %s' $$step $$st $$secs "$${secs_cpu:-?}" "$$line")\n"; \
	done; \
	wait; \
	echo "==== summary"; printf "$$summary"; \
	echo "ci: the steps took $$cpu CPU s"; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# ---------------------------------------------------------------- OpenROAD flow (outside CI)
# make synth                          every unit of SYN_UNITS at PARALLEL 128, then the summary
# make synth UNIT=mrd_nco [PARALLEL=16]   one unit in $(BUILD)/syn/<unit>
# make pnr UNIT=mrd_nco PARALLEL=16   the whole flow to PNR_TARGET (default finish)
# SYN_PARAMS overrides the top parameters, e.g. SYN_PARAMS="WIDTH 64 DEPTH 256" UNIT=mrd_ram_1p
# Synthesis keeps the hierarchy and maps each unique module once (syn/dedup.tcl).
# A unit too large to map in one run is run as its glue with a repeated slice
# left out (SYN_SLICES_<unit>), and each slice is run on its own, at
# SYN_SLICE_PARAMS_<slice> or at the parameters given after @ (slice@NAME=V,NAME=V).
# A slice may leave out slices of its own.  The summary counts each slice as
# many times as its glue instantiates it with those parameters, and fails when
# a left-out instance is matched by no slice run (syn/report.py).
#   mrd_fe leaves out its skew and IQ corrections, one run of each at the
#   unit's PARALLEL counted twice (X and Y), because the timing of the whole
#   unit peaked at 6.9 GB.
#   mrd_eq leaves out mrd_eq_mac, run as one slot (PARALLEL 1).
#   mrd_sbps leaves out mrd_sbps_chain, the X and Y engines of one block
#   position, and the chain leaves out its stage rotations (one run per STAGE,
#   1 to SBPS_STAGES_MAX of mrd_pkg), because the whole chain took 2.2 GB
#   and was the first process to be killed in a shared memory group.  The
#   cost slot stays in the chain, so that its registered sums are timed
#   through the stage compare into the window and angle registers.
# make synth UNIT=<unit> runs the unit's slices after it.
FLOW_HOME ?= /opt/orfs/flow
SYN_UNITS ?= mrd_fe mrd_eq mrd_eqad mrd_eqad_phase mrd_nco mrd_fest mrd_cr_cfg mrd_sbps mrd_spread mrd_unwrap mrd_pilot mrd_ted mrd_ctl
SYN_JOBS ?= 2
SBPS_STAGES := $(shell sed -n 's/.*SBPS_STAGES_MAX *= *\([0-9]*\);.*/\1/p' rtl/common/mrd_pkg.sv)
SYN_SLICES_mrd_fe = mrd_fe_skew mrd_fe_iq
SYN_SLICES_mrd_eq = mrd_eq_mac
SYN_SLICES_mrd_sbps = mrd_sbps_chain
SYN_SLICES_mrd_sbps_chain = $(foreach stage,$(shell seq 1 $(SBPS_STAGES)),mrd_sbps_rotate@STAGE=$(stage))
SYN_SLICE_PARAMS_mrd_fe_skew = PARALLEL $(SYN_P)
SYN_SLICE_PARAMS_mrd_fe_iq = PARALLEL $(SYN_P)
SYN_SLICE_PARAMS_mrd_eq_mac = PARALLEL 1
SYN_SLICE_PARAMS_mrd_sbps_chain =
syn_module = $(word 1,$(subst @, ,$(1)))
syn_given = $(subst $(comma), ,$(subst =, ,$(word 2,$(subst @, ,$(1)))))
SYN_SLICES = $(foreach v,$(filter SYN_SLICES_%,$(.VARIABLES)),$(foreach s,$($(v)),$(call syn_module,$(s))))
SYN_RUNS = $(foreach u,$(1),$(u) $(call SYN_RUNS,$(SYN_SLICES_$(call syn_module,$(u)))))
# glue=slice+slice for syn/report.py
SYN_PLAN = $(foreach u,$(call SYN_RUNS,$(1)),$(u)$(if $(SYN_SLICES_$(call syn_module,$(u))),=$(subst $(space),+,$(strip $(SYN_SLICES_$(call syn_module,$(u)))))))
SYN_RUN = $(or $(UNIT),mrd_nco)
SYN_UNIT = $(call syn_module,$(SYN_RUN))
SYN_P = $(or $(PARALLEL),128)
SYN_PARAMS ?= $(if $(findstring @,$(SYN_RUN)),$(call syn_given,$(SYN_RUN)),$(if $(filter $(SYN_UNIT),$(SYN_SLICES)),$(SYN_SLICE_PARAMS_$(SYN_UNIT)),PARALLEL $(SYN_P)))
SYN_BLACKBOXES ?= $(sort $(foreach s,$(SYN_SLICES_$(SYN_UNIT)),$(call syn_module,$(s))))
PNR_TARGET ?= finish
SYN_DIR = $(BUILD)/syn/$(SYN_UNIT)$(if $(findstring @,$(SYN_RUN)),_$(subst $(space),_,$(strip $(SYN_PARAMS))))
FLOW = mkdir -p $(SYN_DIR) && cd $(SYN_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk MRD_ROOT=$(ROOT) MRD_UNIT=$(SYN_UNIT) MRD_PARAMS='$(SYN_PARAMS)' \
  MRD_BLACKBOXES='$(SYN_BLACKBOXES)' WORK_HOME=$(abspath $(SYN_DIR)) NUM_CORES=$(NPROC)
SYN_NICK = $(SYN_UNIT)_$(subst $(space),_,$(strip $(SYN_PARAMS)))
SYN_RESULTS = $(abspath $(SYN_DIR))/results/asap7/$(SYN_NICK)/base
SYN_REPORTS = $(abspath $(SYN_DIR))/reports/asap7/$(SYN_NICK)/base
space := $(subst ,, )
.PHONY: synth synth-one synth-sta synth-summary pnr
synth: ## Hierarchical synthesis and slow-corner timing of SYN_UNITS at 128 (UNIT= runs one)
ifeq ($(UNIT),)
	@st=0; printf '%s\n' $(call SYN_RUNS,$(SYN_UNITS)) | xargs -r -P $(SYN_JOBS) -I{} $(MAKE) -s synth-one UNIT={} NPROC=1 || st=1; \
	$(MAKE) -s synth-summary || st=1; exit $$st
else
	@for run in $(call SYN_RUNS,$(UNIT)); do $(MAKE) -s synth-one UNIT=$$run; done
	@$(MAKE) -s synth-summary SYN_UNITS=$(UNIT)
endif

synth-one:
	@rm -rf $(SYN_DIR); mkdir -p $(SYN_DIR); log=$(abspath $(SYN_DIR))/synth.log; start=$$(date +%s); \
	echo "synth $(SYN_UNIT) ($(or $(SYN_PARAMS),no parameters)$(if $(SYN_BLACKBOXES), without $(SYN_BLACKBOXES)))"; \
	if { $(FLOW) do-yosys-canonicalize do-yosys && cd $(ROOT) && $(MAKE) -s synth-sta; } > $$log 2>&1; \
	then echo "synth $(SYN_UNIT): done in $$(( $$(date +%s) - start )) s"; \
	else echo "synth $(SYN_UNIT): FAILED, see $$log"; exit 1; fi

synth-sta: ## Repeat the timing of UNIT on its synthesized netlist
	@MRD_LIBS="$$($(FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  MRD_NETLIST=$(SYN_RESULTS)/1_2_yosys.v MRD_SDC=$(ROOT)/syn/constraint.sdc MRD_UNIT=$(SYN_UNIT) \
	  MRD_MODULES="$$(tail -n +2 $(SYN_REPORTS)/synth_modules.tsv | cut -f1 | grep -v '^fake')" \
	  MRD_REPORT=$(SYN_REPORTS) /usr/bin/time -f 'sta: %e s, %M KB peak' sta -no_splash -exit $(ROOT)/syn/sta.tcl

synth-summary: ## Table of cells, area and worst slack per unit from $(BUILD)/syn
	@$(PYTHON) syn/report.py --build $(BUILD)/syn $(call SYN_PLAN,$(SYN_UNITS))

pnr: ## OpenROAD flow of UNIT through PNR_TARGET (default finish)
	$(FLOW) $(PNR_TARGET)

# ---------------------------------------------------------------- layout slices at 16 (outside CI)
# make pnr-slices [PNR_UNITS=mrd_fe] [PNR_TARGET=synth]
# Every unit is laid out at 16 on its own, flat.  A unit of up to about
# 40,000 cells goes whole, a larger one as the part that holds its slowest
# paths (module@NAME=V,NAME=V, no @ for a module without parameters).  The
# slices run one after another, each in PNR_SLICES_BUILD/<module>, which
# make pnr-summary PNR_BUILD=$(BUILD)/pnr reads.  A stopped run resumes where
# it stopped, because the flow keeps its finished steps.
# Slices that are no module of the design (mrd_eq_slice) are wrappers in
# syn/slices, read after the RTL.  They register the inputs that the unit
# drives from registers, because a port takes the whole IO budget.
PNR_SLICES_BUILD ?= $(BUILD)/pnr
PNR_SLICE_FILES := $(addprefix $(ROOT)/,$(RTL_FILES)) $(sort $(wildcard $(ROOT)/syn/slices/*.sv))
PNR_UNITS ?= mrd_ctl mrd_ted mrd_fe mrd_eq mrd_eqad mrd_nco mrd_fest mrd_sbps mrd_spread mrd_unwrap mrd_pilot
PNR_SLICES ?= $(foreach unit,$(PNR_UNITS),$(PNR_SLICES_$(unit)))
# whole
PNR_SLICES_mrd_ctl = mrd_ctl@PARALLEL=16
# whole
PNR_SLICES_mrd_ted = mrd_ted@PARALLEL=16
# DC removal holds the slowest path, from the settings port into its output
# register, and one skew filter slot stands for the 32 that fill most of the area
PNR_SLICES_mrd_fe = mrd_fe_dc@PARALLEL=16 mrd_fe_skew_slot
# one complex filter of one output slot (a whole slot is 80,301 cells)
PNR_SLICES_mrd_eq = mrd_eq_slice
# the tap step, with the four capture positions that the unit has at 16
PNR_SLICES_mrd_eqad = mrd_eqad_step@POSITIONS=4
# one slot of the NCO rotation
PNR_SLICES_mrd_nco = mrd_nco_rot
# X butterfly and the power and peak stage, the slowest paths between registers
PNR_SLICES_mrd_fest = mrd_fest_slice
# stage-2 test rotations of twelve lanes of one engine, with their cost sums
# and the stage compare (a whole stage of rotations is 66,623 cells), then the
# decisions and cost sums of one whole stage slot
PNR_SLICES_mrd_sbps = mrd_sbps_rotate_slice@STAGE=2,LANES=12 mrd_sbps_slice
# one fourth-power pipeline of the sample stage, which holds the slowest paths
PNR_SLICES_mrd_spread = mrd_spread_slice
# quadrant chain and section angles of one polarization, estimate ports
# through the block select into the tilt product
PNR_SLICES_mrd_unwrap = mrd_unwrap_slice@PARALLEL=16
# frame search of one polarization, the slowest paths between registers, then
# the format select and slicers in the glue with their inputs registered (the
# slowest paths of all run from the sideband input through the slicer)
PNR_SLICES_mrd_pilot = mrd_pilot_search@PARALLEL=16 mrd_pilot_slice@PARALLEL=16
.PHONY: pnr-slices
pnr-slices: ## Flat OpenROAD flow of every layout slice (PNR_SLICES) through PNR_TARGET, one at a time
	@st=0; mkdir -p $(PNR_SLICES_BUILD); \
	for slice in $(PNR_SLICES); do \
	  module=$${slice%%@*}; params=; \
	  case $$slice in *@*) params=$$(echo $${slice#*@} | tr ',=' '  ');; esac; \
	  log=$(abspath $(PNR_SLICES_BUILD))/$$module.log; start=$$(date +%s); \
	  echo "pnr $$module ($${params:-no parameters}) to $(PNR_TARGET)"; \
	  if $(MAKE) -s pnr UNIT=$$module SYN_PARAMS="$$params" SYN_BLACKBOXES= MRD_HIER=0 \
	       SYN_DIR=$(PNR_SLICES_BUILD)/$$module PNR_TARGET=$(PNR_TARGET) VERILOG_FILES='$(PNR_SLICE_FILES)' > $$log 2>&1; \
	  then echo "pnr $$module: done in $$(( $$(date +%s) - start )) s"; \
	  else echo "pnr $$module: FAILED, see $$log"; st=1; fi; \
	done; exit $$st

# make pnr-summary [UNIT=mrd_ctl] [PNR_BUILD=/other/build/syn]
# Every unit with a layout in PNR_BUILD (or UNIT) is timed again on its routed
# database and SPEF (syn/pnr_sta.tcl), first with the io_clock latency of the
# flow's SDC, which must give the worst setup and hold of the flow's final
# report, then each corner on its own with the latency of its own clock tree.
# PNR_BUILD is only read.
PNR_BUILD ?= $(BUILD)/syn
PNR_SUMMARY = $(BUILD)/pnr-summary
FLOW_PRINT = $(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk MRD_ROOT=$(ROOT) \
  MRD_UNIT=$(SYN_UNIT) WORK_HOME=$(abspath $(PNR_SUMMARY))/flow
.PHONY: pnr-summary pnr-sta
pnr-summary: ## Table of the layouts in PNR_BUILD: cells, area, setup and hold at WC and BC, DRC, unrouted nets
	@units="$(or $(UNIT),$$(cd $(PNR_BUILD) 2>/dev/null && ls -d */logs/asap7/*/base/2_1_floorplan.log 2>/dev/null | cut -d/ -f1 | sort -u || true))"; \
	if [ -z "$$units" ]; then echo "pnr-summary: no layout in $(PNR_BUILD)"; exit 1; fi; \
	mkdir -p $(PNR_SUMMARY); st=0; \
	for unit in $$units; do $(MAKE) -s pnr-sta UNIT=$$unit || st=1; done; \
	$(PYTHON) syn/report.py --pnr $(PNR_BUILD) --sta $(PNR_SUMMARY) $$units || st=1; exit $$st

pnr-sta:
	@base=$$(ls -d $(PNR_BUILD)/$(SYN_UNIT)/results/asap7/*/base 2>/dev/null || true); \
	if [ $$(echo $$base | wc -w) -ne 1 ]; then echo "pnr-sta $(SYN_UNIT): expected one run in $(PNR_BUILD)/$(SYN_UNIT)"; exit 1; fi; \
	if [ ! -f $$base/6_final.odb ] || [ ! -f $$base/6_final.spef ]; then \
	  echo "pnr-sta $(SYN_UNIT): no 6_final.odb and 6_final.spef in $$base"; exit 1; fi; \
	export MRD_WC_LIBS="$$($(FLOW_PRINT) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  MRD_BC_LIBS="$$($(FLOW_PRINT) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  MRD_ODB=$$base/6_final.odb MRD_SDC=$$base/6_final.sdc MRD_SPEF=$$base/6_final.spef \
	  MRD_RC=$(FLOW_HOME)/platforms/asap7/setRC.tcl MRD_OUT=$(PNR_SUMMARY)/$(SYN_UNIT).corners \
	  MRD_PATHS=$(PNR_SUMMARY)/$(SYN_UNIT).paths; \
	rm -f $$MRD_OUT; openroad -no_splash -threads $(NPROC) -exit syn/pnr_sta.tcl > $(PNR_SUMMARY)/$(SYN_UNIT).log 2>&1 \
	  || { echo "pnr-sta $(SYN_UNIT): FAILED, see $(PNR_SUMMARY)/$(SYN_UNIT).log"; exit 1; }

# ---------------------------------------------------------------- netlist tests (outside CI)
# make synth UNIT=mrd_ctl PARALLEL=16, then
# make netlist-x UNIT=mrd_ctl      Icarus: the netlist from X through reset with idle
#                                  inputs; every output of dv/netlist/control_outputs.txt
#                                  must be 0 or 1 in the last reset cycle and 100 after it
# make netlist-test UNIT=mrd_ctl [TEST=ctl_p16]   the unit testbench in Verilator with the
#                                  netlist and the ASAP7 cell models in place of the RTL
# make netlist-test ... NET_MODE=compare   the RTL drives the testbench and the netlist
#                                  runs beside it on the same inputs; a control output
#                                  that differs out of reset fails, data are reported
# make netlist-read UNIT=mrd_sbps    netlist-test on the RTL as slang reads it for synthesis
#                                  (Yosys proc, flattened, not mapped): a construct that
#                                  synthesis reads differently from Verilator fails here too
# Both take the netlist at PARALLEL (default 16) from $(BUILD)/syn/<unit>.
# A unit synthesized without its slices gets their netlists from their own
# runs (mrd_eq: one mrd_eq_mac slot, instantiated once per slot; mrd_sbps:
# its chain, and one stage rotation per STAGE).
NET_P = $(or $(PARALLEL),16)
NET_NETLIST = $(abspath $(BUILD))/syn/$(SYN_UNIT)/results/asap7/$(SYN_UNIT)_PARALLEL_$(NET_P)/base/1_2_yosys.v
net_params = $(subst $(space),_,$(strip $(if $(findstring @,$(1)),$(call syn_given,$(1)),$(SYN_SLICE_PARAMS_$(call syn_module,$(1))))))
net_slice = $(abspath $(BUILD))/syn/$(call syn_module,$(1))$(if $(findstring @,$(1)),_$(call net_params,$(1)))/results/asap7/$(call syn_module,$(1))_$(call net_params,$(1))/base/1_2_yosys.v
NET_SLICES = $(foreach s,$(filter-out $(SYN_UNIT),$(call SYN_RUNS,$(SYN_UNIT))),--slice $(s)=$(call net_slice,$(s)))
# Modules that netlist-x replaces by unknown outputs, because Icarus took
# 3.2 GB for the 346,175 cells of mrd_fe.  They carry only data, so the
# control outputs of mrd_eq come from its glue and those of mrd_sbps from
# registers of its glue and chain.
NET_X_STUBS_mrd_eq = mrd_eq_mac
NET_X_STUBS_mrd_sbps = mrd_sbps_rotate mrd_sbps_cost
NET_X_STUBS ?= $(NET_X_STUBS_$(SYN_UNIT))
NET_DIR = $(abspath $(BUILD))/netlist/$(SYN_UNIT)_p$(NET_P)
NET_TIMEOUT ?= 3600
# Many small C++ files: Verilator otherwise groups its output into one file per
# build job, which the compiler cannot take for a large netlist in 3 GB
NET_SPLIT ?= --output-groups 64 --output-split 4000 --output-split-cfuncs 4000
# Without the DFG pass the conversion of mrd_nco held 1.86 GB; with it, it was
# stopped by the 6 GB memory group at 2.04 GB while other jobs ran
NET_VFLAGS ?= -fno-dfg
NET_MODE ?= test
# Units whose flat model does not fit 4 GB in Verilator are converted as
# hierarchical blocks, one per netlist module below the unit
NET_HIER ?= $(if $(filter $(SYN_UNIT),mrd_fe mrd_eq mrd_sbps),1,0)
NET_HIER_FLAGS = $(if $(filter 1,$(NET_HIER)),--hierarchical)
# One job for blocks: the block makefile of Verilator 5.052 has two targets on
# one rule, and with -j 2 it converted the mrd_eq slot twice at the same time
NET_JOBS = $(if $(NET_HIER_FLAGS),1,$(NPROC))
# Cell instances written as the functions of their models, because the
# 80,301-cell slot of mrd_eq did not fit as instances even as a block (the
# chain of mrd_sbps has 81,949 cells of its own)
NET_ASSIGN ?= $(if $(filter $(SYN_UNIT),mrd_eq mrd_sbps),1,0)
# A unit whose netlist does not fit one build is run in parts: NET_RTL=<slice> takes that
# slice from the RTL, NET_ONLY=<slice> takes only that slice from its netlists (mrd_sbps:
# make netlist-test UNIT=mrd_sbps NET_RTL=mrd_sbps_rotate, then NET_ONLY=mrd_sbps_rotate)
NET_RTL ?=
NET_ONLY ?=
NET_PART = $(if $(NET_RTL),/rtl_$(subst $(space),_,$(NET_RTL)))$(if $(NET_ONLY),/only_$(subst $(space),_,$(NET_ONLY)))
NET_OUT = $(NET_DIR)$(if $(filter compare,$(NET_MODE)),/compare)$(NET_PART)
CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
.PHONY: netlist-x netlist-test netlist-read netlist-check
netlist-x: netlist-check ## Icarus: UNIT's synthesized netlist leaves reset from X with every control output known
	@$(PYTHON) syn/netlist.py xtb $(NET_NETLIST) $(SYN_UNIT) $(NET_P) $(NET_DIR)/tb_x.v $(NET_SLICES) \
	  $(foreach m,$(NET_X_STUBS),--stub $(m)) || exit 1; \
	if ! iverilog -g2012 -o $(NET_DIR)/x.vvp $(NET_DIR)/tb_x.v $(NET_NETLIST) $(CELL_DIR)/*RVT*.v \
	    $(CELL_DIR)/empty.v > $(NET_DIR)/x_build.log 2>&1; then \
	  echo "FAIL netlist-x $(SYN_UNIT) p$(NET_P): build, see $(NET_DIR)/x_build.log"; exit 1; fi; \
	start=$$(date +%s); rc=0; timeout $(NET_TIMEOUT) vvp -n $(NET_DIR)/x.vvp > $(NET_DIR)/x.log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(NET_DIR)/x.log && ! grep -q '^TEST FAILED' $(NET_DIR)/x.log; then \
	  echo "PASS netlist-x $(SYN_UNIT) p$(NET_P) ($$(( $$(date +%s) - start ))s)"; \
	else echo "FAIL netlist-x $(SYN_UNIT) p$(NET_P) (exit $$rc), see $(NET_DIR)/x.log"; \
	  grep -E '^cycle|TEST' $(NET_DIR)/x.log | head -10; exit 1; fi

netlist-test: netlist-check ## Verilator: UNIT's own testbench on its synthesized netlist (TEST= picks the test)
	@$(PYTHON) syn/netlist.py $(NET_MODE) $(NET_NETLIST) $(SYN_UNIT) $(NET_P) $(CELL_DIR) $(NET_OUT) $(TEST) $(NET_SLICES) \
	  $(if $(NET_HIER_FLAGS),--hier) $(if $(filter 1,$(NET_ASSIGN)),--assign) \
	  $(foreach m,$(NET_RTL),--rtl $(m)) $(foreach m,$(NET_ONLY),--only $(m))
	@VERILATOR_FLAGS="-Wno-fatal -Wno-lint -Wno-style --timescale 1ps/1ps $(NET_SPLIT) $(NET_VFLAGS) $(NET_HIER_FLAGS)" \
	  $(PYTHON) scripts/run_tests.py --list $(NET_OUT)/list --build-dir $(NET_OUT)/tests --jobs $(NET_JOBS) \
	  --timeout $(NET_TIMEOUT) --build-timeout $(TEST_BUILD_TIMEOUT)

# No synthesis needed: the RTL read by slang takes the place of the netlist.
# The RAM macros come from their liberty files as blackboxes, as in synthesis,
# and netlist.py adds their models.  bwmuxmap turns the $bwmux cells that proc
# leaves in mrd_eqad into gates, because write_verilog writes them as instances
# of a module that does not exist.
NET_READ = $(abspath $(BUILD))/netlist/$(SYN_UNIT)_p$(NET_P)_read
NET_MACRO_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib)
netlist-read: ## Verilator: UNIT's unit test on its RTL as slang reads it for synthesis
	@if [ -z "$(UNIT)" ]; then echo "netlist: give UNIT="; exit 1; fi; mkdir -p $(NET_READ); \
	TMPDIR=/tmp yosys -m slang -q -l $(NET_READ)/yosys.log -p "read_liberty -lib $(NET_MACRO_LIBS); \
	  read_slang -D SYNTHESIS --compat=vcs \
	  --ignore-assertions --top $(SYN_UNIT) -G PARALLEL=$(NET_P) $(addprefix $(ROOT)/,$(RTL_FILES)); \
	  setattr -unset init; hierarchy -top $(SYN_UNIT); proc; bwmuxmap; flatten; opt_clean; \
	  write_verilog -noattr $(NET_READ)/$(SYN_UNIT).v" > /dev/null \
	  || { echo "FAIL netlist-read $(SYN_UNIT): Yosys, see $(NET_READ)/yosys.log"; exit 1; }
	@$(MAKE) -s netlist-test UNIT=$(SYN_UNIT) NET_NETLIST=$(NET_READ)/$(SYN_UNIT).v NET_DIR=$(NET_READ) \
	  NET_SLICES= NET_HIER=0 NET_ASSIGN=0

netlist-check:
	@if [ -z "$(UNIT)" ]; then echo "netlist: give UNIT="; exit 1; fi; \
	if [ ! -f $(NET_NETLIST) ]; then echo "netlist $(SYN_UNIT): no $(NET_NETLIST)," \
	  "run make synth UNIT=$(SYN_UNIT) PARALLEL=$(NET_P) first"; exit 1; fi; mkdir -p $(NET_DIR)

# ---------------------------------------------------------------- formal (also in CI)
# make formal [FORMAL=mrd_ctl_apb]   SymbiYosys proofs of formal/*.sby, one job at a time
# A job is <sby file>[:<task>]; anything but PASS (a counterexample, an unknown,
# a time-out or a missing tool) fails.
FORMAL_JOBS ?= mrd_ctl_apb mrd_ctl_irq mrd_ctl_commit mrd_ctl_seq:progress mrd_ctl_seq:count \
               mrd_ctl_seq:spread_commit mrd_ram_1p:w4_d5 mrd_ram_1p:w4_d8 \
               mrd_ram_1r1w:w4_d6 mrd_ram_1r1w:w4_d8 mrd_ram_macro:ram_1p_w20_d512 \
               mrd_ram_macro:ram_1r1w_w80_d64 mrd_pilot_dec:cut mrd_pilot_dec:full mrd_pilot_dec:cover \
               mrd_fest_cap:size0 mrd_fest_cap:sizes mrd_fest_cap:cover \
               mrd_unwrap_chain:p16 mrd_unwrap_chain:p128_g1 mrd_unwrap_chain:p128_g2 \
               mrd_unwrap_chain:p128_g3 mrd_unwrap_chain:p128_g4 mrd_unwrap_chain:p128_g5 \
               mrd_unwrap_chain:p128_g6 mrd_unwrap_chain:p128_g7 \
               mrd_unwrap_delay:p16 mrd_nco_side:p16 mrd_nco_side:p128 \
               mrd_eqad_step:p128 mrd_eqad_step:p64 mrd_eqad_step:p32 \
               mrd_sbps_grid:p16 mrd_sbps_grid:p32
# The unwrap chain at 128 is proved in seven jobs, one per check group, and
# the proof holds only when all seven pass. mrd_unwrap_chain:p128 checks every
# group in one job and is left out, because it is far slower.
FORMAL_TIMEOUT ?= $(call scaled,3600)
.PHONY: formal
formal: ## SymbiYosys proofs of formal/ (FORMAL=prefix runs the matching jobs)
	@mkdir -p $(BUILD)/formal; pass=0; fail=0; \
	for job in $(if $(FORMAL),$(filter $(FORMAL)%,$(FORMAL_JOBS)),$(FORMAL_JOBS)); do \
	  sby=$${job%%:*}; task=$${job#$$sby}; task=$${task#:}; \
	  dir=$(abspath $(BUILD))/formal/$${job/:/_}; rm -rf $$dir; start=$$(date +%s); \
	  if (cd formal && timeout $(FORMAL_TIMEOUT) sby -f $$sby.sby $$task -d $$dir > /dev/null 2>&1) \
	     && [ "$$(head -c 4 $$dir/status 2>/dev/null)" = PASS ]; then \
	    pass=$$((pass + 1)); echo "PASS formal $$job ($$(( $$(date +%s) - start ))s)"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL formal $$job ($$(( $$(date +%s) - start ))s)  $$dir/logfile.txt"; \
	    grep -h 'failed assertion\|ERROR\|DONE' $$dir/logfile.txt 2>/dev/null | head -5 || true; \
	  fi; \
	done; echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# ---------------------------------------------------------------- misc
.PHONY: help clean
help: ## This list
	@grep -E '^[a-z-]+:.*## ' $(MAKEFILE_LIST) | sed -e 's/:.*## /\t/' | expand -t 16

clean: ## Remove $(BUILD)/
	rm -rf $(BUILD)

# ---------------------------------------------------------------- long runs (outside CI)
# make ber [PARALLEL="16 128"] [SEED=1]   RTL against the floating-point model, 2^20 symbols a point
# make slip [PARALLEL="16 128"] [SEED=1]  2^22 symbols at each offset of SLIP_DFTS, SNR of BER 1e-3
#   partial runs: make slip LONG_PARALLEL=16 SLIP_FORMATS=1 SLIP_DFTS="-6.68e-4 8e-4"
# make slip-fest [PARALLEL="16 128"]       top_fest_slip_* of dv/tests/list_long, the estimator every 100 us
LONG_PARALLEL = $(or $(PARALLEL),16 128)
.PHONY: ber slip slip-fest false-lock
ber: ## SNR gap of the RTL to the floating-point model at BER 1e-3, both formats
	$(PYTHON) dv/ber/ber.py ber --parallel $(LONG_PARALLEL) --seed $(or $(SEED),1) --jobs $(NPROC) \
	  --build-dir $(BUILD)/ber

# Formats 0 (QPSK) and 1 (16QAM); the offsets sweep (0, 1e-3] at both signs
SLIP_FORMATS ?= 0 1
SLIP_DFTS ?= 5e-5 -5e-5 1e-4 -1e-4 2.5e-4 -2.5e-4 5e-4 -5e-4 6.5e-4 -6.5e-4 8e-4 -8e-4 1e-3 -1e-3 6.66e-4 -6.68e-4 -7.15e-4 -8.45e-4
SLIP_SYMBOLS ?= 4194304
# A run of 2^22 symbols took about a minute at 16
SLIP_TIMEOUT ?= 7200
slip: ## Cycle slips over 2^22 symbols at each offset of SLIP_DFTS in both formats, 0.5 MHz linewidth
	$(PYTHON) dv/ber/ber.py slip --parallel $(LONG_PARALLEL) --formats $(SLIP_FORMATS) --offsets="$(SLIP_DFTS)" \
	  --symbols $(SLIP_SYMBOLS) --timeout $(SLIP_TIMEOUT) --seed $(or $(SEED),1) --jobs $(NPROC) \
	  --build-dir $(BUILD)/ber

slip-fest: ## Slips over 2^22 symbols with the estimator at INTERVAL_US = 100 and a drifting offset (dv/tests/list_long)
	@mkdir -p $(BUILD)/tests/obj $(BUILD)/tests-long; ln -sfn ../tests/obj $(BUILD)/tests-long/obj
	@st=0; for p in $(LONG_PARALLEL); do \
	  $(PYTHON) scripts/run_tests.py --list dv/tests/list_long --build-dir $(BUILD)/tests-long \
	    --jobs $(NPROC) --timeout $(TEST_LONG_TIMEOUT) --build-timeout 7200 --opt-fast=$(LONG_OPT_FAST) \
	    --filter top_fest_slip_ --parallel $$p || st=1; \
	done; exit $$st

# make false-lock [PARALLEL="16 128"]      top_seq_false_lock_* of dv/tests/list_long, at 16 unless PARALLEL is given
false-lock: ## False losses of lock and false slips over 2^22 symbols at BER 1e-3 (dv/tests/list_long)
	@mkdir -p $(BUILD)/tests/obj $(BUILD)/tests-long; ln -sfn ../tests/obj $(BUILD)/tests-long/obj
	@st=0; for p in $(or $(PARALLEL),16); do \
	  PARALLEL=$$p $(PYTHON) scripts/run_tests.py --list dv/tests/list_long --build-dir $(BUILD)/tests-long \
	    --jobs $(NPROC) --timeout $(TEST_LONG_TIMEOUT) --build-timeout 7200 --opt-fast=$(LONG_OPT_FAST) \
	    --test top_seq_false_lock_qpsk --test top_seq_false_lock_16qam || st=1; \
	done; exit $$st
