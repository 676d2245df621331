IHP_REF = $(PDK_ROOT)/ihp-sg13g2/libs.ref
CELL_LIB = $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
CELL_LEFS = $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
CELL_MODELS = $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_udp.v $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v
SRAM_LIBS = $(foreach m,$(SRAM_MACROS),$(IHP_REF)/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib)
SRAM_LEFS = $(foreach m,$(SRAM_MACROS),$(IHP_REF)/sg13g2_sram/lef/$(m).lef)

.PHONY: synth pdk-root

pdk-root:
	@test -n "$(PDK_ROOT)" && test -d "$(IHP_REF)" || { echo "PDK_ROOT does not hold ihp-sg13g2"; exit 1; }

# The macros and the clock gate stay black boxes, the kit's cell models and our
# macro models only declare them. gatesyn lint only warns (SV-276) of a read that can
# pass the end of its array, where simulation gives X and the netlist any value, so
# that warning is found in the log by its text and fails the check.
ELAB_LOG = $(BUILD)/elab/$(TOP).log

elab: pdk-root
	@mkdir -p $(dir $(ELAB_LOG))
	@gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox ery_clk_gate \
	  $(addprefix --blackbox ,$(SRAM_MACROS)) $(addprefix --ours ,$(CELL_MODELS) $(SRAM_MODELS)) \
	  -f $(TOP_FILES) > $(ELAB_LOG) 2>&1; status=$$?; cat $(ELAB_LOG); \
	  if [ $$status -ne 0 ]; then exit $$status; fi; \
	  if grep -q 'can pass the end of' $(ELAB_LOG); then \
	    echo "elab: a read can pass the end of its array ($$(grep -c 'can pass the end of' $(ELAB_LOG)) reads)"; \
	    exit 1; \
	  fi

# macro Liberty files after the cells, since the first one sets the units
synth: pdk-root
	@mkdir -p $(BUILD)/synth
	gatesyn --top $(TOP) --lib $(CELL_LIB) $(addprefix --lib ,$(SRAM_LIBS)) \
	  $(addprefix --lef ,$(CELL_LEFS) $(SRAM_LEFS)) --sdc syn/ery.sdc --same-polarity \
	  --threads $(JOBS) -o $(BUILD)/synth/$(TOP).v -f $(TOP_FILES) \
	  > $(BUILD)/synth/$(TOP).log 2>&1 || { tail -n 20 $(BUILD)/synth/$(TOP).log; exit 1; }
	@tail -n 20 $(BUILD)/synth/$(TOP).log

# Poppy compiles on the first run of a bench and keeps the image in its cache. It reads
# no Verilator control file, so the lists are flattened without them, as for Icarus, and
# the top-level testbench gets the picosecond time unit for its clock and TCK delays in ns.
SIM_BUILD_poppy = { [ "$(2)" != tb_top ] || echo --timescale 1ps/1ps; $(call flatten,$(1)); } \
  > $(3)/files.f && poppy elab -f $(3)/files.f --top $(2)
SIM_RUN_poppy = poppy sim --cache $(3)/cache -f $(3)/files.f --top $(2) --seed $(5) +test=$(4) \
  +seed=$(5)

# Stuck-at coverage of the self-test patterns: each copy of the voter and of the health
# manager is synthesized alone and fault-simulated with kyupy, from a venv of its own.
STUCK_AT_DIR = $(BUILD)/stuck_at
STUCK_AT_PY = $(STUCK_AT_DIR)/venv/bin/python
STUCK_AT_SOURCES_voter = rtl/ery_pkg.sv rtl/ery_voter.sv
STUCK_AT_SOURCES_health = rtl/ery_pkg.sv rtl/ery_health_chan.sv rtl/ery_health.sv
STUCK_AT_COPY_a = 0
STUCK_AT_COPY_b = 1

.PHONY: stuck-at selftest-table

$(STUCK_AT_PY):
	@mkdir -p $(STUCK_AT_DIR)
	python3 -m venv $(STUCK_AT_DIR)/venv
	$(STUCK_AT_DIR)/venv/bin/pip install -q kyupy==0.0.5 numba

