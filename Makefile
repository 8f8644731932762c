# Isonzo-RDMA checks

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
export TMPDIR := /tmp

# Share compiled Verilator runtime objects between testbench builds
ifneq ($(shell which ccache 2>/dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR := $(CURDIR)/build/ccache
endif

# Test workers, and coverage builds in make test when TEST_COVERAGE=1 (make coverage then only merges)
TEST_JOBS ?= auto
TEST_COVERAGE ?= 0

# Builds for lint and elab, each a file list (in rtl/, else from the top) and its top module
BUILDS := \
	dv/unit/common/lint.f:tb_common_lint \
	dv/unit/common/lint_macros.f:tb_common_lint \
	isz_ctx_store.f:isz_ctx_store \
	syn/isz_ctx_store_c256.f:isz_ctx_store_c256 \
	isz_timer_wheel.f:isz_timer_wheel \
	isz_rue.f:isz_rue \
	isz_transport.f:isz_transport \
	syn/isz_transport_c256.f:isz_transport_c256 \
	syn/isz_timer_wheel_c256.f:isz_timer_wheel_c256 \
	syn/isz_rx_proc_c256.f:isz_rx_proc_c256 \
	syn/isz_txn_c256.f:isz_txn_c256 \
	syn/isz_loss_c256.f:isz_loss_c256 \
	syn/isz_regs_c256.f:isz_regs_c256 \
	syn/isz_desc_pool_c256.f:isz_desc_pool_c256 \
	syn/isz_itt_pool_c256.f:isz_itt_pool_c256 \
	syn/isz_ttt_pool_c256.f:isz_ttt_pool_c256 \
	syn/isz_timer_wheel_order.f:isz_timer_wheel_order

# Resolve each build to a file list, a top module and a log name
FOR_EACH_BUILD = index=0; for build in $(BUILDS); do \
	list=$${build%%:*}; top=$${build\#\#*:}; index=$$((index + 1)); \
	if [ -f rtl/$$list ]; then list=rtl/$$list; fi; \
	log=$$top-$$index;

.PHONY: lint elab test model formal coverage mutants synth pnr

lint:
	@mkdir -p build/lint
	@$(FOR_EACH_BUILD) \
		echo "lint: $$list $$top: verilator"; \
		verilator --lint-only -Wall lint/verilator.vlt $$(ls lint/$$top.vlt 2>/dev/null) -F $$list --top-module $$top \
			> build/lint/$$log.verilator.log 2>&1 || { cat build/lint/$$log.verilator.log; exit 1; }; \
		echo "lint: $$list $$top: slang"; \
		slang -Werror --top $$top -F $$list -q \
			> build/lint/$$log.slang.log 2>&1 || { cat build/lint/$$log.slang.log; exit 1; }; \
	done
	@echo "lint: passed"

elab:
	@mkdir -p build/elab
	@$(FOR_EACH_BUILD) \
		echo "elab: $$list $$top"; \
		yosys -q -l build/elab/$$log.log \
			-p "read_slang --top $$top -F $$list; hierarchy -check -top $$top; script syn/elab.ys" \
			> /dev/null 2>&1 || { grep -iE "error|warning" build/elab/$$log.log; exit 1; }; \
	done
	@echo "elab: passed"

# Known issues are tests marked xfail, counted apart from failures
test:
	@mkdir -p build/test
	@if [ "$(TEST_COVERAGE)" = 1 ]; then $(CLEAR_COVERAGE); echo "test: counting lines and branches"; fi
	@status=0; ISZ_COVERAGE=$(TEST_COVERAGE) python3 -m pytest dv -q -n $(TEST_JOBS) 2>&1 | tee build/test/pytest.log \
		|| status=$$?; \
	if [ "$(TEST_COVERAGE)" = 1 ]; then echo $$status > build/coverage/tests.status; fi; \
	awk -v status=$$status ' \
		/^=*[ ]*[0-9]+ [a-z]+.* in [0-9.]+s/ { summary = $$0 } \
		END { \
			count = split(summary, word, /[ ,=]+/); \
			for (i = 1; i < count; i++) if (word[i] ~ /^[0-9]+$$/) found[word[i + 1]] += word[i]; \
			passed = found["passed"] + found["xpassed"]; \
			failed = found["failed"] + found["error"] + found["errors"] + found["skipped"]; \
			if (summary == "") print "test: pytest reported no counts"; \
			if ((summary == "" || status != 0) && failed == 0) failed = 1; \
			known = found["xfailed"] ? sprintf(", %d known issues", found["xfailed"]) : ""; \
			printf "%d passed, %d failed%s\n", passed, failed, known; \
			exit failed != 0; \
		}' build/test/pytest.log

model:
	@if [ ! -f model/run.sh ]; then echo "model: model/run.sh is missing"; exit 1; fi
	@bash model/run.sh

# Proofs of the common parts, after a lint of their property files as Verilator runs them
FORMAL_TOOLS := sby yosys-smtbmc bitwuzla verilator slang

formal:
	@mkdir -p build/formal
	@for tool in $(FORMAL_TOOLS); do \
		command -v $$tool > /dev/null || { echo "formal: $$tool is not installed"; exit 1; }; \
	done
	@echo "formal: lint of formal/*_props.sv"
	@verilator --lint-only -Wall lint/verilator.vlt -F dv/unit/common/lint.f formal/*_props.sv \
		--top-module tb_common_lint > build/formal/lint.log 2>&1 || { cat build/formal/lint.log; exit 1; }
	@slang -Werror --top tb_common_lint -F dv/unit/common/lint.f formal/*_props.sv -q \
		> build/formal/slang.log 2>&1 || { cat build/formal/slang.log; exit 1; }
	@start=$$SECONDS; failed=0; tasks=0; \
	for file in formal/*.sby; do \
		name=$$(basename $$file .sby); \
		echo "formal: $$name"; \
		(cd formal && sby -f -j 2 --prefix ../build/formal/$$name $$name.sby) \
			> build/formal/$$name.log 2>&1 || failed=$$((failed + 1)); \
		grep -E "DONE \(" build/formal/$$name.log | sed -E 's/^SBY +[0-9:]+ +\[(\.\.\/build\/formal\/)?([^]]*)\] /formal: \2: /' || true; \
		tasks=$$((tasks + $$(grep -cE "DONE \(" build/formal/$$name.log || true))); \
		grep -qE "DONE \(" build/formal/$$name.log || echo "formal: $$name did not run"; \
	done; \
	echo "formal: $$tasks proofs in $$((SECONDS - start)) s, $$failed files failed"; \
	exit $$((failed != 0))

# Line and branch coverage of the unit and top-level tests, in build/coverage/
coverage:
	@if [ "$(TEST_COVERAGE)" = 1 ]; then \
		if [ ! -f build/coverage/tests.status ]; then \
			echo "coverage: no data from make test TEST_COVERAGE=1, so nothing was measured"; exit 1; \
		fi; \
		status=$$(cat build/coverage/tests.status); \
		echo "coverage: data of make test TEST_COVERAGE=1, which ended with status $$status"; \
	else \
		$(CLEAR_COVERAGE); \
		echo "coverage: running every test with coverage builds"; \
		status=0; ISZ_COVERAGE=1 python3 -m pytest dv -q -n $(COVERAGE_JOBS) -p no:cacheprovider \
			> build/coverage/pytest.log 2>&1 || status=$$?; \
		tail -n 1 build/coverage/pytest.log; \
	fi; \
	python3 scripts/coverage.py --tests-status $$status

COVERAGE_JOBS ?= 2

# Drop the data of earlier coverage runs and keep their builds
CLEAR_COVERAGE = mkdir -p build/coverage; rm -f build/coverage/tests.status; \
	find build/coverage -mindepth 2 -type d -name coverage -prune -exec rm -rf {} +

# Synthesis builds, each a top module with its file list in syn/ or rtl/
SYNTH_TOPS ?= isz_transport_c256 isz_transport

synth:
	@failed=0; for top in $(SYNTH_TOPS); do bash syn/synth.sh $$top || failed=$$((failed + 1)); done; \
	echo "synth: $(words $(SYNTH_TOPS)) builds, $$failed failed"; exit $$((failed != 0))

# Layouts of the units at 256 connections, each a top module with its file list in syn/ or rtl/
PNR_TOPS ?= isz_timer_wheel_c256 isz_timer_wheel_order isz_rate_port isz_regs_c256 isz_rue \
	isz_loss_c256 isz_desc_pool_c256 isz_itt_pool_c256 isz_ttt_pool_c256 \
	isz_tx_sched_c256 isz_rx_proc_c256 isz_txn_c256 isz_ctx_store_c256

pnr:
	@failed=0; for top in $(PNR_TOPS); do bash syn/pnr.sh $$top || failed=$$((failed + 1)); done; \
	echo "pnr: $(words $(PNR_TOPS)) layouts, $$failed failed"; exit $$((failed != 0))

# Planted faults of the units listed in dv/mutants/enabled.txt, each run on a copy of rtl/
mutants:
	@python3 scripts/mutants_run.py --enabled dv/mutants/enabled.txt --jobs $(MUTANT_JOBS) --update

MUTANT_JOBS ?= 4
