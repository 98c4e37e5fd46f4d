# Floating-point references and range studies

PYTHON ?= python3
MODEL  := ../model

.PHONY: model accuracy ranges corners

model:
	$(MAKE) -C $(MODEL) shared

accuracy: model
	$(PYTHON) accuracy.py

ranges: model
	$(PYTHON) ranges.py

corners: model
	$(PYTHON) corners.py