# ery_<unit>_<copy>.v
$(STUCK_AT_DIR)/ery_%.v: rtl/ery_pkg.sv rtl/ery_voter.sv rtl/ery_health.sv rtl/ery_health_chan.sv | pdk-root
	@mkdir -p $(STUCK_AT_DIR)
	gatesyn --top ery_$(word 1,$(subst _, ,$*)) --lib $(CELL_LIB) $(addprefix --lef ,$(CELL_LEFS)) \
	  --period 15625 --same-polarity --threads $(JOBS) -G Complement=$(STUCK_AT_COPY_$(word 2,$(subst _, ,$*))) \
	  -o $@ +incdir+rtl $(STUCK_AT_SOURCES_$(word 1,$(subst _, ,$*))) \
	  > $(STUCK_AT_DIR)/ery_$*.log 2>&1 || { tail -n 20 $(STUCK_AT_DIR)/ery_$*.log; exit 1; }

STUCK_AT_NETLISTS = $(foreach u,voter health,$(foreach c,a b,$(STUCK_AT_DIR)/ery_$(u)_$(c).v))
STUCK_AT_RUNS = $(foreach u,voter health,stuck-at-pair-$(u) $(foreach c,a b,stuck-at-$(u)-$(c)))

.PHONY: $(STUCK_AT_RUNS)

# each run is a target of its own, so that make -j runs them side by side
stuck-at: $(STUCK_AT_RUNS)
	@for f in $(foreach u,voter health,$(foreach c,a b,$(STUCK_AT_DIR)/$(u)_$(c).txt)); do cat $$f; done

$(foreach u,voter health,stuck-at-pair-$(u)): stuck-at-pair-%: $(STUCK_AT_PY) $(STUCK_AT_DIR)/ery_%_a.v $(STUCK_AT_DIR)/ery_%_b.v
	$(STUCK_AT_PY) dv/selftest/stuck_at.py --unit $* --netlist $(STUCK_AT_DIR)/ery_$*_a.v \
	  --pair $(STUCK_AT_DIR)/ery_$*_b.v --liberty $(CELL_LIB)

$(foreach u,voter health,$(foreach c,a b,stuck-at-$(u)-$(c))): stuck-at-%: $(STUCK_AT_PY) $(STUCK_AT_NETLISTS)
	$(STUCK_AT_PY) dv/selftest/stuck_at.py --unit $(word 1,$(subst -, ,$*)) \
	  --copy $(word 2,$(subst -, ,$*)) --netlist $(STUCK_AT_DIR)/ery_$(subst -,_,$*).v \
	  --liberty $(CELL_LIB) --jobs $(JOBS) --json $(STUCK_AT_DIR)/$(subst -,_,$*).json \
	  --undetected $(STUCK_AT_DIR)/$(subst -,_,$*).undetected > $(STUCK_AT_DIR)/$(subst -,_,$*).txt

# fault-directed choice of the table rows on copy A of each unit
selftest-table: $(STUCK_AT_PY) $(STUCK_AT_DIR)/ery_voter_a.v $(STUCK_AT_DIR)/ery_health_a.v
	$(STUCK_AT_PY) rtl/gen/selftest_table.py --select $(STUCK_AT_DIR)/ery_voter_a.v \
	  $(STUCK_AT_DIR)/ery_health_a.v --liberty $(CELL_LIB) --jobs $(JOBS)

# Bound formal properties as concurrent assertions in Poppy, on the unit bench of each unit.
# Poppy exits 1 on a failed assertion, and its log still ends with the bench verdict.
FORMAL_SIM_BENCHES = lib_fifo:ery_async_fifo safe_state:ery_safe_state \
  health:ery_health,ery_dup_cmp regfile:ery_regfile_commit,ery_regfile_cfg soe:ery_soe \
  resync:ery_resync peer_link:ery_peer_link pair_smoke:ery_pair_ctrl

.PHONY: formal-sim

