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
