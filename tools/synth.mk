# synthesis of the 64-port builds with gatesyn

SYNTH_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_MACROS   := fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 fakeram7_64x28 \
                  fakeregfile_128x64
SYNTH_LIBS     := $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                  $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS  ?= $(JOBS)
SYNTH_DIR      ?= $(BUILD_DIR)/synth
SYNTH_SDC      := syn/akm_fabric.sdc

SYNTH_RESULTS  ?= $(BUILDS)

SCHEME_crrd    := 0
SCHEME_cmsd    := 1
SCHEME_crrd_og := 2

# The input and output modules are each built once for their eight places.
# The central modules are flattened into the top, so the wires into them
# are timed as whole paths and their tied index folds into constants.
SYNTH_KEEP     ?= keep=akm_input_module keep=akm_output_module

export SYNTH_LIBS SYNTH_DONT_USE SYNTH_THREADS

# The whole build of one scheme in one run. The status file lets one miss
# not hide the others.
synth-%:
	@mkdir -p $(SYNTH_DIR)/$*
	start=$$(date +%s); TMPDIR=/tmp gatesyn tools/synth.tcl $(SYNTH_DIR)/$* akm_fabric \
	  rtl/builds/akm_$*.f $(SYNTH_SDC) $(SYNTH_KEEP) >$(SYNTH_DIR)/$*/synth.log 2>&1; \
	  echo $$? >$(SYNTH_DIR)/$*/status; echo $$(( $$(date +%s) - start )) >$(SYNTH_DIR)/$*/seconds
	@grep -h "^cells\|^registers" $(SYNTH_DIR)/$*/cells.rpt 2>/dev/null | sed 's/^/$*: /'

# The same units alone, for a quicker look: the IM, CM and OM with the
# fabric constraints on their own ports, and the top with the three as boxes.
SYNTH_SIZE     := Modules=8 Ports=8 Links=8
SYNTH_BOXES    := box=akm_input_module box=akm_central_module box=akm_output_module
SYNTH_UNITS    := om $(foreach build,$(BUILDS),im_$(build) cm_$(build) top_$(build))

define synth_unit
	@mkdir -p $(SYNTH_DIR)/units/$(1)
	start=$$(date +%s); TMPDIR=/tmp gatesyn tools/synth.tcl $(SYNTH_DIR)/units/$(1) $(2) $(3) \
	  $(SYNTH_SDC) $(4) >$(SYNTH_DIR)/units/$(1)/synth.log 2>&1; echo $$? >$(SYNTH_DIR)/units/$(1)/status; \
	  echo $$(( $$(date +%s) - start )) >$(SYNTH_DIR)/units/$(1)/seconds
endef

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))
	@$(MAKE) --no-print-directory synth-summary SYNTH_RESULTS="$(addprefix units/,$(SYNTH_UNITS))"

synth-unit-om:
	$(call synth_unit,om,akm_output_module,rtl/akm_fabric.f,$(SYNTH_SIZE))

synth-unit-im_%:
	$(call synth_unit,im_$*,akm_input_module,rtl/akm_fabric.f,$(SYNTH_SIZE) Scheme=$(SCHEME_$*))

synth-unit-cm_%:
	$(call synth_unit,cm_$*,akm_central_module,rtl/akm_fabric.f,Modules=8 Scheme=$(SCHEME_$*))

# The IM cell buffer alone at its full capacity.
synth-unit-im_buffer:
	$(call synth_unit,im_buffer,akm_cell_buffer,rtl/akm_fabric.f,Writers=8 Readers=8 Queues=64)

synth-unit-top_%:
	$(call synth_unit,top_$*,akm_fabric,rtl/builds/akm_$*.f,$(SYNTH_BOXES))

# The gate is the layout estimate of report_estimate, which counts the buffers
# that layout puts on wide nets. report_checks times those nets unbuffered, and
# its worst slack is printed beside it.
synth-summary:
	@failed=0; for run in $(SYNTH_RESULTS); do \
	  status=$$(cat $(SYNTH_DIR)/$$run/status 2>/dev/null || echo missing); \
	  checks=$$(sed -n 's/^worst slack //p' $(SYNTH_DIR)/$$run/cells.rpt 2>/dev/null); \
	  estimate=$$(grep -o 'slack -\?[0-9.]*' $(SYNTH_DIR)/$$run/estimate.rpt 2>/dev/null \
	    | awk '{print $$2}' | sort -g | head -1); \
	  seconds=$$(cat $(SYNTH_DIR)/$$run/seconds 2>/dev/null); \
	  memory=$$(sed -n 's/^peak memory //p' $(SYNTH_DIR)/$$run/cells.rpt 2>/dev/null); \
	  echo "$$run: status $$status, setup slack $${estimate:-none} ps by the layout estimate," \
	    "$${checks:-none} ps unbuffered, $${seconds:-unknown} s, peak memory $${memory:-unknown}"; \
	  [ "$$status" = 0 ] && [ -n "$$estimate" ] && [ -n "$$checks" ] \
	    && awk "BEGIN { exit !($$estimate >= 0) }" || failed=1; \
	done; exit $$failed