FORMAL_SIM_NAMES = $(foreach entry,$(FORMAL_SIM_BENCHES),$(firstword $(subst :, ,$(entry))))

# each bench is a target of its own, so that make -j runs them side by side
formal-sim: $(addprefix formal-sim/,$(FORMAL_SIM_NAMES))
	@failed=0; for bench in $(FORMAL_SIM_NAMES); do \
	  verdict=$(BUILD)/formal-sim/$$bench.verdict; \
	  if [ -s $$verdict ]; then cat $$verdict; else echo "FAIL formal_sim_$$bench: no verdict"; failed=1; fi; \
	  case $$(cat $$verdict 2>/dev/null) in PASS*|KNOWN-*) ;; *) failed=1 ;; esac; \
	done; exit $$failed

formal-sim/%:
	@mkdir -p $(BUILD)/formal-sim
	@bench=$*; units=$$(echo "$(FORMAL_SIM_BENCHES)" | tr ' ' '\n' | awk -F: -v b=$$bench '$$1 == b { print $$2 }' | tr , ' '); \
	  props=$$(for unit in $$units; do printf 'dv/formal/%s_props.sv ' $$unit; done); \
	  log=$(BUILD)/formal-sim/$$bench.log; verdict=$(BUILD)/formal-sim/$$bench.verdict; rm -f $$verdict; \
	  start=$$(date +%s); \
	  timeout $(TEST_TIMEOUT) poppy sim -f dv/unit/$$bench/tb.f $$props --top tb_$$bench \
	    --seed $(SEED) +test=$$bench +seed=$(SEED) > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 124 ]; then result=TIMEOUT; \
	  elif [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$log && ! grep -q 'ERROR' $$log; then result=PASS; \
	  else result=FAIL; fi; \
	  reason=$$(awk -v t=formal_sim_$$bench '$$1 == t { $$1 = ""; sub(/^ /, ""); print }' dv/known_issues.txt); \
	  if [ -n "$$reason" ]; then result=KNOWN-$$result; fi; \
	  { echo "$$result formal_sim_$$bench ($$units, seed $(SEED), $$(($$(date +%s) - start)) s)$${reason:+: $$reason}"; \
	    if [ $$result = FAIL ]; then grep -m 3 'ERROR' $$log; fi; } > $$verdict

# Layout, unit by unit. Each unit is synthesized alone, placed and routed by the stock
# flow from syn/config.mk, and its routed netlist is proved equal to its RTL.
PNR_UNITS ?= dup_cmp sweep safe_state cfg_crc voter image_store chan_rx cycle_seq chan_tx \
  selftest agreed_store health march loopback compare diag_port analog_sel resync out_ctrl \
  proof_track diag_sched regfile soe xcheck peer_link pair_ctrl
PNR_DIR = $(BUILD)/pnr
PNR_THREADS ?= 4
EQ_BUDGET_S ?= 1800
LAYPNR = $(shell command -v laypnr)
CELL_LIB_FAST = $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_THREADS)

.PHONY: pnr pnr-table $(addprefix pnr/,$(PNR_UNITS))

pnr:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr/$$unit || exit 1; done
	$(MAKE) --no-print-directory pnr-table

pnr-table:
	python3 syn/pnr_table.py --units "$(PNR_UNITS)" $(PNR_DIR)

