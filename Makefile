SIM ?= verilator
TOP ?= ery_top
TOP_FILES ?= rtl/ery_top.f
SEED ?= 1
TEST_TIMEOUT ?= 1800
LONG_TIMEOUT ?= 14400
JOBS ?= $(shell nproc)
TOP_JOBS ?= $(JOBS)
COVERAGE ?= 1

BUILD := build

# the simulator's runtime library is the same for every bench, so its objects are compiled
# once and kept in a compiler cache shared with the planted-fault copies
OBJCACHE ?= $(shell command -v ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE := $(OBJCACHE)
export CCACHE_DIR := $(CCACHE_DIR)
export CCACHE_BASEDIR := $(CCACHE_BASEDIR)
RESULT_DIR ?= $(BUILD)/results/$(SIM)

SRAM_MODELS := $(shell cat rtl/ery_sram_models.f)
SRAM_MACROS := $(basename $(notdir $(filter rtl/lib/sram/RM_IHPSG13_%,$(SRAM_MODELS))))
SOURCES := $(shell find rtl dv -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.v' -o -name '*.f' -o -name '*.vlt' \))

UNIT_BENCHES := $(patsubst dv/unit/%/tb.f,%,$(sort $(wildcard dv/unit/*/tb.f)))
# benches that only make regress runs, each with its reason in the list
REGRESS_ONLY := $(shell awk 'NF && $$1 !~ /^\#/ { print $$1 }' dv/unit/regress_only.txt 2>/dev/null)
CI_BENCHES := $(filter-out $(REGRESS_ONLY),$(UNIT_BENCHES))
TEST_LISTS := $(sort $(wildcard dv/top/tests*.list))
LONG_LIST := dv/top/long_tests.list
RUN_TIMES := dv/top/run_times.txt
REGRESS_DIR := $(BUILD)/results/$(SIM)-regress

# runs of the lists as "test seed": every line, or only the first seed listed for each test,
# which is the one that CI runs
all_runs = awk 'NF && $$1 !~ /^\#/ { print $$1, $$2 }' $(1)
first_runs = awk 'NF && $$1 !~ /^\#/ && !seen[$$1]++ { print $$1, $$2 }' $(1)

# top-level runs, longest first by the recorded run times, so that the parallel tail is short;
# a run without a recorded time is taken as long
run_order = $(1) | awk 'FILENAME == "$(RUN_TIMES)" { if ($$1 !~ /^\#/) time[$$2 ":" $$3] = $$4; next } \
  { run = $$1 ":" $$2; print (run in time ? time[run] : 99999), run }' $(wildcard $(RUN_TIMES)) - | \
  sort -s -k1,1nr | cut -d' ' -f2
# top-level tests that only make regress runs, each with its reason in the list
TOP_REGRESS_ONLY := $(shell awk 'NF && $$1 !~ /^\#/ { print $$1 }' dv/top/regress_only.txt 2>/dev/null)
TOP_TESTS := $(filter-out $(addsuffix :%,$(TOP_REGRESS_ONLY)), \
  $(shell $(call run_order,$(call first_runs,$(TEST_LISTS)))))
REGRESS_TESTS := $(shell $(call run_order,$(call all_runs,$(TEST_LISTS) $(wildcard $(LONG_LIST)))))
LONG_TESTS := $(shell test -f $(LONG_LIST) && $(call run_order,$(call all_runs,$(LONG_LIST))))
# the paired top-level bench, regression only
PAIR_LIST := dv/pair/tests.list
PAIR_TESTS := $(shell $(call all_runs,$(PAIR_LIST)) | tr ' ' ':')

.PHONY: all lint test regress coverage-ci test-one test-long test-icarus test-icarus-top tally run-times coverage elab model mutants \
  mutants-ci mutants-prove clean
.DEFAULT_GOAL := all
.SECONDARY:

all: lint test elab

include tools/flow.mk

# lint
lint:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt \
	  -f $(TOP_FILES) $(addprefix -v ,$(SRAM_MODELS))
	slang -q --top $(TOP) -f rtl/lint/slang.f -f $(TOP_FILES) \
	  $(addprefix -v ,$(SRAM_MODELS))

# simulator commands: $(1) file list, $(2) top, $(3) build folder, $(4) build jobs or test,
# $(5) seed
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/coverage/coverage.vlt)
# Each generated file is compiled alone, not in groups, so that a planted fault, which
# changes one or two of them, takes every other object from the compiler cache. A unit
# bench runs for seconds but takes minutes to compile, mostly its test program, so its
# model code is compiled at UNIT_OPT_FAST.
# The runtime library is compiled at -O3 for every bench, because at -Os the assertion
# control query that guards each concurrent assertion stays a loop in a call, which took
# a quarter of a top-level run. The top-level bench is compiled at -O1, which compiles in
# about a third less processor time than the simulator's default -Os and runs no slower.
# Verilator passes these flags to its make in place of its own -j, so the compile takes its
# job slots from the calling make and runs one file at a time under a make without -j.
UNIT_OPT_FAST ?= -O0
TOP_OPT_FAST ?= -O1
SIM_BUILD_verilator = verilator --binary --assert --timing -j $(4) --output-groups 0 $(COVERAGE_FLAGS) \
  -MAKEFLAGS "OPT_GLOBAL=-O3 OPT_FAST=$(if $(filter %/sim/top/verilator %/sim/pair/verilator,$(3)),$(TOP_OPT_FAST),$(UNIT_OPT_FAST))" \
  --x-assign unique --x-initial unique -f $(1) --top-module $(2) -Mdir $(3) -o sim
# Verilator draws a fresh start state for seed 0, so its seed is the test seed plus one.
SIM_RUN_verilator = $(3)/sim +test=$(4) +seed=$(5) +verilator+seed+$$(($(5) + 1)) +verilator+rand+reset+2 \
  +verilator+coverage+file+$(3)/$(4).$(5).dat

# Icarus resolves a nested file list from the folder of the list that names it, so the
# lists are flattened first, without the Verilator control files. It cannot run
# concurrent assertions and skips them. The top-level testbench gets the picosecond time
# unit that Verilator uses by default, since its clock and TCK delays are given in ns.
# Icarus 13 takes a wildcard-imported package name in a port expression for an implicit net,
# so a build that reports any implicit net fails.
SIM_BUILD_icarus = { [ "$(2)" != tb_top ] || echo +timescale+1ps/1ps; $(call flatten,$(1)); } \
  > $(3)/files.f && \
  { iverilog -g2012 -gsupported-assertions -Wimplicit -s $(2) -f $(3)/files.f -o $(3)/sim.vvp \
      2> $(3)/iverilog.err; rc=$$?; cat $(3)/iverilog.err; \
    [ $$rc -eq 0 ] && ! grep -q 'implicit definition' $(3)/iverilog.err; }
SIM_RUN_icarus = vvp -n $(3)/sim.vvp +test=$(4) +seed=$(5) $(ICARUS_ARGS)

flatten = awk 'function flat(list, line, word) { \
  while ((getline line < list) > 0) { split(line, word, " "); \
    if (word[1] == "-f" || word[1] == "-F") flat(word[2]); \
    else if (line !~ /^[ \t]*($$|\/\/)/ && word[1] !~ /\.vlt$$/) print line } \
  close(list) } BEGIN { flat(ARGV[1]) }' $(1)

# one bench: build once, then run each of its tests from that build. The objects and
# precompiled headers, most of a bench's disk space, are dropped once the program is linked;
# a rebuild takes them back from the compiler cache.
$(BUILD)/sim/%/$(SIM)/built: $(SOURCES)
	@mkdir -p $(@D)
	@if [ "$*" = top ]; then list=dv/top/tb.f; top=tb_top; \
	  elif [ "$*" = pair ]; then list=dv/pair/tb.f; top=tb_pair; \
	  else list=dv/unit/$*/tb.f; top=tb_$*; fi; \
	start=$$(date +%s); \
	if $(call SIM_BUILD_$(SIM),$$list,$$top,$(@D),$(if $(filter top pair,$*),$(TOP_JOBS),$(JOBS))) > $(@D)/build.log 2>&1; then \
	  rm -f $(@D)/*.o $(@D)/*.a $(@D)/*.gch; \
	  echo $$(($$(date +%s) - start)) > $@; \
	else echo "build of $* failed, see $(@D)/build.log"; rm -f $@; fi

# $(1) bench, $(2) test, $(3) seed, $(4) time-out in seconds
define run_test
	@mkdir -p $(RESULT_DIR)
	@if [ "$(1)" = top ]; then list=dv/top/tb.f; top=tb_top; \
	  elif [ "$(1)" = pair ]; then list=dv/pair/tb.f; top=tb_pair; \
	  else list=dv/unit/$(1)/tb.f; top=tb_$(1); fi; \
	dir=$(BUILD)/sim/$(1)/$(SIM); log=$$dir/$(2).$(3).log; \
	reason=$$(awk -v t=$(2) '$$1 == t { $$1 = ""; sub(/^ /, ""); print }' dv/known_issues.txt 2>/dev/null); \
	start=$$(date +%s); rm -f $$dir/$(2).$(3).dat; \
	if [ ! -f $$dir/built ]; then result=BUILD-FAIL; else \
	  timeout $(4) $(call SIM_RUN_$(SIM),$$list,$$top,$$dir,$(2),$(3)) > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 124 ]; then result=TIMEOUT; \
	  elif [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$log && \
	     ! grep -qE '%Error|Error:|ERROR:|FAIL' $$log; then result=PASS; else result=FAIL; fi; fi; \
	if [ -n "$$reason" ]; then result=KNOWN-$$result; fi; \
	echo "$$result $(2) $(3) $$(($$(date +%s) - start)) $(1)" > $(RESULT_DIR)/$(2).$(3); \
	echo "$$result $(2) (seed $(3), $(SIM))$${reason:+: $$reason}$$( [ $$result = FAIL ] && echo ", log $$log")"
endef

run/unit/%: $(BUILD)/sim/%/$(SIM)/built
	$(call run_test,$*,$*,$(SEED),$(TEST_TIMEOUT))

run_timeout = $(if $(filter $(1),$(LONG_TESTS)),$(LONG_TIMEOUT),$(TEST_TIMEOUT))

run/top/%: $(BUILD)/sim/top/$(SIM)/built
	$(call run_test,top,$(word 1,$(subst :, ,$*)),$(word 2,$(subst :, ,$*)),$(call run_timeout,$*))

run/pair/%: $(BUILD)/sim/pair/$(SIM)/built
	$(call run_test,pair,$(word 1,$(subst :, ,$*)),$(word 2,$(subst :, ,$*)),$(TEST_TIMEOUT))

# a suite of runs into the results folder $(1): the top-level runs $(2), with the further runs
# $(4), and the unit benches $(3) go in two makes that share the job slots, because one make would
# start every build before the first run
define suite
	@rm -rf $(1)
	@$(MAKE) --no-print-directory -k RESULT_DIR=$(1) $(addprefix run/top/,$(2)) $(4) & \
	  $(MAKE) --no-print-directory -k RESULT_DIR=$(1) $(addprefix run/unit/,$(3)) & wait
	@$(MAKE) --no-print-directory RESULT_DIR=$(1) tally
endef

tally = cat $(RESULT_DIR)/* 2>/dev/null | awk ' \
  $$1 == "PASS" { pass++ } $$1 == "FAIL" || $$1 == "BUILD-FAIL" || $$1 == "TIMEOUT" { fail++ } \
  $$1 ~ /^KNOWN/ { known++; if ($$1 == "KNOWN-PASS") fixed++ } \
  END { if (known) printf "known issues: %d run, %d of them passed\n", known, fixed; \
        printf "%d passed, %d failed\n", pass, fail; exit (fail > 0 || pass + known == 0) }'

# the CI set: every unit bench but those of dv/unit/regress_only.txt, and each top-level test but
# those of dv/top/regress_only.txt at its first listed seed
test:
	$(call suite,$(RESULT_DIR),$(TOP_TESTS),$(CI_BENCHES))

# every unit bench and every seed of every list, the long campaign included, outside CI
regress:
	$(call suite,$(REGRESS_DIR),$(REGRESS_TESTS),$(UNIT_BENCHES),$(addprefix run/pair/,$(PAIR_TESTS)))

# line, branch and cover-point coverage of the runs of the last make regress against the
# targets, or of the last make test against the CI set's own thresholds, where the cover points
# of dv/coverage/regress_points.txt are left to the regression
COVERAGE_CI_LINES ?= 90
COVERAGE_CI_BRANCHES ?= 90
define coverage
	@test "$(SIM)" = verilator || { echo "coverage is collected under Verilator only"; exit 1; }
	@ls $(1)/* > /dev/null 2>&1 || { echo "no results in $(1), run make $(2) first"; exit 1; }
	@$(MAKE) --no-print-directory RESULT_DIR=$(1) tally
	@mkdir -p $(BUILD)/coverage
	python3 dv/coverage/report.py --results $(1) --sim-dir $(BUILD)/sim \
	  --exclusions dv/coverage/exclusions.txt --report $(BUILD)/coverage/$(2).txt $(3)
endef

coverage:
	$(call coverage,$(REGRESS_DIR),regress)

coverage-ci:
	$(call coverage,$(RESULT_DIR),test,--line-target $(COVERAGE_CI_LINES) \
	  --branch-target $(COVERAGE_CI_BRANCHES) --regress-points dv/coverage/regress_points.txt)

# run times of the last make test, longest first, for the order of the runs; the processor
# time that the simulator reports at the end of a log is taken where it is there, because
# the wall time of a run depends on what else shared the machine
run-times:
	@ls $(RESULT_DIR)/* > /dev/null 2>&1 || { echo "no results in $(RESULT_DIR), run make test first"; exit 1; }
	@{ echo "# bench test seed seconds, written by make run-times from the last make test"; \
	  cat $(RESULT_DIR)/* | while read -r result test seed seconds bench; do \
	    cpu=$$(grep -o 'cpu [0-9.]* s on' $(BUILD)/sim/$$bench/$(SIM)/$$test.$$seed.log 2>/dev/null | \
	      awk '{ printf "%d", $$2 + 0.5 }'); \
	    echo "$$bench $$test $$seed $${cpu:-$$seconds}"; \
	  done | sort -k4,4nr -k1,1 -k2,2 -k3,3n; } > $(RUN_TIMES)

# a unit bench, or every line of a top-level test (SEED picks one seed)
test-one:
	@test -n "$(T)" || { echo "usage: make test-one T=<test> [SEED=n]"; exit 2; }
	@rm -f $(RESULT_DIR)/$(T).*
	@if [ -f dv/unit/$(T)/tb.f ]; then $(MAKE) --no-print-directory run/unit/$(T); \
	else runs=$$(awk -v t=$(T) -v s="$(if $(filter command line,$(origin SEED)),$(SEED))" \
	  '$$1 == t && (s == "" || $$2 == s) { printf "run/%s/%s:%s ", FILENAME == "$(PAIR_LIST)" ? "pair" : "top", $$1, $$2 }' \
	  $(TEST_LISTS) $(LONG_LIST) $(PAIR_LIST) 2>/dev/null); \
	  [ -n "$$runs" ] || { echo "no test named $(T)"; exit 2; }; \
	  $(MAKE) --no-print-directory $$runs; fi
	@! grep -L '^PASS' $(RESULT_DIR)/$(T).* | grep -q .

# every unit bench and the first top-level tests under Icarus Verilog, outside CI; a top-level
# run is cut after ICARUS_CYCLE_CAP cycles, since Icarus takes over a minute for each cycle of
# 64,000 clocks and every test starts with 17 cycles of start-up; with ICARUS_CYCLE_CAP=0 the
# top-level runs go to their end and time out after ICARUS_TOP_TIMEOUT seconds
ICARUS_TOP_TESTS := resync_full:1 smoke:1 trip_software:0 two_faults:0
ICARUS_CYCLE_CAP ?= 5
ICARUS_TOP_TIMEOUT ?= 14400
icarus_top_timeout = $(if $(filter 0,$(ICARUS_CYCLE_CAP)),$(ICARUS_TOP_TIMEOUT),$(TEST_TIMEOUT))

test-icarus:
	@rm -rf $(BUILD)/results/icarus
	@$(MAKE) --no-print-directory -k SIM=icarus ICARUS_ARGS=+cycle_cap=$(ICARUS_CYCLE_CAP) \
	  TEST_TIMEOUT=$(icarus_top_timeout) $(addprefix run/top/,$(ICARUS_TOP_TESTS)) & \
	  $(MAKE) --no-print-directory -k SIM=icarus $(addprefix run/unit/,$(UNIT_BENCHES)) & wait; \
	  $(MAKE) --no-print-directory SIM=icarus tally

# the top-level tests of test-icarus alone, each run to its end
test-icarus-top:
	@rm -rf $(BUILD)/results/icarus-top
	@$(MAKE) --no-print-directory -k SIM=icarus RESULT_DIR=$(BUILD)/results/icarus-top \
	  ICARUS_ARGS=+cycle_cap=0 TEST_TIMEOUT=$(ICARUS_TOP_TIMEOUT) $(addprefix run/top/,$(ICARUS_TOP_TESTS)); \
	  $(MAKE) --no-print-directory SIM=icarus RESULT_DIR=$(BUILD)/results/icarus-top tally

tally:
	@$(tally)

# long scenarios, outside CI, with results of their own
test-long:
	@rm -rf $(RESULT_DIR)-long
	@$(MAKE) --no-print-directory -k TEST_TIMEOUT=14400 RESULT_DIR=$(RESULT_DIR)-long \
	  $(addprefix run/top/,$(LONG_TESTS)) || true
	@status=0; for t in $(LONG_TESTS); do name=$${t%%:*}; seed=$${t##*:}; \
	  grep -qs '^PASS' $(RESULT_DIR)-long/$$name.$$seed || { echo "$$name seed $$seed did not pass"; status=1; }; \
	  done; exit $$status

# protocol models
model:
	@ls dv/protocol/*.m > /dev/null 2>&1 || { echo "no protocol models in dv/protocol"; exit 1; }
	@mkdir -p $(BUILD)/model
	@for m in dv/protocol/*.m; do name=$$(basename $$m .m); out=$(BUILD)/model/$$name; \
	  echo "model $$name"; \
	  rumur --output $$out.c $$m || exit 1; \
	  cc -O2 -mcx16 -o $$out $$out.c -lpthread || exit 1; \
	  timeout 300 $$out > $$out.log 2>&1; rc=$$?; tail -n 4 $$out.log; \
	  if [ $$rc -ne 0 ]; then echo "model $$name failed with exit code $$rc"; exit 1; fi; done

# planted faults, built with the flags of make test so that they share its cached objects
mutants:
	dv/mutants/run.sh

mutants-ci:
	dv/mutants/run.sh --ci

# equivalence proofs of the planted faults listed in dv/mutants/equivalent.txt, outside CI
mutants-prove:
	dv/mutants/prove.sh $$(awk '{ print $$1 }' dv/mutants/equivalent.txt)

# formal proofs, and the same properties as assertions on the unit benches beside them
.PHONY: formal formal-proofs

formal: formal-sim formal-proofs

formal-proofs:
	dv/formal/run.sh

clean:
	rm -rf $(BUILD)
