# Floating-point references and range studies

PYTHON ?= python3
MODEL  := ../model
MODEL_BUILD ?= $(abspath ../../build/model)

# Keep BLAS on one thread, because its threads make the many small solves of
# these studies hundreds of times slower on a loaded machine
export OPENBLAS_NUM_THREADS := 1
export OMP_NUM_THREADS := 1
export OYX_MODEL_LIB := $(MODEL_BUILD)/liboyx_model.so

.PHONY: model accuracy ranges corners

model:
	$(MAKE) -C $(MODEL) shared BUILD=$(MODEL_BUILD)

accuracy: model
	$(PYTHON) accuracy.py

ranges: model
	$(PYTHON) ranges.py

corners: model
	$(PYTHON) corners.py
