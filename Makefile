BUILD ?= build
JOBS ?= 4

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
VERIBLE_FORMAT ?= verible-verilog-format

RTL_F := rtl/brc_afd.f
RTL_SRCS := $(shell sed -n 's|^\(rtl/.*\.v\)$$|\1|p' $(RTL_F))
STUBS := dv/lint/brc_asap7_macros_stub.v

# Verilator waivers, each with its reason:
# UNUSEDPARAM: the shared include files declare every field of the block and each module uses a subset
LINT_WAIVERS := -Wno-UNUSEDPARAM

VL_LINT := $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -Irtl/include --top-module brc_afd_top

# slang waivers, each with its reason:
# unused-parameter: as UNUSEDPARAM above
# arith-op-mismatch: a class or way index times a field width selects a slice of a packed vector
#   (index[*WIDTH+:WIDTH]), where the index is unsigned and the width an integer localparam
# the macro stubs are black boxes whose ports are unused and undriven by construction
SLANG_LINT := $(SLANG) --top brc_afd_top -Irtl/include -Weverything -Werror -Wno-unused-parameter \
	-Wno-arith-op-mismatch --suppress-warnings $(STUBS)

TB_F := dv/tb/brc_afd_tb.f
TB_TOP := brc_afd_tb
VL_SIM_FLAGS := --binary --timing --assert -Wall $(LINT_WAIVERS) -Wno-fatal \
	--x-initial unique --x-assign unique -Irtl/include -j $(JOBS) \
	-CFLAGS -O1

.PHONY: all ci lint elab test test-unit test-top xdepth experiments coverage formal equiv synth pnr gates gate-case mutants clean

all: ci

CI_STAGES := lint test elab coverage formal mutants

# stages run in turn until one fails, and the time of each is printed at the end
ci:
	@status=0; summary=""; \
	for stage in $(CI_STAGES); do \
		start=$$(date +%s); \
		$(MAKE) --no-print-directory $$stage || status=1; \
		summary="$$summary$$(printf '%-9s %5d s' $$stage $$(( $$(date +%s) - start )))\n"; \
		[ $$status -eq 0 ] || { summary="$${summary}$$stage failed\n"; break; }; \
	done; \
	printf "\nci stage times\n$$summary"; \
	exit $$status

lint:
	for source in $(RTL_SRCS); do $(VERIBLE_FORMAT) --verify $$source || { echo "not in Verible format: $$source"; exit 1; }; done
	$(VL_LINT) $(RTL_SRCS)
	$(VL_LINT) -DBRC_ASAP7_MACROS $(RTL_SRCS) $(STUBS)
	$(SLANG_LINT) $(RTL_SRCS)
	$(SLANG_LINT) -DBRC_ASAP7_MACROS $(RTL_SRCS) $(STUBS)

elab:
	mkdir -p $(BUILD)/elab
	BRC_DEFINES="" BRC_STUBS="" TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/elab.log -c scripts/elab.tcl
	BRC_DEFINES="-DBRC_ASAP7_MACROS" BRC_STUBS="$(abspath $(STUBS))" TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/elab_macros.log -c scripts/elab.tcl

