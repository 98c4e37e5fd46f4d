# Synthesis, layout and gate-level targets, included by the top Makefile

.PHONY: synth pnr pnr-table gl gl-test gl-reset

synth:
	syn/synth.sh

pnr:
	syn/pnr.sh

# Table of the routed units, failing on a unit without a report
pnr-table:
	syn/pnr.sh table

# Gate-level checks of the netlist of make synth
gl: gl-test gl-reset

gl-test:
	$(MAKE) --no-print-directory -C dv/gl test

gl-reset:
	$(MAKE) --no-print-directory -C dv/gl reset
