# Unit tests of the reference model

PYTHON ?= python3
HERE := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

.PHONY: test
test:
	cd $(HERE) && PYTHONPATH=$(HERE):$(HERE)/../tests $(PYTHON) -m pytest -q -p no:cacheprovider .
