SYNTH_BUILD  := $(BUILD)/synth
SYNTH_UNITS  ?= rvm_l1 rvm_xbar rvm_l2_slice rvm_l2_atomic rvm_mem_port rvm_maint rvm_csr rvm_err_log \
                rvm_mss_status
SYNTH_PERIOD := 2778
SYNTH_SCRIPT ?= syn/synth.tcl
ASAP7_LIB    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELLS  := asap7sc7p5t_AO_RVT_SS_nldm_211120 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
                asap7sc7p5t_OA_RVT_SS_nldm_211120 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120
ASAP7_DFF    := asap7sc7p5t_SEQ_RVT_SS_nldm_220123
ASAP7_MACROS := fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 fakeregfile_128x64 \
                fakeregfile_64x64 fakeregfile_32x46

SYNTH_CELL_LIBS  := $(foreach lib,$(ASAP7_CELLS),$(SYNTH_BUILD)/lib/$(lib).lib) $(ASAP7_LIB)/$(ASAP7_DFF).lib
SYNTH_MACRO_LIBS := $(foreach lib,$(ASAP7_MACROS),$(ASAP7_LIB)/$(lib).lib)

.PHONY: synth

# abc reads the liberty files itself and takes no compressed ones
$(SYNTH_BUILD)/lib/%.lib: $(ASAP7_LIB)/%.lib.gz
	@mkdir -p $(@D)
	gunzip -c $< > $@

# one target per unit, so that make -j maps several side by side where memory allows, then one
# summary that fails on a missing figure
synth: $(foreach unit,$(SYNTH_UNITS),synth-$(unit))
	python3 syn/report.py $(SYNTH_BUILD) $(SYNTH_UNITS)

synth-%: $(foreach lib,$(ASAP7_CELLS),$(SYNTH_BUILD)/lib/$(lib).lib)
	@mkdir -p $(SYNTH_BUILD)/$*
	@echo "synth: $*"
	SYNTH_UNIT=$* SYNTH_OUT=$(SYNTH_BUILD)/$* SYNTH_PERIOD=$(SYNTH_PERIOD) \
	SYNTH_CELL_LIBS="$(SYNTH_CELL_LIBS)" SYNTH_DFF_LIB=$(ASAP7_LIB)/$(ASAP7_DFF).lib \
	SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" SYNTH_PARAMS="$(SYNTH_PARAMS)" \
	  yosys -q -l $(SYNTH_BUILD)/$*/yosys.log -c $(SYNTH_SCRIPT) > /dev/null
	@$(MAKE) --no-print-directory synth-timing-$*

# the timing of a unit already mapped, again
synth-timing-%: $(foreach lib,$(ASAP7_CELLS),$(SYNTH_BUILD)/lib/$(lib).lib)
	SYNTH_UNIT=$* SYNTH_OUT=$(SYNTH_BUILD)/$* SYNTH_PERIOD=$(SYNTH_PERIOD) \
	SYNTH_CELL_LIBS="$(SYNTH_CELL_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	  sta -no_init -no_splash -exit syn/timing.tcl > $(SYNTH_BUILD)/$*/sta.log 2>&1