# Source list of a unit. A unit listed in syn/reduced_units.txt reads a copy of the
# package with that constant reduced.
$(PNR_DIR)/%/synth/files.f: $(TOP_FILES) rtl/ery_pkg.sv syn/reduced_units.txt
	@mkdir -p $(@D)
	@set -- $$(awk -v u=$* '$$1 == u { print $$2, $$3, $$4 }' syn/reduced_units.txt); \
	if [ $$# -eq 3 ]; then \
	  sed "s/\(localparam int unsigned $$1 = \)$$2;/\1$$3;/" rtl/ery_pkg.sv > $(@D)/ery_pkg.sv; \
	  grep -q "localparam int unsigned $$1 = $$3;" $(@D)/ery_pkg.sv || { echo "$$1 = $$2 not found in rtl/ery_pkg.sv"; exit 1; }; \
	  sed "s|^rtl/ery_pkg.sv$$|$(@D)/ery_pkg.sv|" $(TOP_FILES) > $@; \
	  echo "ery_$* reduced: $$1 = $$3 of $$2"; \
	else cp $(TOP_FILES) $@; fi

# unit netlist, with the stages that guide the equivalence check
$(PNR_DIR)/%/synth/netlist.v: $(PNR_DIR)/%/synth/files.f $(filter rtl/%,$(SOURCES)) syn/ery.sdc | pdk-root
	@mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/eq/in
	gatesyn --top ery_$* --lib $(CELL_LIB) $(addprefix --lib ,$(SRAM_LIBS)) \
	  $(addprefix --lef ,$(CELL_LEFS) $(SRAM_LEFS)) --sdc syn/ery.sdc --same-polarity \
	  --threads $(PNR_THREADS) --stages $(PNR_DIR)/$*/eq/in/stages -o $@ -f $< \
	  > $(PNR_DIR)/$*/synth/synth.log 2>&1 || { tail -n 20 $(PNR_DIR)/$*/synth/synth.log; exit 1; }
	@grep -E 'FLOW-04[02]' $(PNR_DIR)/$*/synth/synth.log

# routed unit, with the reports of both corners
$(PNR_DIR)/%/done: $(PNR_DIR)/%/synth/netlist.v syn/config.mk syn/pdn.tcl syn/cts_hold.tcl
	cd $(PNR_DIR)/$* && $(ORFS) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* UNIT=ery_$* \
	  UNIT_NETLIST=$(CURDIR)/$< > flow.log 2>&1 || { tail -n 30 flow.log; exit 1; }
	touch $@

# Equivalence of the routed netlist with the RTL after reset: the SRAM macros are compared
# at their pins, and with two clocks the pulse rule is off, so the crossings rest on the SDC.
$(PNR_DIR)/%/eq/passed: $(PNR_DIR)/%/done | $(PNR_DIR)/%/synth/files.f
	@mkdir -p $(PNR_DIR)/$*/eq/in
	gatesyn ref --top ery_$* --lib $(CELL_LIB) $(addprefix --lib ,$(SRAM_LIBS)) \
	  -o $(PNR_DIR)/$*/eq/in/ref.v --findings $(PNR_DIR)/$*/eq/in/findings.txt \
	  -f $(PNR_DIR)/$*/synth/files.f \
	  > $(PNR_DIR)/$*/eq/ref.log 2>&1 || { tail -n 20 $(PNR_DIR)/$*/eq/ref.log; exit 1; }
	cp $(PNR_DIR)/$*/results/ihp-sg13g2/ery_$*/base/6_final.v $(PNR_DIR)/$*/eq/in/net.v
	@clocks=$$(grep -qE 'input +(wire +)?tck_i' $(PNR_DIR)/$*/eq/in/net.v && echo "'clk_i', 'tck_i'" || echo "'clk_i'"); \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'ery_$*'"; \
	  echo "verilog_design2_top: 'ery_$*'"; \
	  echo "liberty_files: [$$(echo $(CELL_LIB) $(SRAM_LIBS) | sed "s/[^ ]*/'&'/g; s/ /, /g")]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$$clocks]"; \
	  case "$$clocks" in *tck*) echo "control_rule: off"; echo "reset: {rst_ni: 0, trst_ni: 0}"; echo "reset_cycles: 4";; \
	    *) echo "reset: {rst_ni: 0}"; echo "reset_cycles: 4";; esac; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_THREADS)"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "report_json: 'report.json'"; } > $(PNR_DIR)/$*/eq/job.yaml
	cd $(PNR_DIR)/$*/eq && eqcheck --config job.yaml > eqcheck.log 2>&1; rc=$$?; \
	  tail -n 5 eqcheck.log; echo "equivalence of ery_$*: exit $$rc"; test $$rc -eq 0
	touch $@

