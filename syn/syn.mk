# Synthesis and layout targets, included by the top Makefile

.PHONY: synth pnr

synth:
	syn/synth.sh

pnr:
	syn/pnr.sh
