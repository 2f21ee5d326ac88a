# Aquileia-MBIST

SHELL := /bin/bash

.PHONY: all lint test elab coverage new-rtl-lines model formal mutants synth pnr pnr-all pnr-report gls rate detect ra-figure clean

all: lint test elab

lint:
	bash scripts/lint.sh

test:
	bash dv/run_tests.sh

elab:
	bash scripts/elab.sh

coverage:
	bash scripts/coverage.sh

new-rtl-lines:
	python3 scripts/coverage_report.py --write-new-lines

model:
	bash model/run.sh

formal:
	bash formal/run.sh $(STEPS)

mutants:
	python3 scripts/mutants_run.py $(ROWS)

rate:
	bash dv/top/run_rate.sh

detect:
	bash dv/top/run_detect.sh

ra-figure:
	bash dv/unit/ra/run_figure.sh

synth:
	bash syn/run.sh synth

pnr:
	bash syn/run.sh pnr

pnr-all:
	bash syn/pnr_all.sh

pnr-report:
	python3 syn/pnr_report.py

gls:
	bash dv/gls/run.sh

clean:
	rm -rf build