$(addprefix pnr/,$(PNR_UNITS)): pnr/%: $(PNR_DIR)/%/eq/passed

# Gate-level tests of the synthesized block, with the kit's cell models and no timing checks.
# GLS_TESTS start with every register unknown (runs gls_x_<test>). GLS_RANDOM_TESTS start
# every flop of the cell models at a value drawn from the test seed, as silicon does, while
# nets, inputs and macro models stay four-state (runs gls_<test>). The bound checker fails a
# run whose control outputs are still unknown once reset is released. A run named in
# dv/known_issues.txt is reported but does not fail the target.
GLS_TESTS ?= smoke:1 trip_software:0
GLS_RANDOM_TESTS ?= smoke:1 smoke:2 smoke:3 port_power_up:1 port_power_up:2 port_power_up:3
GLS_RUNS = $(addprefix x:,$(GLS_TESTS)) $(addprefix random:,$(GLS_RANDOM_TESTS))
GLS_DIR = $(BUILD)/gls

.PHONY: gls

# The flat netlist keeps only the macro instances of the RTL hierarchy, under escaped
# names. The testbench's references to a macro model are renamed to them, and its cover
# points, which probe RTL signals, are replaced by an empty module. The self-test tests read
# the pattern table, which the netlist flattens, so its RTL is read beside the packages.
gls: | pdk-root
	@test -f $(BUILD)/synth/$(TOP).v || { echo "no netlist in $(BUILD)/synth, run make synth first"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@sed 's/u_dut\.\(u_[A-Za-z0-9_.]*\[[^ ]*\.u_macro\)\.u_model/u_dut.\\\1 .u_model/g' \
	  dv/top/tb_top.sv > $(GLS_DIR)/tb_top.sv
	@{ echo "+incdir+rtl"; echo "+incdir+dv/top"; echo "+define+ERY_GLS"; \
	  grep -E '(pkg|selftest_table)\.sv$$' $(TOP_FILES); \
	  echo $(CELL_MODELS) $(SRAM_MODELS) $(BUILD)/synth/$(TOP).v dv/gls/ery_gls_known.sv | tr ' ' '\n'; \
	  grep -vE '^(-f|\+incdir)|\.vlt$$' dv/top/tb.f | \
	    sed 's|^dv/top/ery_tb_cover\.sv$$|dv/gls/ery_gls_cover.sv|; s|^dv/top/tb_top\.sv$$|$(GLS_DIR)/tb_top.sv|'; \
	} > $(GLS_DIR)/files.f
	@failed=0; for entry in $(GLS_RUNS); do kind=$${entry%%:*}; run=$${entry#*:}; \
	  test=$${run%%:*}; seed=$${run#*:}; \
	  if [ $$kind = random ]; then name=gls_$${test#port_}; initial="-initreg random:$$seed"; \
	  else name=gls_x_$${test#port_}; initial=; fi; \
	  log=$(GLS_DIR)/$$name.$$seed.log; start=$$(date +%s); \
	  timeout $(TEST_TIMEOUT) poppy sim -f $(GLS_DIR)/files.f --top tb_top --seed $$seed -nospecify \
	    $$initial --cache $(GLS_DIR)/cache-$$kind +test=$$test +seed=$$seed > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 124 ]; then result=TIMEOUT; \
	  elif [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$log && ! grep -qE 'ERROR|Error' $$log; then result=PASS; \
	  else result=FAIL; fi; \
	  reason=$$(awk -v t=$$name '$$1 == t { $$1 = ""; sub(/^ /, ""); print }' dv/known_issues.txt); \
	  if [ -n "$$reason" ]; then result=KNOWN-$$result; \
	  elif [ $$result != PASS ]; then failed=1; fi; \
	  echo "$$result $$name ($$test, seed $$seed, $$kind start, $$(($$(date +%s) - start)) s)$${reason:+: $$reason}"; \
	  case $$result in *FAIL|*TIMEOUT) grep -m 3 -E 'ERROR|Error' $$log;; esac; \
	done; exit $$failed
