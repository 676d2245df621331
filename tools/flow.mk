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
# macro models only declare them.
elab: pdk-root
	gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox ery_clk_gate \
	  $(addprefix --blackbox ,$(SRAM_MACROS)) $(addprefix --ours ,$(CELL_MODELS) $(SRAM_MODELS)) \
	  -f $(TOP_FILES)

# macro Liberty files after the cells, since the first one sets the units
synth: pdk-root
	@mkdir -p $(BUILD)/synth
	gatesyn --top $(TOP) --lib $(CELL_LIB) $(addprefix --lib ,$(SRAM_LIBS)) \
	  $(addprefix --lef ,$(CELL_LEFS) $(SRAM_LEFS)) --sdc syn/ery_top.sdc --same-polarity \
	  --threads $(JOBS) -o $(BUILD)/synth/$(TOP).v -f $(TOP_FILES) \
	  > $(BUILD)/synth/$(TOP).log 2>&1 || { tail -n 20 $(BUILD)/synth/$(TOP).log; exit 1; }
	@tail -n 20 $(BUILD)/synth/$(TOP).log

# Poppy compiles on the first run of a bench and keeps the image in its cache.
SIM_BUILD_poppy = poppy elab -f $(1) --top $(2)
SIM_RUN_poppy = poppy sim --cache $(3)/cache -f $(1) --top $(2) --seed $(5) +test=$(4) +seed=$(5)

# Stuck-at coverage of the self-test patterns: copy A of the voter and of the health
# manager is synthesized alone and fault-simulated with kyupy, from a venv of its own.
STUCK_AT_DIR = $(BUILD)/stuck_at
STUCK_AT_PY = $(STUCK_AT_DIR)/venv/bin/python
STUCK_AT_SOURCES_voter = rtl/ery_pkg.sv rtl/ery_voter.sv
STUCK_AT_SOURCES_health = rtl/ery_pkg.sv rtl/ery_health_chan.sv rtl/ery_health.sv

.PHONY: stuck-at

$(STUCK_AT_PY):
	@mkdir -p $(STUCK_AT_DIR)
	python3 -m venv $(STUCK_AT_DIR)/venv
	$(STUCK_AT_DIR)/venv/bin/pip install -q kyupy==0.0.5 numba

$(STUCK_AT_DIR)/ery_%.v: pdk-root rtl/ery_pkg.sv rtl/ery_voter.sv rtl/ery_health.sv rtl/ery_health_chan.sv
	@mkdir -p $(STUCK_AT_DIR)
	gatesyn --top ery_$* --lib $(CELL_LIB) $(addprefix --lef ,$(CELL_LEFS)) --period 15625 \
	  --same-polarity --threads $(JOBS) -G Complement=0 -o $@ +incdir+rtl $(STUCK_AT_SOURCES_$*) \
	  > $(STUCK_AT_DIR)/ery_$*.log 2>&1 || { tail -n 20 $(STUCK_AT_DIR)/ery_$*.log; exit 1; }

stuck-at: $(STUCK_AT_PY) $(STUCK_AT_DIR)/ery_voter.v $(STUCK_AT_DIR)/ery_health.v
	@for unit in voter health; do \
	  $(STUCK_AT_PY) dv/selftest/stuck_at.py --unit $$unit --netlist $(STUCK_AT_DIR)/ery_$$unit.v \
	    --liberty $(CELL_LIB) --jobs $(JOBS) --json $(STUCK_AT_DIR)/$$unit.json \
	    --undetected $(STUCK_AT_DIR)/$$unit.undetected || exit 1; \
	done

# Bound formal properties as concurrent assertions in Poppy, on the unit bench of each unit.
# Poppy exits 1 on a failed assertion, and its log still ends with the bench verdict.
FORMAL_SIM_BENCHES = lib_fifo:ery_async_fifo safe_state:ery_safe_state \
  health:ery_health,ery_dup_cmp regfile:ery_regfile_commit,ery_regfile_cfg soe:ery_soe \
  resync:ery_resync

.PHONY: formal-sim

formal-sim:
	@mkdir -p $(BUILD)/formal-sim
	@failed=0; for entry in $(FORMAL_SIM_BENCHES); do \
	  bench=$${entry%%:*}; units=$$(echo $${entry#*:} | tr , ' '); \
	  props=$$(for unit in $$units; do printf 'dv/formal/%s_props.sv ' $$unit; done); \
	  log=$(BUILD)/formal-sim/$$bench.log; start=$$(date +%s); \
	  timeout $(TEST_TIMEOUT) poppy sim -f dv/unit/$$bench/tb.f $$props --top tb_$$bench \
	    --seed $(SEED) +test=$$bench +seed=$(SEED) > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 124 ]; then result=TIMEOUT; \
	  elif [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$log && ! grep -q 'ERROR' $$log; then result=PASS; \
	  else result=FAIL; fi; \
	  reason=$$(awk -v t=formal_sim_$$bench '$$1 == t { $$1 = ""; sub(/^ /, ""); print }' dv/known_issues.txt); \
	  if [ -n "$$reason" ]; then result=KNOWN-$$result; \
	  elif [ $$result != PASS ]; then failed=1; fi; \
	  echo "$$result formal_sim_$$bench ($$units, seed $(SEED), $$(($$(date +%s) - start)) s)$${reason:+: $$reason}"; \
	  if [ $$result = FAIL ]; then grep -m 3 'ERROR' $$log; fi; \
	done; exit $$failed
