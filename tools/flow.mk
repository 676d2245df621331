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
