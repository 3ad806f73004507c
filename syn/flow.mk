# Synthesis and timing with the OpenROAD flow on ASAP7, included by the Makefile; not part of
# make ci. Each step prints one PASS or FAIL line and a failing step stops the target.
#   make synth          enclosure-100g (syn/config_enclosure.mk), in build/syn/enclosure
#   make synth-boot     boot-25g (syn/config_boot.mk), in build/syn/boot
#   make synth-unit UNIT=omr_<unit> [SYN_CONFIG=enclosure|boot]
#                       one unit alone with the parameters omr_top gives it in that
#                       configuration (OMR_UNIT), in build/syn/<config>-<unit>, as the
#                       unit-by-unit layout will take it
#   make synth-timing SYN_CONFIG=enclosure|boot|<config>-<unit>
#                       timing and report again on the netlist of the last run, with the SDC
#                       of the work tree
# Steps: rtl/ and syn/ are copied to build/syn/tree-<config>, so that edits during a run do not
# reach it; the flow's synthesis (make synth of the flow, niced); OpenSTA on the netlist
# (syn/timing.tcl through the flow's make run); syn/report.sh reads the reports and fails on a
# report it cannot parse and on negative setup slack. FLOW_HOME names the flow, NUM_CORES its
# parallel jobs (default 2).

NUM_CORES  ?= 2
SYN_CONFIG ?= enclosure
SYN_DIR     = $(CURDIR)/$(B)/syn
# The flow's own make, without this make's flags and variables. A run name is a configuration,
# or a configuration and a unit joined by '-' (boot-omr_csr).
syn_cfg  = $(firstword $(subst -, ,$(1)))
syn_unit = $(word 2,$(subst -, ,$(1)))
syn_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS nice -n 15 make --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/tree-$(1)/syn/config_$(call syn_cfg,$(1)).mk \
  WORK_HOME=$(SYN_DIR)/$(1) NUM_CORES=$(NUM_CORES) \
  $(if $(call syn_unit,$(1)),OMR_UNIT=$(call syn_unit,$(1)))

.PHONY: synth synth-boot synth-unit synth-timing
synth:
	@$(MAKE) --no-print-directory syn-run SYN_CONFIG=enclosure

synth-unit:
	@if [[ -z "$(UNIT)" ]]; then echo "FAIL            synth-unit  (UNIT is not set)"; exit 1; fi
	@$(MAKE) --no-print-directory syn-run SYN_CONFIG=$(SYN_CONFIG)-$(UNIT)

synth-boot:
	@$(MAKE) --no-print-directory syn-run SYN_CONFIG=boot

.PHONY: syn-run syn-flow syn-timing
syn-run: syn-flow
	@$(MAKE) --no-print-directory synth-timing SYN_CONFIG=$(SYN_CONFIG)

syn-flow:
	@if [[ -z "$(FLOW_HOME)" || ! -f "$(FLOW_HOME)/Makefile" ]]; then \
	  echo "FAIL            synth:$(SYN_CONFIG)  (FLOW_HOME does not name the OpenROAD flow)"; \
	  exit 1; fi
	@rm -rf $(SYN_DIR)/tree-$(SYN_CONFIG) $(SYN_DIR)/$(SYN_CONFIG)
	@mkdir -p $(SYN_DIR)/tree-$(SYN_CONFIG)
	@cp -r rtl syn $(SYN_DIR)/tree-$(SYN_CONFIG)/
	@{ git describe --always --dirty; git status --porcelain rtl syn; } \
	  >$(SYN_DIR)/tree-$(SYN_CONFIG)/SOURCE 2>&1
	@$(CHECK) synth:$(SYN_CONFIG) $(SYN_DIR)/$(SYN_CONFIG).synth.log \
	  $(call syn_flow,$(SYN_CONFIG)) synth

# The timing step reads the SDC of the work tree, copied over the run's copy of it.
synth-timing:
	@if ! ls $(SYN_DIR)/$(SYN_CONFIG)/results/asap7/*/base/1_synth.odb >/dev/null 2>&1; then \
	  echo "FAIL            synth:$(SYN_CONFIG):timing  (no synthesized netlist of this run)"; \
	  exit 1; fi
	@cp syn/omr.sdc syn/timing.tcl $(SYN_DIR)/tree-$(SYN_CONFIG)/syn/
	@cp syn/omr.sdc $(SYN_DIR)/$(SYN_CONFIG)/results/asap7/*/base/1_synth.sdc
	@rm -rf $(SYN_DIR)/$(SYN_CONFIG)/timing && mkdir -p $(SYN_DIR)/$(SYN_CONFIG)/timing
	@OMR_REPORT_DIR=$(SYN_DIR)/$(SYN_CONFIG)/timing $(CHECK) synth:$(SYN_CONFIG):timing \
	  $(SYN_DIR)/$(SYN_CONFIG).timing.log $(call syn_flow,$(SYN_CONFIG)) run \
	  RUN_SCRIPT=$(SYN_DIR)/tree-$(SYN_CONFIG)/syn/timing.tcl RUN_LOG_NAME_STEM=omr_timing
	@syn/report.sh $(SYN_DIR)/$(SYN_CONFIG) $(SYN_CONFIG)
