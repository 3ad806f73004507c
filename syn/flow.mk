# Synthesis and timing targets of the OpenROAD flow on ASAP7, included by the Makefile. They run
# outside the per-landing CI (make ci). Each prints PASS or FAIL lines; doc/synthesis.rst gives
# the settings and the results.
#   make synth          enclosure-100g synthesized and timed at the slow corner
#                       (build/syn/enclosure)
#   make synth-boot     boot-25g, the same (build/syn/boot)
#   make synth-unit UNIT=omr_txb [SYN_CONFIG=enclosure|boot]
#                       one unit alone with the parameters omr_top gives it in that configuration
# FLOW_HOME names the OpenROAD flow; NUM_CORES (at most 4 are used) its parallel jobs.

SYN_CONFIG ?= enclosure

.PHONY: synth synth-boot synth-unit
synth:
	@syn/synth.sh enclosure

synth-boot:
	@syn/synth.sh boot

synth-unit:
	@if [ -z "$(UNIT)" ]; then echo "FAIL            synth-unit  (UNIT is not set)"; exit 1; fi
	@syn/synth.sh $(SYN_CONFIG) $(UNIT)
