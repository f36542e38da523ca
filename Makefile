# Kalaupapa-FFTS build and test targets
SHELL := /bin/bash
export TMPDIR := /tmp

.PHONY: ci lint elab test mutants model clean

ci: lint elab test mutants

lint:
	scripts/lint.sh

elab:
	scripts/elab.sh

test:
	scripts/run_tests.sh

mutants:
	python3 scripts/mutants.py run

model:
	python3 dv/model/targets.py

clean:
	rm -rf build