# top-level testbench, one build per epoch width
TB_DEPS := $(RTL_SRCS) $(wildcard dv/tb/*.sv dv/tb/*.f dv/model/*.sv dv/checkers/*.sv dv/tests/*.sv dv/coverage/*.sv rtl/include/*.vh)
TEST_LISTS := dv/tests/tests.txt dv/tests/cov_tests.txt dv/tests/review_tests.txt \
	dv/tests/table_tests.txt dv/tests/reconfig_tests.txt
COV_FLAGS := --coverage-line --coverage-toggle --coverage-user --coverage-per-instance

$(BUILD)/sim/e%/V$(TB_TOP): $(TB_DEPS)
	mkdir -p $(BUILD)/sim/e$*
	$(VERILATOR) $(VL_SIM_FLAGS) -DAFD_TB_EPOCH_W=$* --top-module $(TB_TOP) \
		-Mdir $(BUILD)/sim/e$* -f $(TB_F) -o V$(TB_TOP) > $(BUILD)/sim/e$*/build.log 2>&1 \
		|| (tail -40 $(BUILD)/sim/e$*/build.log; exit 1)

# the unit tests, the X-start test and the two testbench builds run side by side
test:
	$(MAKE) --no-print-directory -j4 test-unit xdepth $(BUILD)/sim/e12/V$(TB_TOP) $(BUILD)/sim/e6/V$(TB_TOP)
	$(MAKE) --no-print-directory test-top

test-top: $(BUILD)/sim/e12/V$(TB_TOP) $(BUILD)/sim/e6/V$(TB_TOP)
	$(PYTHON) scripts/run_tests.py --list $(TEST_LISTS) --build $(BUILD)/sim --out $(BUILD)/runs
	$(PYTHON) scripts/fairness.py $(BUILD)/runs

# deciding runs of the weighted experiments that take longer than CI allows
EXPERIMENT_LIST := dv/tests/experiments.txt

experiments: $(BUILD)/sim/e12/V$(TB_TOP)
	$(PYTHON) scripts/run_tests.py --list $(EXPERIMENT_LIST) --build $(BUILD)/sim --out $(BUILD)/experiments \
		--jobs $(JOBS)
	$(PYTHON) scripts/fairness.py $(BUILD)/experiments --expect exp_weighted_paper exp_weighted_halving_commit

test-unit:
	$(PYTHON) scripts/lfsr_check.py
	$(PYTHON) scripts/run_tests.py --build $(BUILD)/unit --unit dv/unit/lookup/brc_afd_lookup_tb.f \
		dv/unit/store/brc_afd_store_tb.f dv/model/selftest/brc_afd_model_selftest.f

$(BUILD)/cov/e%/V$(TB_TOP): $(TB_DEPS)
	mkdir -p $(BUILD)/cov/e$*
	$(VERILATOR) $(VL_SIM_FLAGS) $(COV_FLAGS) -DAFD_TB_EPOCH_W=$* --top-module $(TB_TOP) \
		-Mdir $(BUILD)/cov/e$* -f $(TB_F) -o V$(TB_TOP) > $(BUILD)/cov/e$*/build.log 2>&1 \
		|| (tail -40 $(BUILD)/cov/e$*/build.log; exit 1)

# The experiments (exp_*) are left out of the coverage runs, because they take half the simulated
# cycles and reach no line, branch or cover point that the other tests miss. make test runs them.
COV_SKIP := exp_

coverage:
	$(MAKE) --no-print-directory -j2 $(BUILD)/cov/e12/V$(TB_TOP) $(BUILD)/cov/e6/V$(TB_TOP)
	$(PYTHON) scripts/coverage.py --lists $(TEST_LISTS) --skip $(COV_SKIP) \
		--build $(BUILD)/cov --out $(BUILD)/cov/runs --data $(BUILD)/cov/data --jobs $(JOBS)

FORMAL := $(basename $(notdir $(wildcard formal/*.sby)))

# the proofs run side by side, each with its own tasks in parallel
formal:
	$(MAKE) --no-print-directory -j$(words $(FORMAL)) $(addprefix formal-,$(FORMAL))

# pattern targets cannot be phony, so FORCE makes them run every time
formal-%: FORCE
	mkdir -p $(BUILD)/formal
	sby -f formal/$*.sby --prefix $(BUILD)/formal/$* > $(BUILD)/formal/$*.log 2>&1 \
		|| (tail -40 $(BUILD)/formal/$*.log; echo "proof $* failed"; exit 1)
	grep -h "DONE (PASS" $(BUILD)/formal/$*.log

# A unit whose RTL changed since its layout without a change of function keeps
# that layout when its synthesized logic is proved sequentially equivalent to
# the laid-out sources, by yosys-abc dsec. Each proof names the unit, the
# commit of its layout and its sources. Both sides read the current include
# files.
EQUIV_PROOFS := lookup fairshare
EQUIV_lookup_TOP := brc_afd_lookup
EQUIV_lookup_REV := 3e65a18
EQUIV_lookup_SRCS := rtl/brc_afd_hash.v rtl/brc_afd_meter_roll.v rtl/brc_afd_update.v rtl/brc_afd_lookup.v
EQUIV_fairshare_TOP := brc_afd_fairshare
EQUIV_fairshare_REV := 4d285f6
EQUIV_fairshare_SRCS := rtl/brc_afd_fairshare.v
YOSYS_ABC ?= yosys-abc

equiv: $(addprefix equiv-,$(EQUIV_PROOFS))

equiv-%: FORCE
	rm -rf $(BUILD)/equiv/$*
	mkdir -p $(BUILD)/equiv/$*/gold/rtl
	for source in $(EQUIV_$*_SRCS); do \
		git show $(EQUIV_$*_REV):$$source > $(BUILD)/equiv/$*/gold/$$source || exit 1; \
	done
	EQUIV_OUT=$(abspath $(BUILD)/equiv/$*) EQUIV_TOP=$(EQUIV_$*_TOP) EQUIV_GATE="$(abspath $(EQUIV_$*_SRCS))" \
		EQUIV_GOLD="$(addprefix $(abspath $(BUILD)/equiv/$*/gold)/,$(EQUIV_$*_SRCS))" \
		TMPDIR=/tmp $(YOSYS) -l $(BUILD)/equiv/$*/synth.log -c scripts/equiv.tcl > /dev/null \
		|| (tail -20 $(BUILD)/equiv/$*/synth.log; exit 1)
	cd $(BUILD)/equiv/$* && for side in gold gate; do grep -E '^(input|output) ' $$side.map > $$side.ports; done
	cmp $(BUILD)/equiv/$*/gold.ports $(BUILD)/equiv/$*/gate.ports
	cd $(BUILD)/equiv/$* && $(YOSYS_ABC) -c "dsec -v gold.aig gate.aig" | tee dsec.log
	grep -q "^Networks are equivalent" $(BUILD)/equiv/$*/dsec.log

synth:
	mkdir -p $(BUILD)/syn
	cd $(BUILD)/syn && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(abspath syn/config.mk) BRC_ROOT=$(abspath .) \
		WORK_HOME=$(abspath $(BUILD)/syn) synth
	$(PYTHON) scripts/synth_report.py $(BUILD)/syn

# The block is laid out unit by unit, because its logic is far above 40,000
# cells. The store is laid out in two partitions: the way bank first, whose
# abstract then places the four banks as macros in the rest of the store. A
# unit passes when its report has the setup and hold line of both corners,
# the clock latency line of both corners, the DRC, cell, area and
# failing-endpoint lines, no negative slack and no DRC or failing endpoint.
# Any other line fails it.
PNR_UNITS ?= brc_afd_store_bank brc_afd_store brc_afd_lookup brc_afd_config brc_afd_fairshare \
	brc_afd_decide brc_afd_counters brc_afd_sched brc_afd_meter
PNR_ABSTRACTS := brc_afd_store_bank
SIGNOFF_LINES := WC_setup WC_hold BC_setup BC_hold WC_clock BC_clock drc cells area setup hold
SIGNOFF_CHECK := awk -v want="$(SIGNOFF_LINES)" ' \
	/^(WC|BC) (setup|hold) -?[0-9]+\.[0-9] [^ ]+ [^ ]+$$/ { seen[$$1 "_" $$2] = 1; if ($$3 ~ /^-/) bad = 1; next } \
	/^(WC|BC) clock -?[0-9]+\.[0-9] -?[0-9]+\.[0-9]$$/ { seen[$$1 "_clock"] = 1; next } \
	/^drc [0-9]+$$/ { seen["drc"] = 1; if ($$2 != 0) bad = 1; next } \
	/^(setup|hold) violations [0-9]+$$/ { seen[$$1] = 1; if ($$3 != 0) bad = 1; next } \
	/^(cells [0-9]+|area [0-9]+\.[0-9])$$/ { seen[$$1] = 1; next } \
	{ print "unparsed signoff line: " $$0; bad = 1 } \
	END { n = split(want, lines, " "); \
		for (i = 1; i <= n; i++) if (!(lines[i] in seen)) { print "missing signoff line: " lines[i]; bad = 1 } \
		exit bad }'
PNR_FLOW = cd $(BUILD)/pnr && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	BRC_ROOT=$(abspath .) WORK_HOME=$(abspath $(BUILD)/pnr)

pnr:
	mkdir -p $(BUILD)/pnr
	failed=""; \
	for unit in $(PNR_UNITS); do \
		report=$(BUILD)/pnr/reports/asap7/$$unit/base/signoff.rpt; \
		if ($(PNR_FLOW) DESIGN_NAME=$$unit); then \
			echo "signoff $$unit"; \
			cat $$report && $(SIGNOFF_CHECK) $$report || failed="$$failed $$unit"; \
		else \
			echo "signoff $$unit: layout failed"; \
			failed="$$failed $$unit"; \
		fi; \
		case " $(PNR_ABSTRACTS) " in *" $$unit "*) \
			($(PNR_FLOW) DESIGN_NAME=$$unit generate_abstract) || failed="$$failed $$unit-abstract";; \
		esac; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

# gate-level release checks of the synthesized netlist in Icarus, outside ci
GATE_NETLIST := $(BUILD)/syn/results/asap7/brc_afd_top/base/1_2_yosys.v
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
GATE_TB := dv/gates/brc_afd_gate_tb.v dv/gates/fakeram7_2048x39.v dv/gates/fakeregfile_128x64.v
gate_rtl_compile = iverilog -g2005 -DBRC_ASAP7_MACROS -Irtl/include -o $(1) -s brc_afd_gate_tb $(GATE_TB) $(RTL_SRCS)
GATE_CASE := dv/tests/cases/gate_case
GATE_LIMIT ?= 3h
# the case files depend on the first sampled cycle, which the Verilator seed fixes
GATE_CASE_RUN := $(BUILD)/sim/e12/V$(TB_TOP) +TEST=gate_case +SEED=1 +verilator+rand+reset+2 \
	+verilator+seed+1

$(GATE_NETLIST): $(RTL_SRCS) syn/config.mk
	$(MAKE) BUILD=$(BUILD) synth

gate-case: $(BUILD)/sim/e12/V$(TB_TOP)
	mkdir -p $(BUILD)/gates
	$(GATE_CASE_RUN) +GATE_CASE=$(GATE_CASE) > $(BUILD)/gates/gate_case_write.log 2>&1 \
		|| (tail -20 $(BUILD)/gates/gate_case_write.log; exit 1)
	grep "^TEST gate_case PASSED" $(BUILD)/gates/gate_case_write.log

gates: $(GATE_NETLIST) $(BUILD)/sim/e12/V$(TB_TOP)
	@test -n "$(GATE_CELLS)" || (echo "no ASAP7 cell models under FLOW_HOME"; exit 1)
	mkdir -p $(BUILD)/gates
	$(GATE_CASE_RUN) +GATE_CASE=$(BUILD)/gates/gate_case > $(BUILD)/gates/gate_case_rtl.log 2>&1 \
		|| (tail -20 $(BUILD)/gates/gate_case_rtl.log; exit 1)
	grep "^TEST gate_case PASSED" $(BUILD)/gates/gate_case_rtl.log
	cmp $(BUILD)/gates/gate_case_stim.txt $(GATE_CASE)_stim.txt
	cmp $(BUILD)/gates/gate_case_expect.txt $(GATE_CASE)_expect.txt
	$(call gate_rtl_compile,$(BUILD)/gates/rtl.vvp) > $(BUILD)/gates/compile_rtl.log 2>&1 \
		|| (tail -20 $(BUILD)/gates/compile_rtl.log; exit 1)
	iverilog -g2005 -o $(BUILD)/gates/netlist.vvp -s brc_afd_gate_tb $(GATE_TB) $(GATE_NETLIST) \
		$(GATE_CELLS) $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v \
		> $(BUILD)/gates/compile_netlist.log 2>&1 || (tail -20 $(BUILD)/gates/compile_netlist.log; exit 1)
	cd $(BUILD)/gates && \
		CASE="+stim=$(abspath $(GATE_CASE))_stim.txt +expect=$(abspath $(GATE_CASE))_expect.txt +macro_seed=1"; \
		vvp -n rtl.vvp $$CASE > rtl_case.log 2>&1; \
		vvp -n rtl.vvp +xstart > rtl_xstart.log 2>&1; \
		vvp -n rtl.vvp +xdepth > rtl_xdepth.log 2>&1; \
		(/usr/bin/time -f "run time %e s" timeout $(GATE_LIMIT) vvp -n netlist.vvp $$CASE \
			> netlist_case.log 2>&1 & \
		/usr/bin/time -f "run time %e s" timeout $(GATE_LIMIT) vvp -n netlist.vvp +xstart \
			> netlist_xstart.log 2>&1 & \
		/usr/bin/time -f "run time %e s" timeout $(GATE_LIMIT) vvp -n netlist.vvp +xdepth \
			> netlist_xdepth.log 2>&1 & \
		wait); \
		status=0; \
		for run in rtl_case rtl_xstart rtl_xdepth netlist_case netlist_xstart netlist_xdepth; do \
			echo "== $$run"; grep -v "^cycle " $$run.log | tail -n 12; \
			grep -q "^GATES PASSED" $$run.log || status=1; \
		done; \
		exit $$status

# X start of the RTL in Icarus, where an unknown value is kept apart from a known one, with
# a queue-depth swing, traffic and an idle class (the netlist runs it in make gates)
xdepth:
	mkdir -p $(BUILD)/xdepth
	$(call gate_rtl_compile,$(BUILD)/xdepth/rtl.vvp) > $(BUILD)/xdepth/compile.log 2>&1 \
		|| (tail -20 $(BUILD)/xdepth/compile.log; exit 1)
	cd $(BUILD)/xdepth && vvp -n rtl.vvp +xdepth > rtl_xdepth.log 2>&1; \
		grep -v "^cycle " rtl_xdepth.log | tail -n 12; grep -q "^GATES PASSED" rtl_xdepth.log

mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --ci --jobs 1 \
		--parallel $(JOBS)

clean:
	rm -rf $(BUILD)

FORCE:
